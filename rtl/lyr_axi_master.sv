// =============================================================================
// lyr_axi_master.sv : host memory AXI4 master port
// =============================================================================

module lyr_axi_master
  import lyr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // read clients, 0 payload DMA, 1 WQE prefetch
    input  logic    dma_ar_valid,
    input  axi_ar_t dma_ar,
    output logic    dma_ar_ready,
    output logic    dma_r_valid,
    output axi_r_t  dma_r,
    input  logic    dma_r_ready,
    input  logic    wqe_ar_valid,
    input  axi_ar_t wqe_ar,
    output logic    wqe_ar_ready,
    output logic    wqe_r_valid,
    output axi_r_t  wqe_r,
    input  logic    wqe_r_ready,

    // write client, completion writer
    input  logic          cw_aw_valid,
    input  axi_aw_t       cw_aw,
    output logic          cw_aw_ready,
    input  logic          cw_w_valid,
    input  axi_w_t        cw_w,
    output logic          cw_w_ready,
    output logic          cw_b_valid,
    output logic    [1:0] cw_b_resp,
    input  logic          cw_b_ready,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [AXI_USER_W-1:0] m_axi_awuser,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [    DATA_W-1:0] m_axi_wdata,
    output logic [    KEEP_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [AXI_USER_W-1:0] m_axi_aruser,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [    DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam int BOUNDARY_4K = 4096;

  typedef logic [1:0] axi_resp_t;

  // ===========================================================================
  // Read address, round robin between the clients
  // ===========================================================================

  logic    ar_in_valid;
  axi_ar_t ar_in;
  logic    ar_in_ready;
  logic    ar_out_valid;
  axi_ar_t ar_out;
  logic    pick_wqe;
  logic    last_was_wqe;

  always_comb begin
    if (dma_ar_valid && wqe_ar_valid) pick_wqe = ~last_was_wqe;
    else pick_wqe = wqe_ar_valid;
  end

  assign ar_in_valid  = dma_ar_valid | wqe_ar_valid;
  assign ar_in        = pick_wqe ? wqe_ar : dma_ar;
  assign dma_ar_ready = ar_in_ready & ~pick_wqe;
  assign wqe_ar_ready = ar_in_ready & pick_wqe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_was_wqe <= 1'b0;
    else if (ar_in_valid && ar_in_ready) last_was_wqe <= pick_wqe;
  end

  lyr_skid #(
      .T(axi_ar_t)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_in_valid),
      .in_data  (ar_in),
      .in_ready (ar_in_ready),
      .out_valid(ar_out_valid),
      .out_data (ar_out),
      .out_ready(m_axi_arready)
  );

  assign m_axi_arvalid = ar_out_valid;
  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_aruser  = ar_out.user;
  assign m_axi_arsize  = AXI_SIZE_32B;
  assign m_axi_arburst = AXI_BURST_INCR;

  // ===========================================================================
  // Read data, routed by ID
  // ===========================================================================

  axi_r_t r_in;
  logic   r_out_valid;
  axi_r_t r_out;
  logic   r_out_ready;
  logic   r_to_wqe;

  assign r_in.id   = m_axi_rid;
  assign r_in.data = m_axi_rdata;
  assign r_in.resp = m_axi_rresp;
  assign r_in.last = m_axi_rlast;

  lyr_skid #(
      .T(axi_r_t)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_data  (r_in),
      .in_ready (m_axi_rready),
      .out_valid(r_out_valid),
      .out_data (r_out),
      .out_ready(r_out_ready)
  );

  assign r_to_wqe    = (r_out.id >= AXI_ID_WQE_BASE);
  assign dma_r_valid = r_out_valid & ~r_to_wqe;
  assign wqe_r_valid = r_out_valid & r_to_wqe;
  assign dma_r       = r_out;
  assign wqe_r       = r_out;
  assign r_out_ready = r_to_wqe ? wqe_r_ready : dma_r_ready;

  // ===========================================================================
  // Write address, data and response
  // ===========================================================================

  logic      aw_out_valid;
  axi_aw_t   aw_out;
  logic      w_out_valid;
  axi_w_t    w_out;
  axi_resp_t b_out;

  lyr_skid #(
      .T(axi_aw_t)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cw_aw_valid),
      .in_data  (cw_aw),
      .in_ready (cw_aw_ready),
      .out_valid(aw_out_valid),
      .out_data (aw_out),
      .out_ready(m_axi_awready)
  );

  assign m_axi_awvalid = aw_out_valid;
  assign m_axi_awid    = aw_out.id;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awuser  = '0;
  assign m_axi_awsize  = AXI_SIZE_32B;
  assign m_axi_awburst = AXI_BURST_INCR;

  lyr_skid #(
      .T(axi_w_t)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cw_w_valid),
      .in_data  (cw_w),
      .in_ready (cw_w_ready),
      .out_valid(w_out_valid),
      .out_data (w_out),
      .out_ready(m_axi_wready)
  );

  assign m_axi_wvalid = w_out_valid;
  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

  lyr_skid #(
      .T(axi_resp_t)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_data  (m_axi_bresp),
      .in_ready (m_axi_bready),
      .out_valid(cw_b_valid),
      .out_data (b_out),
      .out_ready(cw_b_ready)
  );

  assign cw_b_resp = b_out;

  assign active    = ar_out_valid | r_out_valid | aw_out_valid | w_out_valid | cw_b_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // client IDs
  a_dma_read_id :
  assert property (dma_ar_valid |-> dma_ar.id < AXI_ID_WQE_BASE)
  else $error("lyr_axi_master: payload read with a WQE fetch ID");
  a_wqe_read_id :
  assert property (wqe_ar_valid |-> wqe_ar.id >= AXI_ID_WQE_BASE)
  else $error("lyr_axi_master: WQE fetch with a payload read ID");
  a_write_id :
  assert property (m_axi_bvalid |-> m_axi_bid == AXI_ID_CMPL)
  else $error("lyr_axi_master: write response with ID %0d", m_axi_bid);

  // client requests wait unchanged
  a_dma_ar_held :
  assert property (dma_ar_valid && !dma_ar_ready |=> dma_ar_valid)
  else $error("lyr_axi_master: payload read request dropped while waiting");
  a_dma_ar_stable :
  assert property (dma_ar_valid && !dma_ar_ready |=> $stable(dma_ar))
  else $error("lyr_axi_master: payload read request changed while waiting");
  a_wqe_ar_held :
  assert property (wqe_ar_valid && !wqe_ar_ready |=> wqe_ar_valid)
  else $error("lyr_axi_master: WQE fetch request dropped while waiting");
  a_wqe_ar_stable :
  assert property (wqe_ar_valid && !wqe_ar_ready |=> $stable(wqe_ar))
  else $error("lyr_axi_master: WQE fetch request changed while waiting");

  // no burst crosses 4 KB
  // An unaligned first beat still occupies its whole 32-byte slot, so the
  // burst ends at the aligned start plus the burst length.
  a_ar_no_4k_cross :
  assert property (m_axi_arvalid |->
      32'({m_axi_araddr[11:5], 5'd0}) + (32'(m_axi_arlen) + 1) * 32 <= BOUNDARY_4K)
  else $error("lyr_axi_master: read burst crosses 4 KB at %h", m_axi_araddr);
  a_aw_no_4k_cross :
  assert property (m_axi_awvalid |->
      32'({m_axi_awaddr[11:5], 5'd0}) + (32'(m_axi_awlen) + 1) * 32 <= BOUNDARY_4K)
  else $error("lyr_axi_master: write burst crosses 4 KB at %h", m_axi_awaddr);
`endif

endmodule
