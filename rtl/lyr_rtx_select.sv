// =============================================================================
// lyr_rtx_select.sv : retransmit input queues, record choice and hold
// =============================================================================

module lyr_rtx_select
  import lyr_pkg::*;
#(
    parameter type rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type hold_req_t  = lyr_pkg::hold_req_t,
    parameter int  ISS_DEPTH   = 8,
    parameter int  ACK_DEPTH   = 4,
    parameter int  CFG_DEPTH   = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic ready_en,

    input  logic     rtx_cfg_valid,
    input  rtx_cfg_t rtx_cfg,
    output logic     rtx_cfg_ready,

    input  logic       iss_valid,
    input  issue_rec_t iss,
    output logic       iss_ready,

    input  logic     ack_valid,
    input  ack_rec_t ack,
    output logic     ack_ready,

    // queue heads, popped by the engine
    output logic       cfg_head_valid,
    output rtx_cfg_t   cfg_head,
    input  logic       cfg_pop,
    output logic       iss_head_valid,
    output issue_rec_t iss_head,
    input  logic       iss_pop_late,
    output logic       ack_head_valid,
    output ack_rec_t   ack_head,
    input  logic       ack_pop,

    // choice, in the engine's idle cycle
    input  logic             pick,
    input  logic             entry_avail,
    output logic             is_nak,
    output logic             take_cfg,
    output logic             take_iss,
    output logic             take_append,
    output logic             take_extend,
    output logic             take_other,
    output logic             take_ack,
    output logic             take_nak,
    output logic             take_seq,
    output logic [QPN_W-1:0] pick_qpn,

    // hold of the QP under recovery
    input  logic                  release_hold,
    output logic                  hold_valid,
    output hold_req_t             hold,
    output logic                  hold_busy,
    output logic                  hold_held,
    output logic      [QPN_W-1:0] hold_qpn
);

  localparam logic [7:0] SYN_NAK_SEQ = 8'h60;

  typedef enum logic [1:0] {
    HOLD_NONE,
    HOLD_WAIT,
    HOLD_HELD
  } hold_state_e;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  logic                           iss_in_ready;
  logic                           ack_in_ready;
  logic                           cfg_in_ready;
  logic                           iss_pop;
  logic [$clog2(ISS_DEPTH+1)-1:0] iss_count_unused;
  logic [$clog2(ACK_DEPTH+1)-1:0] ack_count_unused;
  logic [$clog2(CFG_DEPTH+1)-1:0] cfg_count_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_en <= 1'b0;
    else ready_en <= 1'b1;
  end

  assign iss_ready     = iss_in_ready && ready_en;
  assign ack_ready     = ack_in_ready && ready_en;
  assign rtx_cfg_ready = cfg_in_ready && ready_en;

  lyr_fifo #(
      .T    (issue_rec_t),
      .DEPTH(ISS_DEPTH)
  ) u_iss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iss_valid && iss_ready),
      .in_data  (iss),
      .in_ready (iss_in_ready),
      .out_valid(iss_head_valid),
      .out_data (iss_head),
      .out_ready(iss_pop),
      .count    (iss_count_unused)
  );

  lyr_fifo #(
      .T    (ack_rec_t),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_valid && ack_ready),
      .in_data  (ack),
      .in_ready (ack_in_ready),
      .out_valid(ack_head_valid),
      .out_data (ack_head),
      .out_ready(ack_pop),
      .count    (ack_count_unused)
  );

  lyr_fifo #(
      .T    (rtx_cfg_t),
      .DEPTH(CFG_DEPTH)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rtx_cfg_valid && rtx_cfg_ready),
      .in_data  (rtx_cfg),
      .in_ready (cfg_in_ready),
      .out_valid(cfg_head_valid),
      .out_data (cfg_head),
      .out_ready(cfg_pop),
      .count    (cfg_count_unused)
  );

  // ===========================================================================
  // Record choice
  // ===========================================================================

  // Configuration goes first, so a QP is set up before its first issue record.
  // Issue records come next, so every issue record already queued is applied
  // before the next acknowledgement. The one exception is an append with no
  // free entry, which lets acknowledgements free some.

  hold_state_e hold_state;
  logic        is_seq_nak;
  logic        seq_wait;
  logic        iss_blocked;
  logic        hold_start;
  logic        hold_acked;

  assign is_nak      = !ack_head.is_rd_rsp && ack_head.syndrome[7:5] != 3'd0;
  assign iss_blocked = iss_head.kind == ISS_MESSAGE && !entry_avail;

  // A sequence error NAK stays at the head of the queue until its QP is held,
  // and the records behind it wait with it. Issue records keep flowing, which
  // is what brings the hold acknowledgement.
  assign is_seq_nak  = is_nak && ack_head.syndrome == SYN_NAK_SEQ;
  assign seq_wait    = is_seq_nak && hold_state != HOLD_HELD;
  assign take_cfg    = pick && cfg_head_valid;
  assign take_iss    = pick && !take_cfg && iss_head_valid && !iss_blocked;
  assign take_append = take_iss && iss_head.kind == ISS_MESSAGE;
  assign take_extend = take_iss && iss_head.kind == ISS_READ;
  assign take_other  = take_iss && !take_append && !take_extend;
  assign take_ack    = pick && !take_cfg && !take_iss && ack_head_valid && !is_nak;
  assign take_nak    = pick && !take_cfg && !take_iss && ack_head_valid && is_nak && !is_seq_nak;
  assign take_seq    = pick && !take_cfg && !take_iss && ack_head_valid && is_seq_nak && !seq_wait;
  assign iss_pop     = take_other || iss_pop_late;

  always_comb begin
    pick_qpn = ack_head.qpn;
    if (take_cfg) pick_qpn = cfg_head.qpn;
    else if (take_iss) pick_qpn = iss_head.qpn;
  end

  // ===========================================================================
  // Hold
  // ===========================================================================

  assign hold_start = hold_state == HOLD_NONE && ack_head_valid && is_seq_nak;
  assign hold_acked = hold_state == HOLD_WAIT && take_other && iss_head.kind == ISS_HOLD_ACK
      && iss_head.qpn == hold_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state <= HOLD_NONE;
      hold_qpn   <= '0;
      hold_valid <= 1'b0;
      hold       <= '0;
    end else begin
      hold_valid <= hold_start || release_hold;
      hold.qpn   <= hold_start ? ack_head.qpn : hold_qpn;
      hold.set   <= hold_start;
      if (hold_start) begin
        hold_state <= HOLD_WAIT;
        hold_qpn   <= ack_head.qpn;
      end else if (hold_acked) begin
        hold_state <= HOLD_HELD;
      end else if (release_hold) begin
        hold_state <= HOLD_NONE;
      end
    end
  end

  assign hold_busy = hold_state != HOLD_NONE;
  assign hold_held = hold_state == HOLD_HELD;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_other && iss_head.kind == ISS_HOLD_ACK |-> hold_state == HOLD_WAIT && iss_head.qpn == hold_qpn)
  else $error("lyr_rtx_select: hold acknowledgement for QP %0d not asked for", iss_head.qpn);

  a_iss_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && !iss_ready |=> iss_valid)
  else $error("lyr_rtx_select: issue record withdrawn");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_hold |-> hold_state == HOLD_HELD)
  else $error("lyr_rtx_select: release of a hold not acknowledged");
`endif

endmodule
