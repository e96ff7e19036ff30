// =============================================================================
// lyr_axi_master.sv : host memory AXI4 master port
// =============================================================================

module lyr_axi_master
  import lyr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    // read clients, 0 payload DMA, 1 WQE prefetch
    input  logic                  dma_ar_valid,
    input  axi_ar_t               dma_ar,
    output logic                  dma_ar_ready,
    output logic                  dma_r_valid,
    output axi_r_t                dma_r,
    input  logic                  dma_r_ready,
    input  logic                  wqe_ar_valid,
    input  axi_ar_t               wqe_ar,
    output logic                  wqe_ar_ready,
    output logic                  wqe_r_valid,
    output axi_r_t                wqe_r,
    input  logic                  wqe_r_ready,

    // write client, completion writer
    input  logic                  cw_aw_valid,
    input  axi_aw_t               cw_aw,
    output logic                  cw_aw_ready,
    input  logic                  cw_w_valid,
    input  axi_w_t                cw_w,
    output logic                  cw_w_ready,
    output logic                  cw_b_valid,
    output logic [1:0]            cw_b_resp,
    input  logic                  cw_b_ready,

    // AXI4 master
    output logic [AXI_ID_W-1:0]   m_axi_awid,
    output logic [ADDR_W-1:0]     m_axi_awaddr,
    output logic [7:0]            m_axi_awlen,
    output logic [2:0]            m_axi_awsize,
    output logic [1:0]            m_axi_awburst,
    output logic [AXI_USER_W-1:0] m_axi_awuser,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [DATA_W-1:0]     m_axi_wdata,
    output logic [KEEP_W-1:0]     m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [AXI_ID_W-1:0]   m_axi_bid,
    input  logic [1:0]            m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [AXI_ID_W-1:0]   m_axi_arid,
    output logic [ADDR_W-1:0]     m_axi_araddr,
    output logic [7:0]            m_axi_arlen,
    output logic [2:0]            m_axi_arsize,
    output logic [1:0]            m_axi_arburst,
    output logic [AXI_USER_W-1:0] m_axi_aruser,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [AXI_ID_W-1:0]   m_axi_rid,
    input  logic [DATA_W-1:0]     m_axi_rdata,
    input  logic [1:0]            m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

endmodule
