// =============================================================================
// lyr_rtx_errors.sv : pending payload read errors per QP
// =============================================================================

module lyr_rtx_errors
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG      = LYR_CFG,
    parameter type      rd_err_t = lyr_pkg::rd_err_t
) (
    input logic clk,
    input logic rst_n,
    input logic ready_en,

    input  logic    rd_err_valid,
    input  rd_err_t rd_err,
    output logic    rd_err_ready,

    // context write or reset of a QP, and the head's error move started
    input logic             discard_valid,
    input logic [QPN_W-1:0] discard_qpn,
    input logic             head_locked,

    output logic    err_head_valid,
    output rd_err_t err_head,
    input  logic    err_pop,
    output logic    err_queued
);

  localparam int NUM_QP = CFG.num_qp;
  localparam int COUNT_W = $clog2(NUM_QP + 1);

  // ===========================================================================
  // Report capture
  // ===========================================================================

  // Every report is taken at once. The payload streamer must never wait here,
  // because the hold of a QP reported earlier can wait on reorder regions
  // that only the streamer frees.

  logic                    in_valid;
  rd_err_t                 in_err;
  logic    [   NUM_QP-1:0] pending;
  logic    [   NUM_QP-1:0] pending_set;
  logic    [   NUM_QP-1:0] pending_clear;
  logic                    pick_valid;
  logic    [    QPN_W-1:0] pick_qpn;
  logic                    in_new;
  logic                    in_pending;
  logic    [  COUNT_W-1:0] pending_count;
  logic                    drop_valid;
  logic    [    QPN_W-1:0] drop_qpn;
  logic                    drop_hit;
  logic                    drop_now;
  logic                    pick_drop;
  logic    [   NUM_QP-1:0] pending_drop;
  logic    [   NUM_QP-1:0] request_drop;
  logic    [NUM_QP/32-1:0] drop_group_hot;
  logic    [         31:0] drop_low_hot;

  assign rd_err_ready = ready_en;

  // The pending bit of the reported QP is looked up as the report is taken,
  // with this cycle's set and clear applied, to keep the 1,024-way select
  // off the path into the pending bits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      in_err     <= '0;
      in_pending <= 1'b0;
    end else begin
      in_valid <= rd_err_valid && rd_err_ready;
      if (rd_err_valid && rd_err_ready) begin
        in_err     <= rd_err;
        in_pending <= pending[rd_err.qpn] && !(err_pop && pick_qpn == rd_err.qpn)
            && !(drop_now && drop_qpn == rd_err.qpn) || in_new && in_err.qpn == rd_err.qpn;
      end
    end
  end

  // A QP is halted in the payload DMA after its first failed packet, and a
  // context write drops its pending report, so a second report of a pending
  // QP belongs to the same run of the QP. The first report is kept, as the
  // error move acts on it.
  assign in_new = in_valid && (!in_pending || err_pop && pick_qpn == in_err.qpn
      || drop_now && drop_qpn == in_err.qpn);

  // ===========================================================================
  // Discard
  // ===========================================================================

  // A context write or a reset starts the QP afresh, so its pending report is
  // dropped a cycle after the command reaches the unit. Reports taken from
  // that cycle on are kept. The head is kept once its error move has started,
  // because the move then runs to its release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid     <= 1'b0;
      drop_qpn       <= '0;
      drop_hit       <= 1'b0;
      drop_group_hot <= '0;
      drop_low_hot   <= '0;
    end else begin
      drop_valid     <= discard_valid;
      drop_group_hot <= (NUM_QP / 32)'(discard_valid) << discard_qpn[QPN_W-1:5];
      if (discard_valid) begin
        drop_low_hot <= 32'(1) << discard_qpn[4:0];
        drop_qpn     <= discard_qpn;
        drop_hit     <= pending[discard_qpn] && !(err_pop && pick_qpn == discard_qpn)
            && !(drop_now && drop_qpn == discard_qpn) || in_new && in_err.qpn == discard_qpn;
      end
    end
  end

  assign drop_now = drop_valid && !(head_locked && pick_valid && pick_qpn == drop_qpn);
  assign pick_drop = drop_now && pick_valid && pick_qpn == drop_qpn;
  assign pending_drop = NUM_QP'(drop_now) << drop_qpn;

  // The picker's request is masked from registers only, to keep the hold
  // start off its path. The mask is decoded as the command arrives, so only
  // an AND of group and bit is left in the search. A locked head is masked
  // too, which is harmless because the picker holds its current pick.
  always_comb begin
    for (int g = 0; g < NUM_QP / 32; g++) begin
      request_drop[g*32+:32] = drop_low_hot & {32{drop_group_hot[g]}};
    end
  end

  // ===========================================================================
  // Pending bits
  // ===========================================================================

  assign pending_set = NUM_QP'(in_new) << in_err.qpn;
  assign pending_clear = NUM_QP'(err_pop) << pick_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      pending_count <= '0;
    end else begin
      pending       <= (pending & ~pending_clear & ~pending_drop) | pending_set;
      pending_count <= pending_count + COUNT_W'(in_new) - COUNT_W'(err_pop)
          - COUNT_W'(drop_now && drop_hit);
    end
  end

  assign err_queued = in_valid || pending_count != '0;

  // ===========================================================================
  // Pick and index read
  // ===========================================================================

  logic [NUM_QP/32-1:0] pick_group_unused;
  logic [         31:0] pick_low_unused;
  logic                 index_re;
  logic                 index_sent;
  logic                 index_read;
  logic [   WIDX_W-1:0] index_rdata;
  logic                 head_loaded;
  logic [   WIDX_W-1:0] head_idx;

  lyr_sched_pick #(
      .WIDTH  (NUM_QP),
      .GROUP_W(32)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (pending & ~request_drop),
      .pick_valid    (pick_valid),
      .pick_idx      (pick_qpn),
      .pick_group_hot(pick_group_unused),
      .pick_low_hot  (pick_low_unused),
      .pick_taken    (err_pop || pick_drop)
  );

  // Staged, so that the pick drives row registers and not the macro pins.
  lyr_ram_1r1w #(
      .DEPTH (NUM_QP),
      .WIDTH (WIDX_W),
      .STAGED(1'b1)
  ) u_index_ram (
      .clk  (clk),
      .re   (index_re),
      .raddr(pick_qpn),
      .rdata(index_rdata),
      .we   (in_new),
      .waddr(in_err.qpn),
      .wdata(in_err.wqe_idx)
  );

  // One read per picked QP. A read in flight for a released pick is ignored.
  assign index_re = pick_valid && !head_loaded && !index_sent && !index_read && !pick_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_sent  <= 1'b0;
      index_read  <= 1'b0;
      head_loaded <= 1'b0;
      head_idx    <= '0;
    end else begin
      index_sent <= index_re;
      index_read <= index_sent && !pick_drop;
      if (err_pop || pick_drop) head_loaded <= 1'b0;
      else if (index_read) head_loaded <= 1'b1;
      if (index_read) head_idx <= index_rdata;
    end
  end

  assign err_head_valid   = head_loaded;
  assign err_head.qpn     = pick_qpn;
  assign err_head.wqe_idx = head_idx;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) err_pop |-> err_head_valid)
  else $error("lyr_rtx_errors: read error taken with none picked");

  a_head_pending :
  assert property (@(posedge clk) disable iff (!rst_n) err_head_valid |-> pick_valid && pending[pick_qpn])
  else $error("lyr_rtx_errors: picked QP %0d has no pending read error", pick_qpn);

  a_in_pending :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_pending == pending[in_err.qpn])
  else $error("lyr_rtx_errors: early pending lookup of QP %0d is stale", in_err.qpn);

  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_now && !(in_new && in_err.qpn == drop_qpn) |=> !pending[$past(drop_qpn)])
  else $error("lyr_rtx_errors: discarded read error of QP %0d still pending", $past(drop_qpn));

  a_drop_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_drop == (NUM_QP'(drop_valid) << drop_qpn))
  else $error("lyr_rtx_errors: decoded discard mask differs from QP %0d", drop_qpn);

  a_locked_kept :
  assert property (@(posedge clk) disable iff (!rst_n) head_locked && err_head_valid |=> err_head_valid
      || $past(err_pop))
  else $error("lyr_rtx_errors: head of a started error move dropped");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) pending_count == COUNT_W'($countones(
      pending
  )))
  else $error("lyr_rtx_errors: pending count %0d differs from the pending bits", pending_count);
`endif

endmodule
