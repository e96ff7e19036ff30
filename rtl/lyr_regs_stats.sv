// =============================================================================
// lyr_regs_stats.sv : traffic counters and error log
// =============================================================================

module lyr_regs_stats
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
#(
    parameter type stat_ev_t = lyr_regs_pkg::stat_ev_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic pending,

    // events
    input logic                         ev_frame,
    input logic     [FRAME_BYTES_W-1:0] ev_frame_bytes,
    input logic                         ev_qpc_access,
    input logic                         ev_rec_drop,
    input logic                         ev_cmpl,
    input stat_ev_t                     stat_ev,

    // register window, error log and counters
    input  logic                       rd,
    input  logic                       wr,
    input  reg_word_t                  word,
    input  logic      [APB_DATA_W-1:0] wdata,
    output logic      [APB_DATA_W-1:0] rdata
);

  localparam int STEP_W = CRED_W;
  localparam int KIND_W = $clog2(ERR_KINDS + 1);
  localparam int MTU_MAX = 4096;
  localparam int ICRC_BYTES = 4;
  localparam int FRAME_MAX = HDR_LEN_RETH + MTU_MAX + ICRC_BYTES;

  // ===========================================================================
  // Event counters
  // ===========================================================================

  logic [STAT_W-1:0] count[EVENT_COUNTERS];
  logic [STEP_W-1:0] step [EVENT_COUNTERS];

  always_comb begin
    for (int index = 0; index < EVENT_COUNTERS; index++) step[index] = '0;
    step[CNT_FRAMES]            = STEP_W'(ev_frame);
    step[CNT_QPC_ACCESS]        = STEP_W'(ev_qpc_access);
    step[CNT_REC_DROP]          = STEP_W'(ev_rec_drop);
    step[CNT_ACK_DROP_WINDOW]   = STEP_W'(stat_ev.drop_window);
    step[CNT_ACK_DROP_STATE]    = STEP_W'(stat_ev.drop_state);
    step[CNT_CMPL]              = STEP_W'(ev_cmpl);
    step[CNT_RETX]              = stat_ev.retx;
    step[CNT_TIMEOUT]           = STEP_W'(stat_ev.timeout);
    step[CNT_RNR_WAIT]          = STEP_W'(stat_ev.rnr_wait);
    step[CNT_NAK_SEQ]           = STEP_W'(stat_ev.nak_seq);
    step[CNT_NAK_RNR]           = STEP_W'(stat_ev.nak_rnr);
    step[CNT_NAK_REMOTE_ACCESS] = STEP_W'(stat_ev.nak_remote_access);
    step[CNT_NAK_INVALID_REQ]   = STEP_W'(stat_ev.nak_invalid_req);
    step[CNT_NAK_REMOTE_OP]     = STEP_W'(stat_ev.nak_remote_op);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < EVENT_COUNTERS; index++) count[index] <= '0;
    end else begin
      for (int index = 0; index < EVENT_COUNTERS; index++) begin
        if (step[index] != '0) count[index] <= count[index] + STAT_W'(step[index]);
      end
    end
  end

  // ===========================================================================
  // Byte counter
  // ===========================================================================

  // The carry out of the low word reaches the high word one cycle later, so
  // no stage holds more than a 32-bit add. A read of the low word captures
  // the high word with that carry included, and the high word reads the
  // capture, which makes a low-then-high read pair consistent.
  logic [STAT_W-1:0] bytes_lo;
  logic [STAT_W-1:0] bytes_hi;
  logic              bytes_carry;
  logic [STAT_W-1:0] bytes_hi_seen;
  logic              read_lo;

  assign read_lo = rd && word == REG_COUNTERS + reg_word_t'(CNT_BYTES_LO);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_lo      <= '0;
      bytes_hi      <= '0;
      bytes_carry   <= 1'b0;
      bytes_hi_seen <= '0;
    end else begin
      bytes_carry <= 1'b0;
      if (ev_frame) {bytes_carry, bytes_lo} <= {1'b0, bytes_lo} + (STAT_W + 1)'(ev_frame_bytes);
      if (bytes_carry) bytes_hi <= bytes_hi + 1'b1;
      if (read_lo) bytes_hi_seen <= bytes_hi + STAT_W'(bytes_carry);
    end
  end

  assign pending = bytes_carry;

  // ===========================================================================
  // Error log
  // ===========================================================================

  // Entry k holds the last error with completion status k + 1. A new error
  // in the cycle of a clearing write wins.
  logic [ QPN_W-1:0] err_qpn     [ERR_KINDS];
  logic [ PSN_W-1:0] err_psn     [ERR_KINDS];
  logic              err_valid   [ERR_KINDS];
  logic              err_overrun [ERR_KINDS];
  logic [KIND_W-1:0] log_kind;
  logic              log_hit;
  logic [KIND_W-1:0] window_kind;
  logic              window_qp;
  logic              window_hit;

  assign log_kind = KIND_W'(stat_ev.err_cause);
  assign log_hit     = stat_ev.err_valid
      && stat_ev.err_cause >= CST_LOCAL_ACCESS && stat_ev.err_cause <= CST_RNR_EXCEEDED;
  assign window_kind = word[KIND_W:1];
  assign window_qp = !word[0];
  assign window_hit  = word[REG_WORD_W-1:4] == REG_ERR_LOG[REG_WORD_W-1:4]
      && window_kind >= KIND_W'(1) && window_kind <= KIND_W'(ERR_KINDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < ERR_KINDS; kind++) begin
        err_qpn[kind]     <= '0;
        err_psn[kind]     <= '0;
        err_valid[kind]   <= 1'b0;
        err_overrun[kind] <= 1'b0;
      end
    end else begin
      for (int kind = 0; kind < ERR_KINDS; kind++) begin
        if (wr && window_hit && window_qp && window_kind == KIND_W'(kind + 1)) begin
          if (wdata[ERR_QP_VALID]) err_valid[kind] <= 1'b0;
          if (wdata[ERR_QP_OVERRUN]) err_overrun[kind] <= 1'b0;
        end
        if (log_hit && log_kind == KIND_W'(kind + 1)) begin
          err_qpn[kind]   <= stat_ev.err_qpn;
          err_psn[kind]   <= stat_ev.err_psn;
          err_valid[kind] <= 1'b1;
          if (err_valid[kind]) err_overrun[kind] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    rdata = '0;
    if (word[REG_WORD_W-1:4] == REG_COUNTERS[REG_WORD_W-1:4]) begin
      if (word[3:0] == CNT_BYTES_LO) rdata = bytes_lo;
      if (word[3:0] == CNT_BYTES_HI) rdata = bytes_hi_seen;
      for (int index = 0; index < EVENT_COUNTERS; index++) begin
        if (word[3:0] == 4'(index)) rdata = count[index];
      end
    end
    for (int kind = 0; kind < ERR_KINDS; kind++) begin
      if (window_hit && window_kind == KIND_W'(kind + 1)) begin
        if (window_qp) begin
          rdata[QPN_W-1:0]      = err_qpn[kind];
          rdata[ERR_QP_OVERRUN] = err_overrun[kind];
          rdata[ERR_QP_VALID]   = err_valid[kind];
        end else begin
          rdata = APB_DATA_W'(err_psn[kind]);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n) stat_ev.err_valid |-> log_hit)
  else $error("lyr_regs_stats: error log entry with a cause outside 1 to 6");
  a_frame_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ev_frame |-> ev_frame_bytes <= FRAME_BYTES_W'(FRAME_MAX))
  else $error("lyr_regs_stats: frame longer than the longest packet");
  a_retx_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stat_ev.retx <= CRED_W'(LYR_CFG.psn_credits))
  else $error("lyr_regs_stats: rewind of more PSNs than there are credits");
`endif

endmodule
