// =============================================================================
// lyr_rtx_finish.sv : retransmit finish stage, completions and credits
// =============================================================================

module lyr_rtx_finish
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      row_t       = logic,
    parameter  type      head_t      = logic,
    parameter  type      cause_t     = logic,
    parameter  type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter  type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter  type      flush_rec_t = lyr_pkg::flush_rec_t,
    parameter  type      tmr_cmd_t   = lyr_pkg::tmr_cmd_t,
    parameter  type      tmr_fire_t  = lyr_pkg::tmr_fire_t,
    parameter  type      stat_ev_t   = lyr_regs_pkg::stat_ev_t,
    parameter  type      cmpl_t      = lyr_pkg::cmpl_t,
    parameter  int       CMPL_DEPTH  = 4,
    localparam int       PTR_W       = $clog2(CFG.track_entries),
    localparam int       CNT_W       = $clog2(CFG.track_entries + 1),
    localparam int       CMPL_CNT_W  = $clog2(CMPL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // row stage
    input logic                   c_bound,
    input logic                   c_write,
    input logic                   c_flush,
    input logic                   c_known,
    input job_e                   c_job,
    input logic       [QPN_W-1:0] c_qpn,
    input logic       [PSN_W-1:0] c_psn_plus,
    input logic                   c_entry,
    input issue_rec_t             c_iss,
    input rtx_cfg_t               cfg_head,
    input logic       [PTR_W-1:0] alloc_ptr,
    input row_t                   row_rdata,
    input flush_rec_t             flush_q,

    // walk stage
    input state_e                 state,
    input job_e                   job,
    input logic      [ QPN_W-1:0] row_key,
    input row_t                   row_w,
    input logic                   walk_is_rsp,
    input logic      [ PSN_W-1:0] rel_horizon,
    input logic                   w_stop,
    input logic                   decide_rec,
    input logic                   nak_pass,
    input logic                   walk_implied,
    input logic                   retire,
    input logic                   retire_done,
    input head_t                  retire_entry,
    input logic      [ PSN_W-1:0] rel_una,
    input logic      [CRED_W-1:0] discard,
    input rec_kind_e              rec_kind,
    input logic      [ PSN_W-1:0] rec_psn,
    input logic      [       7:0] rec_syndrome,
    input logic      [WIDX_W-1:0] rec_idx,
    input logic                   rec_is_nak,
    input logic                   decide_ack,
    input logic                   decide_check,
    input logic                   walk_drop,
    input logic                   rec_drop,
    input logic                   state_drop,
    input logic                   bad_rsp,
    input logic                   nak_settled,
    input logic                   nak_stale,
    input logic                   implied,
    input logic                   fire_write,
    input logic      [ PSN_W-1:0] una_abs,
    input logic                   retired_any,
    input logic      [ PTR_W-1:0] new_head,
    input logic                   new_empty,
    input logic      [ CNT_W-1:0] retired_cnt,
    input logic                   read_freed,

    // recovery
    input row_t row_rewound,
    input logic [PSN_W-1:0] live_psn,
    input logic [WIDX_W-1:0] oldest_idx,
    input logic [PSN_W-1:0] cause_psn,
    input logic trunc_keep,

    // record sources and room
    input logic        take_junk,
    input logic [15:0] prescale,
    input logic        rd_err_taken,
    input logic        take_other,

    // record in the finish stage
    output logic             fin_valid,
    output job_e             fin_job,
    output logic [QPN_W-1:0] fin_key,
    output logic             fin_done,
    output row_t             row_q,
    output logic             finish_go,
    output logic             implied_set,
    output logic             ack_cancel,

    // rows to write
    output logic list_was_empty,
    output row_t row_update,
    output row_t row_finish,
    output row_t row_trunc,
    output row_t row_fired,
    output logic move_error,
    output logic move_reset,
    output logic [PSN_W-1:0] horizon_new,
    output logic replay_after,

    // timer commands, scheduler blocking and statistics
    output logic tmr_fire_valid,
    output tmr_fire_t tmr_fire,
    input logic tmr_fire_ready,
    output logic block_valid,
    output logic [QPN_W-1:0] block_qpn,
    output logic block_set,
    output logic block_read,
    output logic [1:0] block_count,
    output stat_ev_t stat_ev,
    output logic room,
    output logic tmr_busy,


    // completions and credits
    output logic                   flush_write,
    output logic                   flush_clear,
    output logic                   cmpl_room,
    output logic  [CMPL_CNT_W-1:0] cmpl_count,
    output logic                   cmpl_valid,
    output cmpl_t                  cmpl,
    input  logic                   cmpl_ready,
    output logic                   credit_ret_valid,
    output logic  [    CRED_W-1:0] credit_ret
);

  logic               fin_is_rsp;
  logic   [PSN_W-1:0] fin_rel_horizon;
  logic               replay_on;
  logic               flush_hit;
  logic               flush_match;
  logic               cmpl_push;
  cmpl_t              cmpl_in;
  logic               cmpl_in_ready;
  logic               tmr_in_ready;
  logic               tmr_cmd_valid;
  logic               tmr_active;
  logic               config_unblock;
  logic   [QPN_W-1:0] event_qpn;
  cause_t             cause_new;
  logic   [PSN_W-1:0] err_psn;
  logic               gate_issue;
  logic               gate_walk;
  logic               gate_after_issue;
  logic               gate_after_walk;
  logic               read_done;
  logic               finish_ack;

  assign replay_on = row_q.state == QPS_RTS && row_q.mode.run.replay;

  // The finish stage waits for room for its gate message and timer command,
  // and for an issue record in the row stage to write its row and link. No
  // issue record is picked while the stage is full or about to fill, so
  // nothing else writes a row or a link in its cycle.
  assign finish_go = fin_valid && block_count == '0 && tmr_in_ready
      && !(c_bound && c_qpn == fin_key) && !c_entry;

  // A NAK past an unsent Read acknowledges like an ACK and ends there.
  assign finish_ack = finish_go && (fin_job == JOB_ACK || fin_job == JOB_REC && nak_stale);

  assign implied_set = finish_go && fin_job == JOB_ACK && walk_implied
      && !row_finish.mode.run.ignore;
  assign ack_cancel = nak_pass || implied_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fin_done <= 1'b0;
    else fin_done <= finish_go;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
      fin_job   <= JOB_APPEND;
      fin_key   <= '0;
    end else begin
      if (w_stop) begin
        fin_valid <= 1'b1;
        fin_job   <= job;
        fin_key   <= row_key;
      end else if (finish_go) begin
        fin_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_stop) begin
      fin_is_rsp      <= walk_is_rsp;
      fin_rel_horizon <= rel_horizon;
    end
    if (w_stop || decide_rec) row_q <= row_w;
    else if (finish_go) row_q <= row_finish;
  end

  // ===========================================================================
  // Row updates
  // ===========================================================================

  // last request of a Read message answered by the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_done <= 1'b0;
    else if (retire && retire_done && retire_entry.op == 2'(WQE_READ)) read_done <= 1'b1;
    else if (finish_go) read_done <= 1'b0;
  end

  lyr_rtx_rows #(
      .CFG        (CFG),
      .row_t      (row_t),
      .cause_t    (cause_t),
      .issue_rec_t(issue_rec_t),
      .rtx_cfg_t  (rtx_cfg_t)
  ) u_rows (
      .write_job     (c_job),
      .job           (job),
      .finish_job    (fin_job),
      .rec_kind      (rec_kind),
      .known_q       (c_known),
      .row_rdata     (row_rdata),
      .row_walk      (row_w),
      .row_q         (row_q),
      .iss_head      (c_iss),
      .cfg_head      (cfg_head),
      .alloc_ptr     (alloc_ptr),
      .psn_plus      (c_psn_plus),
      .una_abs       (una_abs),
      .retired_any   (retired_any),
      .new_head      (new_head),
      .new_empty     (new_empty),
      .retired_cnt   (retired_cnt),
      .read_freed    (read_freed),
      .read_done     (read_done),
      .rel_una       (rel_una),
      .walk_implied  (walk_implied),
      .is_rsp        (fin_is_rsp),
      .replay_on     (replay_on),
      .rel_horizon   (fin_rel_horizon),
      .row_rewound   (row_rewound),
      .live_psn      (live_psn),
      .oldest_idx    (oldest_idx),
      .cause_psn     (cause_psn),
      .rec_idx       (rec_idx),
      .rec_syndrome  (rec_syndrome),
      .rec_psn       (rec_psn),
      .rec_is_nak    (rec_is_nak),
      .list_was_empty(list_was_empty),
      .row_update    (row_update),
      .row_finish    (row_finish),
      .row_trunc     (row_trunc),
      .row_fired     (row_fired),
      .move_error    (move_error),
      .move_reset    (move_reset),
      .cause_new     (cause_new),
      .err_psn       (err_psn),
      .horizon_new   (horizon_new),
      .replay_after  (replay_after),
      .gate_issue    (gate_issue),
      .gate_walk     (gate_walk)
  );

  assign gate_after_issue = c_entry && gate_issue;
  assign gate_after_walk = finish_go && gate_walk;

  // ===========================================================================
  // Timer commands, scheduler blocking and statistics
  // ===========================================================================


  // A context WRITE lifts the block of a QP left in error or in an RNR wait.
  assign config_unblock = c_write && c_job == JOB_CONFIG && !cfg_head.modify
      && list_was_empty && c_known
      && (row_rdata.state == QPS_ERROR || row_rdata.retry.rnr_wait);

  // The row stage and the finish stage never report in one cycle.
  assign event_qpn = (c_write || c_flush) ? c_qpn : (fin_valid ? fin_key : row_key);

  lyr_rtx_notify #(
      .CFG       (CFG),
      .row_t     (row_t),
      .tmr_cmd_t (tmr_cmd_t),
      .tmr_fire_t(tmr_fire_t),
      .stat_ev_t (stat_ev_t)
  ) u_notify (
      .clk             (clk),
      .rst_n           (rst_n),
      .prescale        (prescale),
      .issue_write     (c_entry),
      .finish_ack      (finish_ack),
      .step_trunc      (state == ST_TRUNC),
      .walk_ack        (job == JOB_ACK),
      .rec_kind        (rec_kind),
      .event_qpn       (event_qpn),
      .issue_row       (row_rdata),
      .walk_row        (row_w),
      .row_q           (row_q),
      .row_finish      (row_finish),
      .list_was_empty  (list_was_empty),
      .known_q         (c_known),
      .rel_una         (rel_una),
      .discard         (discard),
      .fire_write      (fire_write),
      .move_error      (move_error),
      .move_reset      (move_reset),
      .trunc_keep      (trunc_keep),
      .rec_code        (rec_syndrome[4:0]),
      .config_unblock  (config_unblock),
      .gate_after_issue(gate_after_issue),
      .gate_after_walk (gate_after_walk),
      .decide_ack      (decide_ack),
      .decide_rec      (decide_rec),
      .decide_check    (decide_check),
      .walk_drop       (walk_drop),
      .rec_drop        (rec_drop),
      .rec_is_nak      (rec_is_nak),
      .state_drop      (state_drop),
      .bad_rsp         (bad_rsp),
      .cause_valid     (cause_new.valid),
      .cause_status    (cause_new.status),
      .err_psn         (err_psn),
      .nak_settled     (nak_settled),
      .nak_stale       (nak_stale),
      .take_junk       (take_junk),
      .implied         (implied),
      .rd_err_taken    (rd_err_taken),
      .take_other      (take_other),
      .tmr_in_ready    (tmr_in_ready),
      .tmr_cmd_valid   (tmr_cmd_valid),
      .tmr_active      (tmr_active),
      .fire_valid      (tmr_fire_valid),
      .fire            (tmr_fire),
      .fire_ready      (tmr_fire_ready),
      .block_valid     (block_valid),
      .block_qpn       (block_qpn),
      .block_set       (block_set),
      .block_read      (block_read),
      .block_count     (block_count),
      .stat_ev         (stat_ev)
  );

  assign room = block_count == '0 && tmr_in_ready;

  assign tmr_busy = tmr_cmd_valid || tmr_active;

  // ===========================================================================
  // Completions and credits
  // ===========================================================================

  // A flush record completes its WQE only for a QP in error, with the cause
  // status for the cause WQE and FLUSHED for every other one.
  assign flush_hit = c_known && row_rdata.state == QPS_ERROR;
  assign flush_match = row_rdata.mode.fail.cause.valid
      && row_rdata.mode.fail.cause.wqe_idx == flush_q.wqe_idx;
  assign flush_write = c_flush && c_known;
  assign flush_clear = flush_hit && flush_match;
  assign cmpl_push = retire && retire_done || c_flush && flush_hit;
  assign cmpl_room = cmpl_count < CMPL_CNT_W'(CMPL_DEPTH);

  always_comb begin
    cmpl_in          = '0;
    cmpl_in.qpn      = row_key;
    cmpl_in.cqn      = row_w.cqn;
    cmpl_in.wqe_idx  = retire_entry.wqe_idx;
    cmpl_in.opcode   = 8'(retire_entry.op);
    cmpl_in.status   = 8'(CST_SUCCESS);
    cmpl_in.syndrome = '0;
    if (c_flush) begin
      cmpl_in.qpn      = c_qpn;
      cmpl_in.cqn      = row_rdata.cqn;
      cmpl_in.wqe_idx  = flush_q.wqe_idx;
      cmpl_in.opcode   = 8'(flush_q.wqe_op);
      cmpl_in.status   = flush_match ? 8'(row_rdata.mode.fail.cause.status) : 8'(CST_FLUSHED);
      cmpl_in.syndrome = flush_match ? row_rdata.mode.fail.cause.syndrome : '0;
    end
  end

  lyr_fifo #(
      .T    (cmpl_t),
      .DEPTH(CMPL_DEPTH)
  ) u_cmpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmpl_push),
      .in_data  (cmpl_in),
      .in_ready (cmpl_in_ready),
      .out_valid(cmpl_valid),
      .out_data (cmpl),
      .out_ready(cmpl_ready),
      .count    (cmpl_count)
  );

  // Credits go back only once the retired entries are on the free list, so a
  // new issue record always finds an entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_ret_valid <= 1'b0;
      credit_ret       <= '0;
    end else begin
      credit_ret_valid <= finish_go && rel_una != '0 || state == ST_TRUNC && discard != '0;
      credit_ret <= (state == ST_TRUNC) ? discard : CRED_W'(rel_una);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{cause_new.syndrome, cause_new.wqe_idx, row_rdata, cmpl_in_ready,
      flush_q.slots, flush_q.qpn, retire_entry.slots, retire_entry.first_psn};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |-> cmpl_in_ready)
  else $error("lyr_rtx_finish: completion queue overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_go |-> rel_una <= PSN_W'(CFG.psn_credits))
  else $error("lyr_rtx_finish: one acknowledgement returns %0d credits", rel_una);

  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid && !cmpl_ready |=> cmpl_valid)
  else $error("lyr_rtx_finish: completion withdrawn");

  // Read queue
  logic        read_append;
  read_queue_t queue_rdata;

  assign read_append = c_entry && c_job == JOB_APPEND && c_known && c_iss.wqe_op == 2'(WQE_READ);
  assign queue_rdata = row_rdata.read_queue;

  a_read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_append && queue_rdata.tracked == queue_rdata.count
          |-> queue_rdata.count < READ_CNT_W'(READ_SLOTS))
  else $error("lyr_rtx_finish: QP %0d queues a Read past %0d", c_qpn, READ_SLOTS);

  a_read_sent_again :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_append && queue_rdata.tracked < queue_rdata.count
          |-> c_iss.first_psn[READ_POS_W-1:0]
              == queue_rdata.first[queue_rdata.tracked[READ_CNT_W-2:0]])
  else $error("lyr_rtx_finish: QP %0d sends a Read again out of order", c_qpn);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_go && read_done |-> row_q.read_queue.tracked != '0)
  else $error("lyr_rtx_finish: QP %0d retired a Read that the queue does not track", fin_key);
`endif

endmodule
