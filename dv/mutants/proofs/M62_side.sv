// =============================================================================
// M62_side.sv : walk stage as one side of the M62 miter
// =============================================================================

module m62_side
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG        = LYR_CFG,
    localparam int       PTR_W      = $clog2(CFG.track_entries),
    localparam int       CNT_W      = $clog2(CFG.track_entries + 1),
    localparam int       CMPL_DEPTH = 4,
    localparam int       CMPL_CNT_W = $clog2(CMPL_DEPTH + 1),
    localparam int       ROW_W      = 512
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         c_bound,
    input  record_t                      c_rec,
    input  logic                         c_known,
    input  logic        [     ROW_W-1:0] row_rdata,
    input  logic                         c_extend,
    input  logic                         ack_cancel,
    input  logic                         take_entry,
    output logic                         b_valid,
    output logic        [     QPN_W-1:0] b_qpn,
    output logic                         b1_valid,
    output logic        [     QPN_W-1:0] b1_qpn,
    input  logic                         fin_valid,
    input  job_e                         fin_job,
    input  logic        [     QPN_W-1:0] fin_key,
    input  logic                         finish_go,
    input  logic                         fin_done,
    input  logic        [     ROW_W-1:0] row_q,
    input  logic        [     ROW_W-1:0] row_finish,
    input  logic        [           1:0] block_count,
    output state_e                       state,
    output job_e                         job,
    output logic        [     QPN_W-1:0] row_key,
    output logic                         walk_is_rsp,
    output rec_kind_e                    rec_kind,
    output logic        [     PSN_W-1:0] rec_psn,
    output logic        [           7:0] rec_syndrome,
    output logic        [    WIDX_W-1:0] rec_idx,
    output logic        [     ROW_W-1:0] row_w,
    output logic        [     PSN_W-1:0] rel_horizon,
    output logic                         w_stop,
    output logic                         walk_skip,
    output logic                         walk_drop,
    output logic                         state_drop,
    output logic                         rec_drop,
    output logic                         rec_is_nak,
    output logic                         decide_ack,
    output logic                         decide_rec,
    output logic                         decide_check,
    output logic                         decide_done,
    output logic                         nak_pass,
    output logic                         nak_settled,
    output logic                         fire_write,
    input  entry_t                       pool_rdata,
    input  logic        [     PTR_W-1:0] link_rdata,
    input  logic        [CMPL_CNT_W-1:0] cmpl_count,
    output logic                         walk_busy,
    output logic                         walk_more,
    output logic                         walk_deciding,
    output logic                         walk_loading,
    output logic                         early_sent,
    output logic                         walk_read,
    output logic        [     PTR_W-1:0] walk_addr,
    output logic                         retire,
    output logic                         retire_done,
    output entry_head_t                  retire_entry,
    output logic                         implied,
    output logic                         walk_implied,
    output logic                         bad_rsp,
    output logic        [     PSN_W-1:0] rel_una,
    output logic        [     PSN_W-1:0] una_abs,
    output logic                         retired_any,
    output logic        [     CNT_W-1:0] retired_cnt,
    output logic                         read_freed,
    output logic        [     PTR_W-1:0] chain_last,
    output logic        [     PTR_W-1:0] new_head,
    output logic                         new_empty,
    input  logic                         move_error,
    input  logic                         move_reset,
    input  logic                         replay_after,
    input  logic        [     PSN_W-1:0] horizon_new,
    input  logic                         hold_held,
    input  logic        [     QPN_W-1:0] hold_qpn,
    output logic                         search_read,
    output logic        [     PTR_W-1:0] search_addr,
    output logic        [     PSN_W-1:0] cause_psn,
    output logic        [     ROW_W-1:0] row_rewound,
    output entry_t                       head_entry,
    output logic                         trunc_keep,
    output logic                         trunc_reopen,
    output logic                         chain_any,
    output logic        [     PTR_W-1:0] chain_start,
    output logic        [     CNT_W-1:0] chain_count,
    output logic        [    CRED_W-1:0] discard,
    output logic        [     PSN_W-1:0] live_psn,
    output logic        [    WIDX_W-1:0] oldest_idx,
    output logic                         qpc_req_valid,
    output qpc_req_t                     qpc_req,
    input  logic                         qpc_req_ready,
    input  logic                         qpc_rsp_valid,
    input  qpc_rsp_t                     qpc_rsp,
    output logic                         flush_valid,
    output wqe_flush_t                   flush,
    input  logic                         flush_ready,
    output logic                         known_view
);

  // ===========================================================================
  // Row layout of the retransmit unit
  // ===========================================================================

  localparam int CFG_FIELDS_W = 5 + 5 + 3 + 3 + 5 + 3 + CQN_W + 3;
  localparam int LIST_W = 2 * PSN_W + 2 * PTR_W + 1 + CNT_W;
  localparam int SPARE_W = ROW_W - CFG_FIELDS_W - LIST_W - $bits(
      entry_head_t
  ) - $bits(
      mode_t
  ) - $bits(
      retry_t
  ) - $bits(
      read_queue_t
  );

  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    read_queue_t        read_queue;
    retry_t             retry;
    mode_t              mode;
    logic [CNT_W-1:0]   count;
    entry_head_t        tail_entry;
    logic [PSN_W-1:0]   nxt;
    logic [PSN_W-1:0]   una;
    logic [PTR_W-1:0]   tail;
    logic [PTR_W-1:0]   head;
    logic               empty;
    logic [4:0]         reads;
    logic [4:0]         max_rd;
    logic [2:0]         rnr_retry;
    logic [2:0]         retry_cnt;
    logic [4:0]         timeout;
    logic [2:0]         pmtu;
    logic [CQN_W-1:0]   cqn;
    logic [2:0]         state;
  } qp_row_t;

  // ===========================================================================
  // Walk stage
  // ===========================================================================

  logic walk_skip_raw;
  logic walk_drop_raw;
  logic state_drop_raw;
  logic rec_drop_raw;

  lyr_rtx_decide #(
      .CFG        (CFG),
      .rec_t      (record_t),
      .row_t      (qp_row_t),
      .entry_t    (entry_t),
      .head_t     (entry_head_t),
      .qpc_req_t  (qpc_req_t),
      .qpc_rsp_t  (qpc_rsp_t),
      .wqe_flush_t(wqe_flush_t),
      .CMPL_DEPTH (CMPL_DEPTH)
  ) u_decide (
      .clk          (clk),
      .rst_n        (rst_n),
      .c_bound      (c_bound),
      .c_rec        (c_rec),
      .c_known      (c_known),
      .row_rdata    (row_rdata),
      .c_extend     (c_extend),
      .ack_cancel   (ack_cancel),
      .take_entry   (take_entry),
      .b_valid      (b_valid),
      .b_qpn        (b_qpn),
      .b1_valid     (b1_valid),
      .b1_qpn       (b1_qpn),
      .fin_valid    (fin_valid),
      .fin_job      (fin_job),
      .fin_key      (fin_key),
      .finish_go    (finish_go),
      .fin_done     (fin_done),
      .row_q        (row_q),
      .row_finish   (row_finish),
      .block_count  (block_count),
      .state        (state),
      .job          (job),
      .row_key      (row_key),
      .walk_is_rsp  (walk_is_rsp),
      .rec_kind     (rec_kind),
      .rec_psn      (rec_psn),
      .rec_syndrome (rec_syndrome),
      .rec_idx      (rec_idx),
      .row_w        (row_w),
      .rel_horizon  (rel_horizon),
      .w_stop       (w_stop),
      .walk_skip    (walk_skip_raw),
      .walk_drop    (walk_drop_raw),
      .state_drop   (state_drop_raw),
      .rec_drop     (rec_drop_raw),
      .rec_is_nak   (rec_is_nak),
      .decide_ack   (decide_ack),
      .decide_rec   (decide_rec),
      .decide_check (decide_check),
      .decide_done  (decide_done),
      .nak_pass     (nak_pass),
      .nak_settled  (nak_settled),
      .fire_write   (fire_write),
      .pool_rdata   (pool_rdata),
      .link_rdata   (link_rdata),
      .cmpl_count   (cmpl_count),
      .walk_busy    (walk_busy),
      .walk_more    (walk_more),
      .walk_deciding(walk_deciding),
      .walk_loading (walk_loading),
      .early_sent   (early_sent),
      .walk_read    (walk_read),
      .walk_addr    (walk_addr),
      .retire       (retire),
      .retire_done  (retire_done),
      .retire_entry (retire_entry),
      .implied      (implied),
      .walk_implied (walk_implied),
      .bad_rsp      (bad_rsp),
      .rel_una      (rel_una),
      .una_abs      (una_abs),
      .retired_any  (retired_any),
      .retired_cnt  (retired_cnt),
      .read_freed   (read_freed),
      .chain_last   (chain_last),
      .new_head     (new_head),
      .new_empty    (new_empty),
      .move_error   (move_error),
      .move_reset   (move_reset),
      .replay_after (replay_after),
      .horizon_new  (horizon_new),
      .hold_held    (hold_held),
      .hold_qpn     (hold_qpn),
      .search_read  (search_read),
      .search_addr  (search_addr),
      .cause_psn    (cause_psn),
      .row_rewound  (row_rewound),
      .head_entry   (head_entry),
      .trunc_keep   (trunc_keep),
      .trunc_reopen (trunc_reopen),
      .chain_any    (chain_any),
      .chain_start  (chain_start),
      .chain_count  (chain_count),
      .discard      (discard),
      .live_psn     (live_psn),
      .oldest_idx   (oldest_idx),
      .qpc_req_valid(qpc_req_valid),
      .qpc_req      (qpc_req),
      .qpc_req_ready(qpc_req_ready),
      .qpc_rsp_valid(qpc_rsp_valid),
      .qpc_rsp      (qpc_rsp),
      .flush_valid  (flush_valid),
      .flush        (flush),
      .flush_ready  (flush_ready)
  );

  // ===========================================================================
  // Observed values
  // ===========================================================================

  // The retransmit unit reads the drop and skip flags only while the walk stage
  // is in DECIDE, so they are compared outside IDLE only. The record's known
  // flag is compared under the same condition, because it is loaded on every
  // entry to DECIDE and differs only in its reset value.
  assign walk_skip  = state != ST_IDLE && walk_skip_raw;
  assign walk_drop  = state != ST_IDLE && walk_drop_raw;
  assign state_drop = state != ST_IDLE && state_drop_raw;
  assign rec_drop   = state != ST_IDLE && rec_drop_raw;
  assign known_view = state != ST_IDLE && u_decide.known_q;

  // ===========================================================================
  // Proof start in reset
  // ===========================================================================

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

endmodule
