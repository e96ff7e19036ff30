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
    output logic             b_replay_on,
    output logic             b_live_below_plus,
    output logic             b_clamp
);

  logic b_forward;
  logic c_forward;

  // Positions are taken relative to the oldest unacknowledged PSN, from the
  // registered row, so no arithmetic follows the table read.
  localparam int PSN_LOW_W = PSN_W / 2;
  localparam int PSN_HIGH_W = PSN_W - PSN_LOW_W;

  // Subtracts and compares of the stage are split in two halves, with the
  // upper half formed for both carries, because synthesis maps a 24-bit
  // subtract to a ripple chain that takes most of the cycle.
  function automatic logic [PSN_W-1:0] psn_minus(input logic [PSN_W-1:0] a,
                                                 input logic [PSN_W-1:0] b, input logic borrow);
    logic [PSN_LOW_W:0] low;
    logic [PSN_HIGH_W-1:0] high_carry;
    logic [PSN_HIGH_W-1:0] high_plain;
    low = {1'b0, a[PSN_LOW_W-1:0]} + {1'b0, ~b[PSN_LOW_W-1:0]} + (PSN_LOW_W + 1)'(!borrow);
    high_plain = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W];
    high_carry = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W] + 1'b1;
    return {low[PSN_LOW_W] ? high_carry : high_plain, low[PSN_LOW_W-1:0]};
  endfunction

  function automatic logic psn_below(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[PSN_W-1:PSN_LOW_W] < b[PSN_W-1:PSN_LOW_W];
    high_equal = a[PSN_W-1:PSN_LOW_W] == b[PSN_W-1:PSN_LOW_W];
    low_less   = a[PSN_LOW_W-1:0] < b[PSN_LOW_W-1:0];
    return high_less || high_equal && low_less;
  endfunction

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

  // During a replay the window reaches at least to the horizon, and nothing at
  // or past the live PSN is acknowledged. A Read response there is dropped, and
  // an ACK or NAK is cut back to it.
  assign b_replay_on          = row_b.state == QPS_RTS && row_b.mode.run.replay;
  assign b_clamp              = b_replay_on && b_live_below_plus && !b_rec.is_rsp;
  assign b_una_minus_one      = psn_minus(row_b.una, PSN_W'(1), 1'b0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (c_bound) b_valid <= !(ack_cancel && c_rec.job == JOB_ACK);
    else if (handoff || ack_cancel && b_rec.job == JOB_ACK) b_valid <= 1'b0;
  end

  // The finish stage writes the row of the QP waiting here, so its new row is
  // taken over. It waits while that record is still in the row stage.
  assign b_forward = b_valid && finish_go && fin_key == b_rec.qpn;

  // A record read its row in the cycle in which the finish stage wrote it, so
  // it takes the written row, which the finish stage keeps for a cycle.
  assign c_forward = fin_done && fin_key == c_rec.qpn;

  always_ff @(posedge clk) begin
    if (c_bound) begin
      b_rec       <= c_rec;
      b_rec.known <= c_known;
      row_b       <= c_forward ? row_q : row_rdata;
    end else if (b_forward) begin
      row_b <= row_finish;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_bound_free :
  assert property (@(posedge clk) disable iff (!rst_n) c_bound |-> !b_valid || handoff)
  else $error("lyr_rtx_bound: bound stage full when the row stage passed a record");
`endif

endmodule
