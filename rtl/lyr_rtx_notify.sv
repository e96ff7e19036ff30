// =============================================================================
// lyr_rtx_notify.sv : retransmit timer commands, blocking and statistics
// =============================================================================

module lyr_rtx_notify
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      row_t      = logic,
    parameter type      tmr_cmd_t  = lyr_pkg::tmr_cmd_t,
    parameter type      tmr_fire_t = lyr_pkg::tmr_fire_t,
    parameter type      stat_ev_t  = lyr_regs_pkg::stat_ev_t
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] prescale,

    // engine steps
    input logic                   issue_write,
    input logic                   finish_ack,
    input logic                   step_trunc,
    input logic                   walk_ack,
    input rec_kind_e              rec_kind,
    input logic      [ QPN_W-1:0] event_qpn,
    input row_t                   issue_row,
    input row_t                   walk_row,
    input row_t                   row_q,
    input row_t                   row_finish,
    input logic                   list_was_empty,
    input logic                   known_q,
    input logic      [ PSN_W-1:0] rel_una,
    input logic      [CRED_W-1:0] discard,
    input logic                   fire_write,
    input logic                   move_error,
    input logic                   move_reset,
    input logic                   trunc_keep,
    input logic      [       4:0] rec_code,
    input logic                   config_unblock,
    input logic                   gate_after_issue,
    input logic                   gate_after_walk,

    // events
    input logic             decide_ack,
    input logic             decide_rec,
    input logic             decide_check,
    input logic             walk_drop,
    input logic             rec_drop,
    input logic             rec_is_nak,
    input logic             state_drop,
    input logic             bad_rsp,
    input logic             cause_valid,
    input logic [      2:0] cause_status,
    input logic [PSN_W-1:0] err_psn,
    input logic             nak_settled,
    input logic             nak_stale,
    input logic             take_junk,
    input logic             implied,
    input logic             rd_err_taken,
    input logic             take_other,

    // timer
    output logic      tmr_in_ready,
    output logic      tmr_cmd_valid,
    output logic      tmr_active,
    output logic      fire_valid,
    output tmr_fire_t fire,
    input  logic      fire_ready,

    // scheduler
    output logic             block_valid,
    output logic [QPN_W-1:0] block_qpn,
    output logic             block_set,
    output logic             block_read,
    output logic [      1:0] block_count,

    // statistics
    output stat_ev_t stat_ev
);

  localparam int TMR_DEPTH = 2;

  // ===========================================================================
  // Timer commands
  // ===========================================================================

  // The ACK timer runs while the list holds entries. An RNR wait owns the
  // QP's deadline, so nothing else arms or disarms it meanwhile.

  logic           tmr_push;
  tmr_cmd_t       tmr_push_cmd;
  tmr_cmd_t       tmr_cmd;
  logic           tmr_cmd_ready;
  logic     [1:0] tmr_count_unused;
  logic           move_any;

  assign move_any = move_error || move_reset;

  always_comb begin
    tmr_push          = 1'b0;
    tmr_push_cmd      = '0;
    tmr_push_cmd.qpn  = event_qpn;
    tmr_push_cmd.op   = TMR_ACK;
    tmr_push_cmd.code = row_q.timeout;
    if (issue_write) begin
      tmr_push          = list_was_empty && known_q && !issue_row.retry.rnr_wait;
      tmr_push_cmd.code = issue_row.timeout;
    end
    if (finish_ack) begin
      tmr_push = rel_una != '0 && !row_q.retry.rnr_wait;
      if (row_finish.empty) tmr_push_cmd.op = TMR_DISARM;
    end
    if (fire_write) begin
      tmr_push          = !walk_row.empty;
      tmr_push_cmd.code = walk_row.timeout;
    end
    if (step_trunc) begin
      tmr_push = 1'b1;
      if (move_any || !trunc_keep) tmr_push_cmd.op = TMR_DISARM;
      if (!move_any && rec_kind == REC_RNR) begin
        tmr_push_cmd.op   = TMR_RNR;
        tmr_push_cmd.code = rec_code;
      end
    end
    if (tmr_push_cmd.op == TMR_DISARM) tmr_push_cmd.code = '0;
  end

  lyr_fifo #(
      .T    (tmr_cmd_t),
      .DEPTH(TMR_DEPTH)
  ) u_tmr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tmr_push),
      .in_data  (tmr_push_cmd),
      .in_ready (tmr_in_ready),
      .out_valid(tmr_cmd_valid),
      .out_data (tmr_cmd),
      .out_ready(tmr_cmd_ready),
      .count    (tmr_count_unused)
  );

  lyr_rtx_timer #(
      .CFG       (CFG),
      .tmr_cmd_t (tmr_cmd_t),
      .tmr_fire_t(tmr_fire_t)
  ) u_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (tmr_active),
      .prescale  (prescale),
      .cmd_valid (tmr_cmd_valid),
      .cmd       (tmr_cmd),
      .cmd_ready (tmr_cmd_ready),
      .fire_valid(fire_valid),
      .fire      (fire),
      .fire_ready(fire_ready)
  );

  // ===========================================================================
  // Scheduler blocking
  // ===========================================================================

  // Up to two updates per record leave one per cycle. The Read gate update
  // goes first, so that a scheduler which does not yet tell the two apart
  // still ends with the QP blocked.

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic             set;
    logic             read;
  } block_msg_t;

  logic       block_load;
  logic       block_two;
  block_msg_t block_first;
  block_msg_t block_second;
  block_msg_t block_head;
  block_msg_t block_next;

  always_comb begin
    block_load       = 1'b0;
    block_two        = 1'b0;
    block_first      = '0;
    block_first.qpn  = event_qpn;
    block_first.read = 1'b1;
    block_second     = '0;
    block_second.qpn = event_qpn;
    if (config_unblock) begin
      block_load = 1'b1;
      block_two  = 1'b1;
    end
    if (step_trunc && move_any) begin
      block_load       = 1'b1;
      block_two        = 1'b1;
      block_second.set = move_error;
    end
    if (step_trunc && !move_any) begin
      block_load       = 1'b1;
      block_two        = rec_kind == REC_RNR;
      block_second.set = 1'b1;
    end
    if (gate_after_issue || gate_after_walk) block_load = 1'b1;
    if (fire_write) begin
      block_load       = 1'b1;
      block_first.read = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
      block_head  <= '0;
      block_next  <= '0;
    end else if (block_load) begin
      block_count <= block_two ? 2'd2 : 2'd1;
      block_head  <= block_first;
      block_next  <= block_second;
    end else if (block_count != '0) begin
      block_count <= block_count - 1'b1;
      block_head  <= block_next;
    end
  end

  assign block_valid = block_count != '0;
  assign block_qpn   = block_head.qpn;
  assign block_set   = block_head.set;
  assign block_read  = block_head.read;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic rec_taken;
  logic nak_code_access;
  logic nak_code_op;

  assign rec_taken = decide_rec && !rec_drop && !nak_stale;
  assign nak_code_access = rec_code == 5'd2;
  assign nak_code_op = rec_code == 5'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ev <= '0;
    end else begin
      stat_ev <= '0;
      stat_ev.nak_seq <= nak_settled && rec_kind == REC_SEQ
          || step_trunc && rec_kind == REC_IMPLIED;
      stat_ev.nak_rnr <= nak_settled && rec_kind == REC_RNR;
      stat_ev.nak_invalid_req   <= nak_settled && rec_kind == REC_FATAL && !nak_code_access
          && !nak_code_op;
      stat_ev.nak_remote_access <= nak_settled && rec_kind == REC_FATAL && nak_code_access;
      stat_ev.nak_remote_op <= nak_settled && rec_kind == REC_FATAL && nak_code_op;
      stat_ev.timeout <= rec_taken && rec_kind == REC_TIMEOUT;
      stat_ev.drop_state        <= (decide_ack && walk_drop || (decide_rec || decide_check) && rec_drop && rec_is_nak)
          && state_drop;
      stat_ev.drop_window       <= (decide_ack && walk_drop || (decide_rec || decide_check) && rec_drop && rec_is_nak)
          && !state_drop || bad_rsp;
      if (step_trunc) begin
        stat_ev.retx     <= move_any ? '0 : discard;
        stat_ev.rnr_wait <= !move_any && rec_kind == REC_RNR;
        if (move_error && cause_valid) begin
          stat_ev.err_valid <= 1'b1;
          stat_ev.err_qpn   <= event_qpn;
          stat_ev.err_cause <= cmpl_status_e'(8'(cause_status));
          stat_ev.err_psn   <= err_psn;
        end
      end
    end
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  localparam int EVENT_W = 32;

  logic [EVENT_W-1:0] cnt_drop;
  logic [EVENT_W-1:0] cnt_nak;
  logic [EVENT_W-1:0] cnt_implied;
  logic [EVENT_W-1:0] cnt_rd_err;
  logic [EVENT_W-1:0] cnt_hold_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_drop     <= '0;
      cnt_nak      <= '0;
      cnt_implied  <= '0;
      cnt_rd_err   <= '0;
      cnt_hold_ack <= '0;
    end else begin
      if (decide_ack && walk_drop || bad_rsp || (decide_rec || decide_check) && rec_drop && rec_is_nak)
      begin
        cnt_drop <= cnt_drop + 1'b1;
      end
      if (take_junk || rec_taken && rec_is_nak) cnt_nak <= cnt_nak + 1'b1;
      if (implied && walk_ack) cnt_implied <= cnt_implied + 1'b1;
      if (rd_err_taken) cnt_rd_err <= cnt_rd_err + 1'b1;
      if (take_other) cnt_hold_ack <= cnt_hold_ack + 1'b1;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{issue_row, walk_row, row_q, row_finish};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_tmr_room :
  assert property (@(posedge clk) disable iff (!rst_n) tmr_push |-> tmr_in_ready)
  else $error("lyr_rtx_notify: timer command queue overflow");

  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n) block_load |-> block_count == '0)
  else $error("lyr_rtx_notify: scheduler update lost");
`endif

endmodule
