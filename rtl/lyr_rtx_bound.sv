// =============================================================================
// lyr_rtx_bound.sv : retransmit bound stage, window of a record
// =============================================================================

module lyr_rtx_bound
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter type rec_t = logic,
    parameter type row_t = logic
) (
    input logic clk,
    input logic rst_n,

    // row stage
    input logic c_bound,
    input rec_t c_rec,
    input logic c_known,
    input row_t row_rdata,
    input logic ack_cancel,

    // finish stage, whose row is forwarded
    input logic             finish_go,
    input logic             fin_done,
    input logic [QPN_W-1:0] fin_key,
    input row_t             row_q,
    input row_t             row_finish,

    // record in the bound stage, taken by the walk stage
    input  logic             handoff,
    output logic             b_valid,
    output rec_t             b_rec,
    output row_t             row_b,
    output logic [PSN_W-1:0] b_rel_psn,
    output logic [PSN_W-1:0] b_rel_psn_plus,
    output logic [PSN_W-1:0] b_rel_live,
    output logic [PSN_W-1:0] b_rel_live_less,
    output logic [PSN_W-1:0] b_rel_horizon,
    output logic [PSN_W-1:0] b_una_minus_one,
    output logic             b_walk_in_window,
    output logic             b_plus_in_window,
    output logic             b_live_below_plus,
    output logic             b_clamp,
    output logic             b_past_read,

    // second record, waiting behind the first
    output logic             b1_valid,
    output logic [QPN_W-1:0] b1_qpn
);

  logic b_replay_on;
  logic b_forward;
  logic b1_forward;
  logic c_forward;
  logic c_enter;
  row_t c_row;
  logic first_free;
  logic second_live;
  rec_t b1_rec;
  row_t row_b1;

  // compare split in halves, like the subtract
  function automatic logic psn_below(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[PSN_W-1:PSN_LOW_W] < b[PSN_W-1:PSN_LOW_W];
    high_equal = a[PSN_W-1:PSN_LOW_W] == b[PSN_W-1:PSN_LOW_W];
    low_less   = a[PSN_LOW_W-1:0] < b[PSN_LOW_W-1:0];
    return high_less || high_equal && low_less;
  endfunction

  // Positions are taken relative to the oldest unacknowledged PSN, from the
  // registered row, so no arithmetic follows the table read.
  assign b_rel_psn       = psn_minus(b_rec.walk_psn, row_b.una, 1'b0);
  assign b_rel_psn_plus  = psn_minus(b_rec.psn_plus, row_b.una, 1'b0);
  assign b_rel_live      = psn_minus(row_b.mode.run.live, row_b.una, 1'b0);
  assign b_rel_live_less = psn_minus(row_b.mode.run.live, row_b.una, 1'b1);
  assign b_rel_horizon   = psn_minus(row_b.mode.run.horizon, row_b.una, 1'b0);

  // The window compares of (a - base) < (b - base) are made from three
  // compares side by side instead of a subtraction ahead of a compare,
  // because they end on the slowest path of the stage.
  function automatic logic relative_less(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b,
                                         input logic [PSN_W-1:0] base);
    logic a_wrapped;
    logic b_wrapped;
    a_wrapped = psn_below(a, base);
    b_wrapped = psn_below(b, base);
    return (a_wrapped == b_wrapped) ? psn_below(a, b) : b_wrapped;
  endfunction

  logic b_walk_below_next;
  logic b_walk_below_horizon;
  logic b_plus_below_next;
  logic b_plus_below_horizon;

  assign b_walk_below_next    = relative_less(b_rec.walk_psn, row_b.nxt, row_b.una);
  assign b_walk_below_horizon = relative_less(b_rec.walk_psn, row_b.mode.run.horizon, row_b.una);
  assign b_plus_below_next    = relative_less(b_rec.psn_plus, row_b.nxt, row_b.una);
  assign b_plus_below_horizon = relative_less(b_rec.psn_plus, row_b.mode.run.horizon, row_b.una);
  assign b_live_below_plus    = relative_less(row_b.mode.run.live, b_rec.psn_plus, row_b.una);
  assign b_walk_in_window     = b_walk_below_next || b_replay_on && b_walk_below_horizon;
  assign b_plus_in_window     = b_plus_below_next || b_replay_on && b_plus_below_horizon;

  // During a replay the window reaches at least to the horizon. Nothing at or
  // past the live PSN is acknowledged, in a replay or not. A Read response
  // there is dropped, and an ACK or NAK is cut back to it.
  assign b_replay_on          = row_b.state == QPS_RTS && row_b.mode.run.replay;
  assign b_clamp              = row_b.state == QPS_RTS && b_live_below_plus && !b_rec.is_rsp;
  assign b_una_minus_one      = psn_minus(row_b.una, PSN_W'(1), 1'b0);

  // A record past the oldest waiting Read's response while a rewind has left
  // that Read unsent. The low bits are compared relative to the oldest
  // unacknowledged PSN, and a record that shares those bits with it without
  // naming it lies 4,096 PSNs ahead.
  logic                  read_unsent;
  logic [READ_POS_W-1:0] read_first;
  logic [READ_POS_W-1:0] plus_low;
  logic [READ_POS_W-1:0] una_low;
  logic                  first_wrapped;
  logic                  plus_wrapped;
  logic                  plus_ahead;

  assign read_unsent   = row_b.read_queue.count != '0 && row_b.read_queue.tracked == '0;
  assign read_first    = row_b.read_queue.first[0];
  assign plus_low      = b_rec.psn_plus[READ_POS_W-1:0];
  assign una_low       = row_b.una[READ_POS_W-1:0];
  assign first_wrapped = read_first < una_low;
  assign plus_wrapped  = plus_low < una_low;
  assign plus_ahead    = (first_wrapped == plus_wrapped) ? read_first < plus_low : plus_wrapped;
  assign b_past_read   = read_unsent
      && (plus_ahead || plus_low == una_low && b_rec.psn_plus != row_b.una);

  // The stage holds two records, so that an ACK record can be picked while
  // the one before it still waits here. Only ACK records use the second slot,
  // because every other record of the stage runs alone. A cancel clears the
  // valid bits only, to keep it off the selects of the row registers.
  assign c_enter              = c_bound && !(ack_cancel && c_rec.job == JOB_ACK);
  assign first_free           = !b_valid || handoff;
  assign second_live          = b1_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= 1'b0;
      b1_valid <= 1'b0;
    end else if (first_free) begin
      b_valid  <= second_live ? !ack_cancel : c_enter;
      b1_valid <= second_live && c_enter;
    end else begin
      b_valid  <= !(ack_cancel && b_rec.job == JOB_ACK);
      b1_valid <= second_live ? !ack_cancel : c_enter;
    end
  end

  // The finish stage writes the row of a QP waiting here, so its new row is
  // taken over. It waits while that record is still in the row stage.
  assign b_forward  = b_valid && finish_go && fin_key == b_rec.qpn;
  assign b1_forward = b1_valid && finish_go && fin_key == b1_rec.qpn;

  // A record read its row in the cycle before the finish stage wrote it, so
  // it takes the written row, which the finish stage keeps for a cycle.
  assign c_forward  = fin_done && fin_key == c_rec.qpn;
  assign c_row      = c_forward ? row_q : row_rdata;

  always_ff @(posedge clk) begin
    if (first_free && second_live) begin
      b_rec <= b1_rec;
      row_b <= b1_forward ? row_finish : row_b1;
    end else if (first_free && c_bound) begin
      b_rec       <= c_rec;
      b_rec.known <= c_known;
      row_b       <= c_row;
    end else if (b_forward) begin
      row_b <= row_finish;
    end

    if (c_bound && second_live == first_free) begin
      b1_rec       <= c_rec;
      b1_rec.known <= c_known;
      row_b1       <= c_row;
    end else if (b1_forward) begin
      row_b1 <= row_finish;
    end
  end

  assign b1_qpn = b1_rec.qpn;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_bound_free :
  assert property (@(posedge clk) disable iff (!rst_n) c_enter |-> first_free || !second_live)
  else $error("lyr_rtx_bound: bound stage full when the row stage passed a record");

  // an unsent Read lies at or past the live PSN
  logic [READ_POS_W-1:0] rel_first;
  assign rel_first = read_first - una_low;

  a_unsent_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid && row_b.state == QPS_RTS && read_unsent |-> PSN_W'(rel_first) >= b_rel_live)
  else $error("lyr_rtx_bound: QP %0d has an unsent Read before its live PSN", b_rec.qpn);
`endif

endmodule
