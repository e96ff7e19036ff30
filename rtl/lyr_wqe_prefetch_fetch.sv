// =============================================================================
// lyr_wqe_prefetch_fetch.sv : WQE fetch IDs, read requests and read data
// =============================================================================

module lyr_wqe_prefetch_fetch
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG       = LYR_CFG,
    localparam int       SLOTS     = CFG.wqe_slots,
    localparam int       SL_W      = $clog2(SLOTS),
    localparam int       WQE_MAX   = 4,
    localparam int       FETCH_IDS = 4,
    localparam int       FID_W     = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // ID for a fetch granted in stage 0
    output logic             id_any,
    output logic [FID_W-1:0] id_pick,
    input  logic             issue_en,
    input  logic [QPN_W-1:0] issue_qpn,

    // stage 3 commit of one fetch ID
    input  logic [  FID_W-1:0] commit_fid,
    input  logic               req_en,
    input  logic [ ADDR_W-1:0] req_addr,
    input  logic [        2:0] req_n,
    input  logic               req_drain,
    input  logic [   SL_W-1:0] req_slot    [WQE_MAX],
    input  logic               end_en,
    output logic               commit_stale,
    output logic               commit_drain,
    output logic [   SL_W-1:0] commit_slot [WQE_MAX],
    output logic [WQE_MAX-1:0] commit_mask,

    // drop of a QP's fetches
    input logic             drop_en,
    input logic [QPN_W-1:0] drop_qpn,

    // AXI read, read data already registered
    output logic    ar_valid,
    output axi_ar_t ar,
    input  logic    ar_ready,
    input  logic    r_valid,
    input  axi_r_t  r,

    // WQE buffer and slot table writes
    output logic            buf_we,
    output logic [  SL_W:0] buf_waddr,
    output logic            cnt_we,
    output logic            valid_we,
    output logic [SL_W-1:0] data_slot,
    output logic [     2:0] data_count,
    output logic [     1:0] data_op,

    // returned fetches
    output logic             done_valid,
    output logic [FID_W-1:0] done_fid,
    output logic [QPN_W-1:0] done_qpn,
    input  logic             done_ready
);

  // ===========================================================================
  // Fetch IDs
  // ===========================================================================

  logic [FETCH_IDS-1:0] fetch_busy;
  logic [FETCH_IDS-1:0] fetch_stale;
  logic [FETCH_IDS-1:0] fetch_drain;
  logic [    QPN_W-1:0] fetch_qpn   [FETCH_IDS];
  logic [     SL_W-1:0] fetch_slot  [FETCH_IDS] [WQE_MAX];
  logic [          2:0] fetch_count [FETCH_IDS];
  logic [          2:0] fetch_beat  [FETCH_IDS];
  logic [          2:0] r_beat;
  logic [    FID_W-1:0] r_fid;
  logic                 r_take;

  always_comb begin
    id_any  = 1'b0;
    id_pick = '0;
    for (int k = FETCH_IDS - 1; k >= 0; k--) begin
      if (!fetch_busy[k]) begin
        id_any  = 1'b1;
        id_pick = FID_W'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy  <= '0;
      fetch_stale <= '0;
      fetch_drain <= '0;
    end else begin
      if (req_en) fetch_drain[commit_fid] <= req_drain;
      if (issue_en) begin
        fetch_busy[id_pick]  <= 1'b1;
        fetch_stale[id_pick] <= 1'b0;
      end
      if (end_en) fetch_busy[commit_fid] <= 1'b0;
      for (int k = 0; k < FETCH_IDS; k++) begin
        if (drop_en && fetch_busy[k] && fetch_qpn[k] == drop_qpn) fetch_stale[k] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_en) fetch_qpn[id_pick] <= issue_qpn;
    if (req_en) begin
      fetch_count[commit_fid] <= req_n;
      fetch_beat[commit_fid]  <= '0;
      for (int j = 0; j < WQE_MAX; j++) fetch_slot[commit_fid][j] <= req_slot[j];
    end
    if (r_take) fetch_beat[r_fid] <= r_beat + 1'b1;
  end

  assign commit_stale = fetch_stale[commit_fid];
  assign commit_drain = fetch_drain[commit_fid];
  assign commit_slot  = fetch_slot[commit_fid];

  always_comb begin
    for (int j = 0; j < WQE_MAX; j++) commit_mask[j] = 3'(j) < fetch_count[commit_fid];
  end

  // ===========================================================================
  // Read requests
  // ===========================================================================

  axi_ar_t                           ar_in;
  logic                              ar_in_ready;
  logic    [$clog2(FETCH_IDS+1)-1:0] ar_count;

  always_comb begin
    ar_in      = '0;
    ar_in.id   = AXI_ID_WQE_BASE + AXI_ID_W'(commit_fid);
    ar_in.addr = req_addr;
    ar_in.len  = 8'({req_n, 1'b0} - 4'd1);
    ar_in.user = '0;
  end

  lyr_fifo #(
      .T    (axi_ar_t),
      .DEPTH(FETCH_IDS)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_en),
      .in_data  (ar_in),
      .in_ready (ar_in_ready),
      .out_valid(ar_valid),
      .out_data (ar),
      .out_ready(ar_ready),
      .count    (ar_count)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [7:0] r_count_byte;
  logic [7:0] r_op_byte;

  assign r_take = r_valid;
  assign r_fid = r.id[FID_W-1:0];
  assign r_beat = fetch_beat[r_fid];
  assign data_slot = fetch_slot[r_fid][r_beat[2:1]];
  assign buf_we = r_take & ~fetch_stale[r_fid];
  assign buf_waddr = {data_slot, r_beat[0]};
  assign cnt_we = buf_we & ~r_beat[0];
  assign valid_we = buf_we & r_beat[0];

  // slot_count of a WQE, 0 read as 1 and anything past 4 as 4
  assign r_count_byte = r.data[23:16];
  assign data_count = (r_count_byte == 8'd0) ? 3'd1
      : (r_count_byte > 8'(WQE_MAX)) ? 3'(WQE_MAX) : r_count_byte[2:0];

  // opcode for flush records, unknown values reported as Send
  assign r_op_byte = r.data[7:0];
  assign data_op = (r_op_byte <= 8'd2) ? r_op_byte[1:0] : 2'd0;

  // ===========================================================================
  // Returned fetches
  // ===========================================================================

  logic                           done_push;
  logic                           done_in_ready;
  logic [$clog2(FETCH_IDS+1)-1:0] done_count;

  assign done_push = r_take & r.last;

  lyr_fifo #(
      .T    (logic [FID_W-1:0]),
      .DEPTH(FETCH_IDS)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_data  (r.id[FID_W-1:0]),
      .in_ready (done_in_ready),
      .out_valid(done_valid),
      .out_data (done_fid),
      .out_ready(done_ready),
      .count    (done_count)
  );

  assign done_qpn = fetch_qpn[done_fid];

  assign active   = done_valid | (|fetch_busy) | ar_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> 13'(ar.addr[11:0]) + (13'(ar.len) + 13'd1) * 13'd32 <= 13'd4096)
  else $error("lyr_wqe_prefetch_fetch: WQE fetch crosses 4 KB");
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar.len[0] && ar.len < 8'd8)
  else $error("lyr_wqe_prefetch_fetch: WQE fetch length");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("lyr_wqe_prefetch_fetch: AR changed under backpressure");
  a_ar_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ar_count) <= $countones(fetch_busy))
  else $error("lyr_wqe_prefetch_fetch: more fetch requests queued than in flight");
  a_done_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(done_count) <= $countones(fetch_busy))
  else $error("lyr_wqe_prefetch_fetch: more returned fetches than in flight");
  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r.resp == 2'b00)
  else $error("lyr_wqe_prefetch_fetch: error response on a WQE fetch");
  a_ar_space :
  assert property (@(posedge clk) disable iff (!rst_n) req_en |-> ar_in_ready)
  else $error("lyr_wqe_prefetch_fetch: AR queue overflow");
  a_done_space :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_in_ready)
  else $error("lyr_wqe_prefetch_fetch: returned-fetch queue overflow");
  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> r.id[AXI_ID_W-1:FID_W] == AXI_ID_WQE_BASE[AXI_ID_W-1:FID_W]
      && fetch_busy[r_fid])
  else $error("lyr_wqe_prefetch_fetch: read data for no fetch in flight");
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> r.last == (r_beat == {fetch_count[r_fid][1:0] - 2'd1, 1'b1}))
  else $error("lyr_wqe_prefetch_fetch: read burst length differs from the fetch");
`endif

endmodule
