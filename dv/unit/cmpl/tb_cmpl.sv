// =============================================================================
// tb_cmpl.sv : completion writer and AXI master testbench
// =============================================================================

module tb_cmpl
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions
    input  logic              cmpl_valid,
    input  logic [ QPN_W-1:0] cmpl_qpn,
    input  logic [ CQN_W-1:0] cmpl_cqn,
    input  logic [WIDX_W-1:0] cmpl_wqe_idx,
    input  logic [       7:0] cmpl_opcode,
    input  logic [       7:0] cmpl_status,
    input  logic [       7:0] cmpl_syndrome,
    output logic              cmpl_ready,
    output logic              cq_stall,
    output logic              writer_active,

    // CQ table as software sets it
    input  logic                            cq_cfg_valid,
    input  logic [         CQN_W-1:0]       cq_cfg_cqn,
    input  logic [              63:0]       cq_cfg_base,
    input  logic [               4:0]       cq_cfg_log_size,
    input  logic                            cq_ci_valid,
    input  logic [         CQN_W-1:0]       cq_ci_cqn,
    input  logic [        WIDX_W-1:0]       cq_ci_value,
    output logic [LYR_CFG.num_cq-1:0][16:0] cq_pi_phase,

    // read clients
    input  logic                  dma_ar_valid,
    input  logic [  AXI_ID_W-1:0] dma_ar_id,
    input  logic [    ADDR_W-1:0] dma_ar_addr,
    input  logic [           7:0] dma_ar_len,
    input  logic [AXI_USER_W-1:0] dma_ar_user,
    output logic                  dma_ar_ready,
    output logic                  dma_r_valid,
    output logic [  AXI_ID_W-1:0] dma_r_id,
    output logic [    DATA_W-1:0] dma_r_data,
    output logic [           1:0] dma_r_resp,
    output logic                  dma_r_last,
    input  logic                  dma_r_ready,
    input  logic                  wqe_ar_valid,
    input  logic [  AXI_ID_W-1:0] wqe_ar_id,
    input  logic [    ADDR_W-1:0] wqe_ar_addr,
    input  logic [           7:0] wqe_ar_len,
    output logic                  wqe_ar_ready,
    output logic                  wqe_r_valid,
    output logic [  AXI_ID_W-1:0] wqe_r_id,
    output logic [    DATA_W-1:0] wqe_r_data,
    output logic [           1:0] wqe_r_resp,
    output logic                  wqe_r_last,
    input  logic                  wqe_r_ready,
    output logic                  axi_active,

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

  localparam int NUM_CQ = LYR_CFG.num_cq;

  // ===========================================================================
  // CQ table, as the register block keeps it
  // ===========================================================================

  logic      [ CQN_W-1:0] cq_sel;
  cq_state_t              cq_state;
  logic                   cq_adv_valid;
  logic      [ CQN_W-1:0] cq_adv_cqn;
  logic      [      63:0] cq_base      [NUM_CQ];
  logic      [       4:0] cq_log_size  [NUM_CQ];
  logic      [WIDX_W-1:0] cq_pi        [NUM_CQ];
  logic      [WIDX_W-1:0] cq_ci        [NUM_CQ];
  logic      [NUM_CQ-1:0] cq_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int cq = 0; cq < NUM_CQ; cq++) begin
        cq_base[cq]     <= '0;
        cq_log_size[cq] <= 5'd4;
        cq_pi[cq]       <= '0;
        cq_ci[cq]       <= '0;
        cq_phase[cq]    <= 1'b1;
      end
    end else begin
      if (cq_adv_valid) begin
        cq_pi[cq_adv_cqn] <= cq_pi[cq_adv_cqn] + 1'b1;
        if (((cq_pi[cq_adv_cqn] + 1'b1) & ((17'd1 << cq_log_size[cq_adv_cqn]) - 1'b1)) == '0)
          cq_phase[cq_adv_cqn] <= ~cq_phase[cq_adv_cqn];
      end
      if (cq_cfg_valid) begin
        cq_base[cq_cfg_cqn]     <= cq_cfg_base;
        cq_log_size[cq_cfg_cqn] <= cq_cfg_log_size;
        cq_pi[cq_cfg_cqn]       <= '0;
        cq_ci[cq_cfg_cqn]       <= '0;
        cq_phase[cq_cfg_cqn]    <= 1'b1;
      end
      if (cq_ci_valid) cq_ci[cq_ci_cqn] <= cq_ci_value;
    end
  end

  assign cq_state.base     = cq_base[cq_sel];
  assign cq_state.log_size = cq_log_size[cq_sel];
  assign cq_state.pi       = cq_pi[cq_sel];
  assign cq_state.ci       = cq_ci[cq_sel];
  assign cq_state.phase    = cq_phase[cq_sel];

  for (genvar cq = 0; cq < NUM_CQ; cq++) begin : g_peek
    assign cq_pi_phase[cq] = {cq_phase[cq], cq_pi[cq]};
  end

  // ===========================================================================
  // Completion writer
  // ===========================================================================

  cmpl_t   cmpl;
  logic    cw_aw_valid;
  axi_aw_t cw_aw;
  logic    cw_aw_ready;
  logic    cw_w_valid;
  axi_w_t  cw_w;
  logic    cw_w_ready;
  logic    cw_b_valid;
  logic [1:0] cw_b_resp;
  logic    cw_b_ready;

  assign cmpl.qpn      = cmpl_qpn;
  assign cmpl.cqn      = cmpl_cqn;
  assign cmpl.wqe_idx  = cmpl_wqe_idx;
  assign cmpl.opcode   = cmpl_opcode;
  assign cmpl.status   = cmpl_status;
  assign cmpl.syndrome = cmpl_syndrome;

  lyr_cmpl_writer u_cmpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (writer_active),
      .cmpl_valid  (cmpl_valid),
      .cmpl        (cmpl),
      .cmpl_ready  (cmpl_ready),
      .cq_sel      (cq_sel),
      .cq_state    (cq_state),
      .cq_adv_valid(cq_adv_valid),
      .cq_adv_cqn  (cq_adv_cqn),
      .cq_stall    (cq_stall),
      .aw_valid    (cw_aw_valid),
      .aw          (cw_aw),
      .aw_ready    (cw_aw_ready),
      .w_valid     (cw_w_valid),
      .w           (cw_w),
      .w_ready     (cw_w_ready),
      .b_valid     (cw_b_valid),
      .b_resp      (cw_b_resp),
      .b_ready     (cw_b_ready)
  );

  // ===========================================================================
  // AXI master
  // ===========================================================================

  axi_ar_t dma_ar;
  axi_ar_t wqe_ar;
  axi_r_t  dma_r;
  axi_r_t  wqe_r;

  assign dma_ar.id   = dma_ar_id;
  assign dma_ar.addr = dma_ar_addr;
  assign dma_ar.len  = dma_ar_len;
  assign dma_ar.user = dma_ar_user;
  assign wqe_ar.id   = wqe_ar_id;
  assign wqe_ar.addr = wqe_ar_addr;
  assign wqe_ar.len  = wqe_ar_len;
  assign wqe_ar.user = '0;

  assign dma_r_id    = dma_r.id;
  assign dma_r_data  = dma_r.data;
  assign dma_r_resp  = dma_r.resp;
  assign dma_r_last  = dma_r.last;
  assign wqe_r_id    = wqe_r.id;
  assign wqe_r_data  = wqe_r.data;
  assign wqe_r_resp  = wqe_r.resp;
  assign wqe_r_last  = wqe_r.last;

  lyr_axi_master u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (axi_active),
      .dma_ar_valid (dma_ar_valid),
      .dma_ar       (dma_ar),
      .dma_ar_ready (dma_ar_ready),
      .dma_r_valid  (dma_r_valid),
      .dma_r        (dma_r),
      .dma_r_ready  (dma_r_ready),
      .wqe_ar_valid (wqe_ar_valid),
      .wqe_ar       (wqe_ar),
      .wqe_ar_ready (wqe_ar_ready),
      .wqe_r_valid  (wqe_r_valid),
      .wqe_r        (wqe_r),
      .wqe_r_ready  (wqe_r_ready),
      .cw_aw_valid  (cw_aw_valid),
      .cw_aw        (cw_aw),
      .cw_aw_ready  (cw_aw_ready),
      .cw_w_valid   (cw_w_valid),
      .cw_w         (cw_w),
      .cw_w_ready   (cw_w_ready),
      .cw_b_valid   (cw_b_valid),
      .cw_b_resp    (cw_b_resp),
      .cw_b_ready   (cw_b_ready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_aruser (m_axi_aruser),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
