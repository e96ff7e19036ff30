// =============================================================================
// lyr_wqe_prefetch_wait.sv : QPs waiting for free slots or the cap
// =============================================================================

module lyr_wqe_prefetch_wait
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG      = LYR_CFG,
    localparam int       NUM_QP   = CFG.num_qp,
    localparam int       FREE_W   = $clog2(CFG.wqe_slots + 1),
    localparam int       GROUP    = 32,
    localparam int       GROUPS   = NUM_QP / GROUP,
    localparam int       GRP_W    = $clog2(GROUPS),
    localparam int       BIT_W    = $clog2(GROUP),
    localparam int       RESERVE  = 4,
    localparam int       WAKE_GAP = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // state of one QP, answered the cycle after the query
    input  logic [QPN_W-1:0] query_qpn,
    output logic             query_cap,
    output logic             query_free,

    // updates at commit
    input logic [QPN_W-1:0] upd_qpn,
    input logic             set_cap,
    input logic             clr_cap,
    input logic             set_free,
    input logic             clr_free,

    input logic [FREE_W-1:0] free_count,

    // QP to wake
    output logic             wake_valid,
    output logic [QPN_W-1:0] wake_qpn,
    input  logic             wake_ready
);

  // ===========================================================================
  // Bitmaps
  // ===========================================================================

  logic [NUM_QP-1:0] wait_cap;
  logic [NUM_QP-1:0] wait_free;

  // The query is made in stage 2 and read at the commit in stage 3. An update of the same QP
  // lands three cycles before its next commit, and a wake clear that slips in between only
  // repeats a fetch request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_cap  <= 1'b0;
      query_free <= 1'b0;
    end else begin
      query_cap  <= wait_cap[query_qpn];
      query_free <= wait_free[query_qpn];
    end
  end

  logic wake_take;

  assign wake_take = wake_valid & wake_ready;

  // The updates reach the bitmaps a cycle late, so the late clear conditions and the wake
  // handshake each feed one flop and not the 1,024-way decode. The next operation of the same QP
  // commits three cycles later at the earliest, and the scanner rests after a wake.
  logic             upd_q;
  logic [QPN_W-1:0] upd_qpn_q;
  logic             set_cap_q;
  logic             clr_cap_q;
  logic             set_free_q;
  logic             clr_free_q;
  logic             wake_take_q;
  logic [QPN_W-1:0] wake_qpn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_q       <= 1'b0;
      upd_qpn_q   <= '0;
      set_cap_q   <= 1'b0;
      clr_cap_q   <= 1'b0;
      set_free_q  <= 1'b0;
      clr_free_q  <= 1'b0;
      wake_take_q <= 1'b0;
      wake_qpn_q  <= '0;
    end else begin
      upd_q       <= set_cap | clr_cap | set_free | clr_free;
      upd_qpn_q   <= upd_qpn;
      set_cap_q   <= set_cap;
      clr_cap_q   <= clr_cap;
      set_free_q  <= set_free;
      clr_free_q  <= clr_free;
      wake_take_q <= wake_take;
      wake_qpn_q  <= wake_qpn;
    end
  end

  // a commit update of the same QP wins over the scanner clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cap  <= '0;
      wait_free <= '0;
    end else begin
      if (wake_take_q) wait_free[wake_qpn_q] <= 1'b0;
      if (set_cap_q) wait_cap[upd_qpn_q] <= 1'b1;
      else if (clr_cap_q) wait_cap[upd_qpn_q] <= 1'b0;
      if (set_free_q) wait_free[upd_qpn_q] <= 1'b1;
      else if (clr_free_q) wait_free[upd_qpn_q] <= 1'b0;
    end
  end

  // ===========================================================================
  // Scanner
  // ===========================================================================

  logic [GROUPS-1:0] group_any;
  logic              scan_go;
  logic              group_found;
  logic [ GRP_W-1:0] group_pick;
  logic [ GRP_W-1:0] group_ptr;
  logic              group_valid;
  logic [ GRP_W-1:0] group_sel;
  logic [ GROUP-1:0] group_word;
  logic              bit_found;
  logic [ BIT_W-1:0] bit_pick;
  logic [       2:0] gap;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_any[g] = |wait_free[g*GROUP+:GROUP];
  end

  // ordinary waiters can only fetch while the reserve is untouched
  // the scan starts in the last gap cycle, which still has the clock
  assign scan_go = (free_count > FREE_W'(RESERVE)) & (|group_any) & ~group_valid & ~wake_valid
      & (gap <= 3'd1);

  // round robin over groups, from the pointer up, then from the bottom
  always_comb begin
    group_found = 1'b0;
    group_pick  = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_found = 1'b1;
        group_pick  = GRP_W'(g);
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g] && GRP_W'(g) >= group_ptr) group_pick = GRP_W'(g);
    end
  end

  assign group_word = wait_free[group_sel*GROUP+:GROUP];

  always_comb begin
    bit_found = 1'b0;
    bit_pick  = '0;
    for (int b = GROUP - 1; b >= 0; b--) begin
      if (group_word[b]) begin
        bit_found = 1'b1;
        bit_pick  = BIT_W'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ptr   <= '0;
      group_valid <= 1'b0;
      group_sel   <= '0;
      wake_valid  <= 1'b0;
      wake_qpn    <= '0;
      gap         <= '0;
    end else begin
      if (gap != '0) gap <= gap - 1'b1;

      if (scan_go && group_found) begin
        group_valid <= 1'b1;
        group_sel   <= group_pick;
      end

      if (group_valid) begin
        group_valid <= 1'b0;
        group_ptr   <= group_sel + 1'b1;
        if (bit_found) begin
          wake_valid <= 1'b1;
          wake_qpn   <= {group_sel, bit_pick};
        end else begin
          gap <= 3'd1;
        end
      end

      // space wakes out so that woken QPs take slots before the next one is picked
      if (wake_take) begin
        wake_valid <= 1'b0;
        gap        <= 3'(WAKE_GAP);
      end
    end
  end

  assign active = group_valid | wake_valid | (gap != '0) | upd_q | wake_take_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wake_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid && !wake_ready |=> wake_valid && $stable(
      wake_qpn
  ))
  else $error("lyr_wqe_prefetch_wait: wake request dropped");
  a_update_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_cap && set_free))
  else $error("lyr_wqe_prefetch_wait: QP waits for two reasons");
`endif

endmodule
