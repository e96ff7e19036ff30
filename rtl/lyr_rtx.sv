// =============================================================================
// lyr_rtx.sv : tracking, acknowledgement and recovery
// =============================================================================

module lyr_rtx
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type      ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type      rd_err_t    = lyr_pkg::rd_err_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter type      cmpl_t      = lyr_pkg::cmpl_t,
    parameter type      wqe_flush_t = lyr_pkg::wqe_flush_t,
    parameter type      flush_rec_t = lyr_pkg::flush_rec_t,
    parameter type      tmr_cmd_t   = lyr_pkg::tmr_cmd_t,
    parameter type      tmr_fire_t  = lyr_pkg::tmr_fire_t,
    parameter type      stat_ev_t   = lyr_regs_pkg::stat_ev_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input glb_cfg_t glb_cfg,

    input  logic     rtx_cfg_valid,
    input  rtx_cfg_t rtx_cfg,
    output logic     rtx_cfg_ready,
    output logic     rtx_cfg_applied,

    input  logic       iss_valid,
    input  issue_rec_t iss,
    output logic       iss_ready,

    input  logic     ack_valid,
    input  ack_rec_t ack,
    output logic     ack_ready,

    // completion writer waiting on a full CQ
    input logic cq_stall,

    input  logic    rd_err_valid,
    input  rd_err_t rd_err,
    output logic    rd_err_ready,

    // scheduler
    output logic                   credit_ret_valid,
    output logic      [CRED_W-1:0] credit_ret,
    output logic                   hold_valid,
    output hold_req_t              hold,
    output logic                   block_valid,
    output logic      [ QPN_W-1:0] block_qpn,
    output logic                   block_set,
    output logic                   block_read,

    // QP context, read-modify-write of held QPs
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    // prefetch, slot flush and refetch
    output logic       flush_valid,
    output wqe_flush_t flush,
    input  logic       flush_ready,

    // flush records of QPs in error
    input  logic       flush_rec_valid,
    input  flush_rec_t flush_rec,
    output logic       flush_rec_ready,

    // completions
    output logic  cmpl_valid,
    output cmpl_t cmpl,
    input  logic  cmpl_ready,

    // statistics
    output stat_ev_t stat_ev
);

  localparam int ENTRIES = CFG.track_entries;
  localparam int PTR_W = $clog2(ENTRIES);
  localparam int CNT_W = $clog2(ENTRIES + 1);
  localparam int ROW_W = 512;
  localparam int CMPL_DEPTH = 4;
  localparam int CMPL_CNT_W = $clog2(CMPL_DEPTH + 1);

  // ===========================================================================
  // Table layouts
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

  // The tail entry's fixed fields sit in the row, so extending a Read writes
  // the pool without reading it first.
  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    read_queue_t        read_queue;
    retry_t             retry;
    mode_t              mode;
    logic [CNT_W-1:0]   count;       // entries in the list
    entry_head_t        tail_entry;
    logic [PSN_W-1:0]   nxt;         // one past the newest tracked PSN
    logic [PSN_W-1:0]   una;         // oldest unacknowledged PSN
    logic [PTR_W-1:0]   tail;
    logic [PTR_W-1:0]   head;
    logic               empty;
    logic [4:0]         reads;       // Read requests in the list
    logic [4:0]         max_rd;
    logic [2:0]         rnr_retry;
    logic [2:0]         retry_cnt;
    logic [4:0]         timeout;
    logic [2:0]         pmtu;
    logic [CQN_W-1:0]   cqn;
    logic [2:0]         state;
  } qp_row_t;

  // ===========================================================================
  // Stage signals
  // ===========================================================================

  // pick stage
  logic                         queued;
  rtx_cfg_t                     cfg_head;
  issue_rec_t                   iss_head;
  logic                         take_append;
  logic                         take_extend;
  logic                         take_live;
  logic                         take_other;
  logic                         take_flush;
  logic                         take_ack;
  logic                         take_junk;
  logic                         take_row;
  logic        [     QPN_W-1:0] pick_qpn;
  record_t                      pick_rec;
  logic                         hold_busy;
  logic                         hold_held;
  logic        [     QPN_W-1:0] hold_qpn;
  logic                         room;
  logic                         cmpl_room;

  // read and row stages
  logic                         a_valid;
  logic        [     QPN_W-1:0] a_qpn;
  logic                         a_entry;
  logic                         a_bound;
  logic                         c_valid;
  record_t                      c_rec;
  issue_rec_t                   c_iss;
  flush_rec_t                   flush_q;
  logic        [     PTR_W-1:0] alloc_ptr;
  logic                         alloc_popped;
  logic                         c_known;
  logic                         c_entry;
  logic                         c_extend;
  logic                         c_write;
  logic                         c_flush;
  logic                         c_bound;

  // bound stage
  logic                         b_valid;
  logic        [     QPN_W-1:0] b_qpn;
  logic                         b1_valid;
  logic        [     QPN_W-1:0] b1_qpn;

  // walk stage
  state_e                       state;
  job_e                         job;
  logic        [     QPN_W-1:0] row_key;
  logic                         walk_is_rsp;
  rec_kind_e                    rec_kind;
  logic        [     PSN_W-1:0] rec_psn;
  logic        [           7:0] rec_syndrome;
  logic        [    WIDX_W-1:0] rec_idx;
  qp_row_t                      row_w;
  logic        [     PSN_W-1:0] rel_horizon;
  logic                         w_stop;
  logic                         walk_skip;
  logic                         walk_drop;
  logic                         state_drop;
  logic                         rec_drop;
  logic                         rec_is_nak;
  logic                         decide_ack;
  logic                         decide_rec;
  logic                         decide_check;
  logic                         decide_done;
  logic                         nak_pass;
  logic                         nak_settled;
  logic                         nak_stale;
  logic                         fire_write;

  // retirement walk
  logic                         walk_busy;
  logic                         walk_more;
  logic                         walk_deciding;
  logic                         walk_loading;
  logic                         early_sent;
  logic                         walk_read;
  logic        [     PTR_W-1:0] walk_addr;
  logic                         retire;
  logic                         retire_done;
  entry_head_t                  retire_entry;
  logic                         implied;
  logic                         walk_implied;
  logic                         bad_rsp;
  logic        [     PSN_W-1:0] rel_una;
  logic        [     PSN_W-1:0] una_abs;
  logic                         retired_any;
  logic        [     CNT_W-1:0] retired_cnt;
  logic                         read_freed;
  logic        [     PTR_W-1:0] chain_last;
  logic        [     PTR_W-1:0] new_head;
  logic                         new_empty;

  // recovery
  logic                         search_read;
  logic        [     PTR_W-1:0] search_addr;
  logic        [     PSN_W-1:0] cause_psn;
  qp_row_t                      row_rewound;
  entry_t                       head_entry;
  logic                         trunc_keep;
  logic                         trunc_reopen;
  logic                         chain_any;
  logic        [     PTR_W-1:0] chain_start;
  logic        [     CNT_W-1:0] chain_count;
  logic        [    CRED_W-1:0] discard;
  logic        [     PSN_W-1:0] live_psn;
  logic        [    WIDX_W-1:0] oldest_idx;

  // finish stage
  logic                         fin_valid;
  job_e                         fin_job;
  logic        [     QPN_W-1:0] fin_key;
  logic                         fin_done;
  qp_row_t                      row_q;
  logic                         finish_go;
  logic                         implied_set;
  logic                         ack_cancel;
  logic                         flush_write;
  logic                         flush_clear;
  logic        [CMPL_CNT_W-1:0] cmpl_count;

  // memories
  qp_row_t                      row_rdata;
  entry_t                       pool_rdata;
  logic        [     PTR_W-1:0] link_rdata;
  logic                         pop_read;
  logic        [     PTR_W-1:0] alloc_next;
  logic                         entry_avail;
  logic                         mem_busy;

  // row updates
  qp_row_t                      row_update;
  qp_row_t                      row_finish;
  qp_row_t                      row_trunc;
  qp_row_t                      row_fired;
  logic                         list_was_empty;
  logic                         move_error;
  logic                         move_reset;
  logic        [     PSN_W-1:0] horizon_new;
  logic                         replay_after;
  logic        [           1:0] block_count;
  logic                         tmr_fire_valid;
  tmr_fire_t                    tmr_fire;
  logic                         tmr_fire_ready;
  logic                         tmr_busy;

  // ===========================================================================
  // Pick stage
  // ===========================================================================

  lyr_rtx_pick #(
      .CFG        (CFG),
      .rtx_cfg_t  (rtx_cfg_t),
      .issue_rec_t(issue_rec_t),
      .ack_rec_t  (ack_rec_t),
      .rd_err_t   (rd_err_t),
      .tmr_fire_t (tmr_fire_t),
      .hold_req_t (hold_req_t),
      .rec_t      (record_t)
  ) u_pick (
      .clk            (clk),
      .rst_n          (rst_n),
      .queued         (queued),
      .rtx_cfg_valid  (rtx_cfg_valid),
      .rtx_cfg        (rtx_cfg),
      .rtx_cfg_ready  (rtx_cfg_ready),
      .rtx_cfg_applied(rtx_cfg_applied),
      .iss_valid      (iss_valid),
      .iss            (iss),
      .iss_ready      (iss_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .rd_err_valid   (rd_err_valid),
      .rd_err         (rd_err),
      .rd_err_ready   (rd_err_ready),
      .tmr_fire_valid (tmr_fire_valid),
      .tmr_fire       (tmr_fire),
      .tmr_fire_ready (tmr_fire_ready),
      .flush_rec_valid(flush_rec_valid),
      .flush_rec_qpn  (flush_rec.qpn),
      .flush_rec_ready(flush_rec_ready),
      .cq_stall       (cq_stall),
      .room           (room),
      .cmpl_room      (cmpl_room),
      .entry_avail    (entry_avail),
      .cfg_head       (cfg_head),
      .iss_head       (iss_head),
      .ack_cancel     (ack_cancel),
      .a_valid        (a_valid),
      .a_qpn          (a_qpn),
      .a_entry        (a_entry),
      .a_bound        (a_bound),
      .b1_valid       (b1_valid),
      .b1_qpn         (b1_qpn),
      .c_valid        (c_valid),
      .c_qpn          (c_rec.qpn),
      .c_extend       (c_extend),
      .c_bound        (c_bound),
      .b_valid        (b_valid),
      .b_qpn          (b_qpn),
      .state          (state),
      .row_key        (row_key),
      .fin_valid      (fin_valid),
      .fin_key        (fin_key),
      .walk_skip      (walk_skip),
      .walk_more      (walk_more),
      .walk_deciding  (walk_deciding),
      .walk_loading   (walk_loading),
      .early_sent     (early_sent),
      .implied_set    (implied_set),
      .c_write        (c_write),
      .c_job          (c_rec.job),
      .job            (job),
      .decide_done    (decide_done),
      .finish_go      (finish_go),
      .fin_job        (fin_job),
      .nak_pass       (nak_pass),
      .take_append    (take_append),
      .take_extend    (take_extend),
      .take_live      (take_live),
      .take_other     (take_other),
      .take_flush     (take_flush),
      .take_ack       (take_ack),
      .take_junk      (take_junk),
      .take_row       (take_row),
      .pick_qpn       (pick_qpn),
      .pick_rec       (pick_rec),
      .hold_valid     (hold_valid),
      .hold           (hold),
      .hold_busy      (hold_busy),
      .hold_held      (hold_held),
      .hold_qpn       (hold_qpn)
  );

  // ===========================================================================
  // Row stage
  // ===========================================================================

  lyr_rtx_lookup #(
      .CFG        (CFG),
      .rec_t      (record_t),
      .row_t      (qp_row_t),
      .issue_rec_t(issue_rec_t),
      .flush_rec_t(flush_rec_t)
  ) u_lookup (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_row    (take_row),
      .take_append (take_append),
      .take_extend (take_extend),
      .take_live   (take_live),
      .take_flush  (take_flush),
      .take_ack    (take_ack),
      .ack_cancel  (ack_cancel),
      .pick_rec    (pick_rec),
      .iss_head    (iss_head),
      .flush_rec   (flush_rec),
      .cfg_modify  (cfg_head.modify),
      .alloc_next  (alloc_next),
      .pop_read    (pop_read),
      .row_rdata   (row_rdata),
      .a_valid     (a_valid),
      .a_qpn       (a_qpn),
      .a_entry     (a_entry),
      .a_bound     (a_bound),
      .c_valid     (c_valid),
      .c_rec       (c_rec),
      .c_iss       (c_iss),
      .flush_q     (flush_q),
      .alloc_ptr   (alloc_ptr),
      .alloc_popped(alloc_popped),
      .c_known     (c_known),
      .c_entry     (c_entry),
      .c_extend    (c_extend),
      .c_write     (c_write),
      .c_flush     (c_flush),
      .c_bound     (c_bound)
  );

  // ===========================================================================
  // Walk stage
  // ===========================================================================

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
      .b_valid      (b_valid),
      .c_bound      (c_bound),
      .c_rec        (c_rec),
      .c_known      (c_known),
      .row_rdata    (row_rdata),
      .fin_done     (fin_done),
      .b_qpn        (b_qpn),
      .b1_valid     (b1_valid),
      .b1_qpn       (b1_qpn),
      .take_entry   (take_append || take_extend),
      .c_extend     (c_extend),
      .ack_cancel   (ack_cancel),
      .fin_valid    (fin_valid),
      .fin_job      (fin_job),
      .fin_key      (fin_key),
      .finish_go    (finish_go),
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
      .walk_skip    (walk_skip),
      .walk_drop    (walk_drop),
      .state_drop   (state_drop),
      .rec_drop     (rec_drop),
      .rec_is_nak   (rec_is_nak),
      .decide_ack   (decide_ack),
      .decide_rec   (decide_rec),
      .decide_check (decide_check),
      .decide_done  (decide_done),
      .nak_pass     (nak_pass),
      .nak_settled  (nak_settled),
      .nak_stale    (nak_stale),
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
  // Finish stage
  // ===========================================================================

  lyr_rtx_finish #(
      .CFG        (CFG),
      .row_t      (qp_row_t),
      .head_t     (entry_head_t),
      .cause_t    (cause_t),
      .issue_rec_t(issue_rec_t),
      .rtx_cfg_t  (rtx_cfg_t),
      .flush_rec_t(flush_rec_t),
      .tmr_cmd_t  (tmr_cmd_t),
      .tmr_fire_t (tmr_fire_t),
      .stat_ev_t  (stat_ev_t),
      .cmpl_t     (cmpl_t),
      .CMPL_DEPTH (CMPL_DEPTH)
  ) u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .c_bound         (c_bound),
      .c_write         (c_write),
      .c_flush         (c_flush),
      .c_known         (c_known),
      .c_job           (c_rec.job),
      .c_qpn           (c_rec.qpn),
      .row_rdata       (row_rdata),
      .flush_q         (flush_q),
      .state           (state),
      .job             (job),
      .row_key         (row_key),
      .row_w           (row_w),
      .walk_is_rsp     (walk_is_rsp),
      .rel_horizon     (rel_horizon),
      .w_stop          (w_stop),
      .decide_rec      (decide_rec),
      .nak_pass        (nak_pass),
      .walk_implied    (walk_implied),
      .retire          (retire),
      .retire_done     (retire_done),
      .retire_entry    (retire_entry),
      .rel_una         (rel_una),
      .discard         (discard),
      .take_junk       (take_junk),
      .prescale        (glb_cfg.prescale),
      .rd_err_taken    (rd_err_valid && rd_err_ready),
      .take_other      (take_other),
      .c_psn_plus      (c_rec.psn_plus),
      .c_entry         (c_entry),
      .c_iss           (c_iss),
      .cfg_head        (cfg_head),
      .alloc_ptr       (alloc_ptr),
      .rec_kind        (rec_kind),
      .rec_psn         (rec_psn),
      .rec_syndrome    (rec_syndrome),
      .rec_idx         (rec_idx),
      .rec_is_nak      (rec_is_nak),
      .decide_ack      (decide_ack),
      .decide_check    (decide_check),
      .walk_drop       (walk_drop),
      .rec_drop        (rec_drop),
      .state_drop      (state_drop),
      .bad_rsp         (bad_rsp),
      .nak_settled     (nak_settled),
      .nak_stale       (nak_stale),
      .implied         (implied),
      .fire_write      (fire_write),
      .una_abs         (una_abs),
      .retired_any     (retired_any),
      .new_head        (new_head),
      .new_empty       (new_empty),
      .retired_cnt     (retired_cnt),
      .read_freed      (read_freed),
      .row_rewound     (row_rewound),
      .live_psn        (live_psn),
      .oldest_idx      (oldest_idx),
      .cause_psn       (cause_psn),
      .trunc_keep      (trunc_keep),
      .list_was_empty  (list_was_empty),
      .row_update      (row_update),
      .row_finish      (row_finish),
      .row_trunc       (row_trunc),
      .row_fired       (row_fired),
      .move_error      (move_error),
      .move_reset      (move_reset),
      .horizon_new     (horizon_new),
      .replay_after    (replay_after),
      .tmr_fire_valid  (tmr_fire_valid),
      .tmr_fire        (tmr_fire),
      .tmr_fire_ready  (tmr_fire_ready),
      .block_valid     (block_valid),
      .block_qpn       (block_qpn),
      .block_set       (block_set),
      .block_read      (block_read),
      .block_count     (block_count),
      .stat_ev         (stat_ev),
      .room            (room),
      .tmr_busy        (tmr_busy),
      .fin_valid       (fin_valid),
      .fin_job         (fin_job),
      .fin_key         (fin_key),
      .fin_done        (fin_done),
      .row_q           (row_q),
      .finish_go       (finish_go),
      .implied_set     (implied_set),
      .ack_cancel      (ack_cancel),
      .flush_write     (flush_write),
      .flush_clear     (flush_clear),
      .cmpl_room       (cmpl_room),
      .cmpl_count      (cmpl_count),
      .cmpl_valid      (cmpl_valid),
      .cmpl            (cmpl),
      .cmpl_ready      (cmpl_ready),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret      (credit_ret)
  );

  // ===========================================================================
  // Memories
  // ===========================================================================

  lyr_rtx_mem #(
      .CFG        (CFG),
      .row_t      (qp_row_t),
      .entry_t    (entry_t),
      .issue_rec_t(issue_rec_t)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_row      (take_row),
      .pick_qpn      (pick_qpn),
      .take_append   (take_append),
      .take_extend   (take_extend),
      .iss_head      (iss_head),
      .c_write       (c_write),
      .c_entry       (c_entry),
      .c_extend      (c_extend),
      .c_qpn         (c_rec.qpn),
      .c_iss         (c_iss),
      .alloc_ptr     (alloc_ptr),
      .alloc_popped  (alloc_popped),
      .list_was_empty(list_was_empty),
      .row_update    (row_update),
      .flush_write   (flush_write),
      .flush_clear   (flush_clear),
      .state         (state),
      .row_key       (row_key),
      .fire_write    (fire_write),
      .row_fired     (row_fired),
      .walk_read     (walk_read),
      .walk_addr     (walk_addr),
      .search_read   (search_read),
      .search_addr   (search_addr),
      .row_trunc     (row_trunc),
      .head_entry    (head_entry),
      .trunc_reopen  (trunc_reopen),
      .chain_any     (chain_any),
      .chain_start   (chain_start),
      .chain_count   (chain_count),
      .finish_go     (finish_go),
      .fin_key       (fin_key),
      .row_q         (row_q),
      .row_finish    (row_finish),
      .retired_any   (retired_any),
      .chain_last    (chain_last),
      .retired_cnt   (retired_cnt),
      .row_rdata     (row_rdata),
      .pool_rdata    (pool_rdata),
      .link_rdata    (link_rdata),
      .pop_read      (pop_read),
      .alloc_next    (alloc_next),
      .entry_avail   (entry_avail),
      .mem_busy      (mem_busy)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  assign active = state != ST_IDLE || c_valid || b_valid || fin_valid || queued || cmpl_valid
      || credit_ret_valid || walk_busy || hold_valid || stat_ev != '0 || hold_busy
      || tmr_busy || block_count != '0 || mem_busy || a_valid || b1_valid;

  logic unused_inputs;
  assign unused_inputs = ^{head_entry.done,
      head_entry.last_psn, head_entry.head.first_psn, head_entry.head.slots, cfg_head.qpn,
      iss_head.qpn, c_iss.qpn, row_q.max_rd, glb_cfg.enable, glb_cfg.src_mac, glb_cfg.ttl};

endmodule
