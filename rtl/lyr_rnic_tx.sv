// =============================================================================
// lyr_rnic_tx.sv : RoCEv2 RC transmit engine, top level
// =============================================================================

module lyr_rnic_tx
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG = LYR_CFG
) (
    input  logic                  clk,
    input  logic                  rst_n,

    // AXI4 master to host memory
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
    output logic                  m_axi_rready,

    // APB4 register port
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [3:0]            s_apb_pstrb,
    input  logic [2:0]            s_apb_pprot,
    output logic                  s_apb_pready,
    output logic [APB_DATA_W-1:0] s_apb_prdata,
    output logic                  s_apb_pslverr,

    // frames to the MAC
    output logic [DATA_W-1:0]     m_axis_tx_tdata,
    output logic [KEEP_W-1:0]     m_axis_tx_tkeep,
    output logic                  m_axis_tx_tlast,
    output logic                  m_axis_tx_tvalid,
    input  logic                  m_axis_tx_tready,

    // records from the receive side
    input  logic [REC_W-1:0]      s_axis_rec_tdata,
    input  logic                  s_axis_rec_tvalid,
    output logic                  s_axis_rec_tready,

    output logic                  irq
);

  // ===========================================================================
  // Reset and run enable
  // ===========================================================================

  logic rst_n_sync;
  logic run;

  lyr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ports accept nothing until the cycle after reset is released
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Inter-unit channels
  // ===========================================================================

  glb_cfg_t                   glb_cfg;

  logic                       db_valid;
  doorbell_t                  db;
  logic                       db_ready;
  logic                       ring_cfg_valid;
  ring_cfg_t                  ring_cfg;
  logic                       ring_cfg_ready;
  logic                       sched_cfg_valid;
  sched_cfg_t                 sched_cfg;
  logic                       rtx_cfg_valid;
  rtx_cfg_t                   rtx_cfg;
  logic                       rtx_cfg_ready;
  logic                       rtx_cfg_applied;

  logic [HOLD_OWNERS-1:0]     hold_valid;
  hold_req_t                  hold              [HOLD_OWNERS];
  logic                       regs_hold_ack_valid;
  logic [QPN_W-1:0]           regs_hold_ack_qpn;
  logic                       block_valid;
  logic [QPN_W-1:0]           block_qpn;
  logic                       block_set;
  logic                       block_read;
  logic [CFG.num_qp-1:0]      rtx_blocked;

  logic                       fetch_need_valid;
  logic [QPN_W-1:0]           fetch_need_qpn;
  logic                       fetch_req_valid;
  fetch_req_t                 fetch_req;
  logic                       fetch_req_ready;
  logic                       work_upd_valid;
  work_upd_t                  work_upd;

  logic                       grant_valid;
  grant_t                     grant;
  logic                       grant_ready;
  logic                       checkin_valid;
  logic [QPN_W-1:0]           checkin_qpn;
  logic                       read_gate_valid;
  logic [QPN_W-1:0]           read_gate_qpn;

  logic                       credit_ret_valid;
  logic [CRED_W-1:0]          credit_ret;
  logic                       cred_req_valid;
  cred_req_t                  cred_req;
  logic                       cred_rsp_valid;
  cred_rsp_t                  cred_rsp;
  logic [CRED_W-1:0]          credit_free;

  logic [3:0]                 qpc_req_valid;
  qpc_req_t                   qpc_req           [4];
  logic [3:0]                 qpc_req_ready;
  logic [3:0]                 qpc_rsp_valid;
  qpc_rsp_t                   qpc_rsp           [4];
  logic                       ev_qpc_access;

  logic                       head_req_valid;
  head_req_t                  head_req;
  logic                       head_req_ready;
  logic                       wqe_valid;
  wqe_beat_t                  wqe;
  logic                       wqe_ready;
  logic                       release_valid;
  release_t                   rel;
  logic                       release_ready;
  logic                       flush_valid;
  wqe_flush_t                 flush;
  logic                       flush_ready;
  logic                       flush_rec_valid;
  flush_rec_t                 flush_rec;
  logic                       flush_rec_ready;

  logic                       build_valid;
  build_cmd_t                 build;
  logic                       build_ready;
  logic [6:0]                 rsp_free;
  logic                       ack_valid;
  ack_rec_t                   ack;
  logic                       ack_ready;
  logic                       ev_rec_drop;
  logic                       rec_tready;

  logic                       dma_cmd_valid;
  dma_cmd_t                   dma_cmd;
  logic                       dma_cmd_ready;
  logic                       inl_valid;
  inline_beat_t               inl;
  logic                       inl_ready;
  logic                       pay_valid;
  pay_beat_t                  pay;
  logic                       pay_ready;
  logic                       rd_err_valid;
  rd_err_t                    rd_err;
  logic                       rd_err_ready;
  logic                       qp_restart_valid;

  logic                       hdr_valid;
  hdr_desc_t                  hdr;
  logic                       hdr_ready;
  logic                       hb_valid;
  hdr_beat_t                  hb;
  logic                       hb_ready;
  logic                       ev_frame;
  logic [FRAME_BYTES_W-1:0]   ev_frame_bytes;
  logic [11:0]                ackreq_mask;
  lyr_regs_pkg::stat_ev_t     stat_ev;

  logic                       iss_valid;
  issue_rec_t                 iss;
  logic                       iss_ready;

  logic                       cmpl_valid;
  cmpl_t                      cmpl;
  logic                       cmpl_ready;
  logic [CQN_W-1:0]           cq_sel;
  cq_state_t                  cq_state;
  logic                       cq_adv_valid;
  logic [CQN_W-1:0]           cq_adv_cqn;
  logic                       cq_stall;

  logic                       dma_ar_valid;
  axi_ar_t                    dma_ar;
  logic                       dma_ar_ready;
  logic                       dma_r_valid;
  axi_r_t                     dma_r;
  logic                       dma_r_ready;
  logic                       wqe_ar_valid;
  axi_ar_t                    wqe_ar;
  logic                       wqe_ar_ready;
  logic                       wqe_r_valid;
  axi_r_t                     wqe_r;
  logic                       wqe_r_ready;
  logic                       cw_aw_valid;
  axi_aw_t                    cw_aw;
  logic                       cw_aw_ready;
  logic                       cw_w_valid;
  axi_w_t                     cw_w;
  logic                       cw_w_ready;
  logic                       cw_b_valid;
  logic [1:0]                 cw_b_resp;
  logic                       cw_b_ready;

  logic                       axi_rready;
  logic                       axi_bready;
  logic                       tx_tvalid;

  // ===========================================================================
  // Unit clock gates
  // ===========================================================================

  typedef enum int {
    CG_REGS,
    CG_SCHED,
    CG_PREFETCH,
    CG_QPC,
    CG_SEG,
    CG_DMA,
    CG_HDR,
    CG_CLOSER,
    CG_RTX,
    CG_CMPL,
    CG_AXI,
    CG_REC,
    CG_UNITS
  } cg_unit_e;

  logic [CG_UNITS-1:0] unit_active;
  logic [CG_UNITS-1:0] unit_wake;
  logic [CG_UNITS-1:0] unit_hold;
  logic [CG_UNITS-1:0] unit_clk_en;
  logic [CG_UNITS-1:0] unit_clk;

  assign unit_wake[CG_REGS] = s_apb_psel | qpc_rsp_valid[3] | regs_hold_ack_valid | cq_adv_valid
      | ev_frame | ev_qpc_access | ev_rec_drop | (|stat_ev);
  assign unit_wake[CG_SCHED] = sched_cfg_valid | fetch_need_valid | work_upd_valid | checkin_valid
      | (|hold_valid) | block_valid | credit_ret_valid | cred_req_valid | read_gate_valid;
  assign unit_wake[CG_PREFETCH] = db_valid | ring_cfg_valid | fetch_req_valid | head_req_valid
      | release_valid | wqe_r_valid | flush_valid;
  assign unit_wake[CG_QPC] = |qpc_req_valid;
  assign unit_wake[CG_SEG] = grant_valid | qpc_rsp_valid[0] | wqe_valid | build_valid
      | cred_rsp_valid;
  assign unit_wake[CG_DMA] = dma_cmd_valid | inl_valid | dma_r_valid | qp_restart_valid;
  assign unit_wake[CG_HDR] = hdr_valid;
  assign unit_wake[CG_CLOSER] = hb_valid | pay_valid;
  assign unit_wake[CG_RTX] = rtx_cfg_valid | iss_valid | ack_valid | rd_err_valid
      | qpc_rsp_valid[2] | flush_rec_valid;
  assign unit_wake[CG_CMPL] = cmpl_valid | cw_b_valid;
  assign unit_wake[CG_AXI] = dma_ar_valid | wqe_ar_valid | cw_aw_valid | cw_w_valid
      | m_axi_rvalid | m_axi_bvalid;
  assign unit_wake[CG_REC] = s_axis_rec_tvalid;

  // Outputs without a ready keep their source clocked, so that a registered
  // valid or event is cleared on the next edge instead of being seen again.
  assign unit_hold[CG_REGS] = sched_cfg_valid | hold_valid[HOLD_REGS];
  assign unit_hold[CG_SCHED] = regs_hold_ack_valid | cred_rsp_valid;
  assign unit_hold[CG_PREFETCH] = fetch_need_valid | work_upd_valid;
  assign unit_hold[CG_QPC] = (|qpc_rsp_valid) | ev_qpc_access;
  assign unit_hold[CG_SEG] = checkin_valid | cred_req_valid | read_gate_valid;
  assign unit_hold[CG_DMA] = 1'b0;
  assign unit_hold[CG_HDR] = 1'b0;
  assign unit_hold[CG_CLOSER] = ev_frame;
  assign unit_hold[CG_RTX] = credit_ret_valid | hold_valid[HOLD_RTX] | block_valid | (|stat_ev);
  assign unit_hold[CG_CMPL] = cq_adv_valid;
  assign unit_hold[CG_AXI] = 1'b0;
  assign unit_hold[CG_REC] = ev_rec_drop;

  // Unit clocks run while the block is in reset, so that every flop and check
  // sees the reset on a clock edge, and in the first cycle after the release.
  // The gate latches its enable in the low phase after the releasing edge, so
  // the term follows run rather than the reset, which would give an idle unit
  // no edge to load the readies and run flags that leave their reset values.
  assign unit_clk_en = unit_active | unit_wake | unit_hold | {CG_UNITS{~run}};

  for (genvar unit = 0; unit < CG_UNITS; unit++) begin : g_cg
    lyr_clock_gate u_cg (
        .clk        (clk),
        .enable     (unit_clk_en[unit]),
        .test_enable(1'b0),
        .clk_gated  (unit_clk[unit])
    );
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // The APB select is not masked after reset. The register unit's pready resets
  // low and rises at the earliest in the second cycle after the release, and a
  // setup phase in the first cycle must be seen to start the access.
  lyr_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (unit_clk[CG_REGS]),
      .rst_n          (rst_n_sync),
      .active         (unit_active[CG_REGS]),
      .psel           (s_apb_psel),
      .penable        (s_apb_penable),
      .pwrite         (s_apb_pwrite),
      .paddr          (s_apb_paddr),
      .pwdata         (s_apb_pwdata),
      .pstrb          (s_apb_pstrb),
      .pprot          (s_apb_pprot),
      .pready         (s_apb_pready),
      .prdata         (s_apb_prdata),
      .pslverr        (s_apb_pslverr),
      .glb_cfg        (glb_cfg),
      .ackreq_mask    (ackreq_mask),
      .db_valid       (db_valid),
      .db             (db),
      .db_ready       (db_ready),
      .ring_cfg_valid (ring_cfg_valid),
      .ring_cfg       (ring_cfg),
      .ring_cfg_ready (ring_cfg_ready),
      .sched_cfg_valid(sched_cfg_valid),
      .sched_cfg      (sched_cfg),
      .rtx_cfg_valid  (rtx_cfg_valid),
      .rtx_cfg        (rtx_cfg),
      .rtx_cfg_ready  (rtx_cfg_ready),
      .rtx_cfg_applied(rtx_cfg_applied),
      .hold_valid     (hold_valid[HOLD_REGS]),
      .hold           (hold[HOLD_REGS]),
      .hold_ack_valid (regs_hold_ack_valid),
      .hold_ack_qpn   (regs_hold_ack_qpn),
      .qpc_req_valid  (qpc_req_valid[3]),
      .qpc_req        (qpc_req[3]),
      .qpc_req_ready  (qpc_req_ready[3]),
      .qpc_rsp_valid  (qpc_rsp_valid[3]),
      .qpc_rsp        (qpc_rsp[3]),
      .cq_sel         (cq_sel),
      .cq_state       (cq_state),
      .cq_adv_valid   (cq_adv_valid),
      .cq_adv_cqn     (cq_adv_cqn),
      .credit_free    (credit_free),
      .rsp_free       (rsp_free),
      .cq_stall       (cq_stall),
      .ev_frame       (ev_frame),
      .ev_frame_bytes (ev_frame_bytes),
      .ev_qpc_access  (ev_qpc_access),
      .ev_rec_drop    (ev_rec_drop),
      .stat_ev        (stat_ev),
      .irq            (irq)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  lyr_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk                (unit_clk[CG_SCHED]),
      .rst_n              (rst_n_sync),
      .active             (unit_active[CG_SCHED]),
      .glb_cfg            (glb_cfg),
      .sched_cfg_valid    (sched_cfg_valid),
      .sched_cfg          (sched_cfg),
      .fetch_need_valid   (fetch_need_valid),
      .fetch_need_qpn     (fetch_need_qpn),
      .fetch_req_valid    (fetch_req_valid),
      .fetch_req          (fetch_req),
      .fetch_req_ready    (fetch_req_ready),
      .work_upd_valid     (work_upd_valid),
      .work_upd           (work_upd),
      .grant_valid        (grant_valid),
      .grant              (grant),
      .grant_ready        (grant_ready),
      .checkin_valid      (checkin_valid),
      .checkin_qpn        (checkin_qpn),
      .hold_valid         (hold_valid),
      .hold               (hold),
      .regs_hold_ack_valid(regs_hold_ack_valid),
      .regs_hold_ack_qpn  (regs_hold_ack_qpn),
      .block_valid        (block_valid),
      .block_qpn          (block_qpn),
      .block_set          (block_set),
      .block_read         (block_read),
      .rtx_blocked        (rtx_blocked),
      .read_gate_valid    (read_gate_valid),
      .read_gate_qpn      (read_gate_qpn),
      .credit_ret_valid   (credit_ret_valid),
      .credit_ret         (credit_ret),
      .cred_req_valid     (cred_req_valid),
      .cred_req           (cred_req),
      .cred_rsp_valid     (cred_rsp_valid),
      .cred_rsp           (cred_rsp),
      .credit_free        (credit_free)
  );

  // ===========================================================================
  // WQE prefetch
  // ===========================================================================

  lyr_wqe_prefetch #(
      .CFG(CFG)
  ) u_prefetch (
      .clk             (unit_clk[CG_PREFETCH]),
      .rst_n           (rst_n_sync),
      .active          (unit_active[CG_PREFETCH]),
      .db_valid        (db_valid),
      .db              (db),
      .db_ready        (db_ready),
      .ring_cfg_valid  (ring_cfg_valid),
      .ring_cfg        (ring_cfg),
      .ring_cfg_ready  (ring_cfg_ready),
      .fetch_need_valid(fetch_need_valid),
      .fetch_need_qpn  (fetch_need_qpn),
      .fetch_req_valid (fetch_req_valid),
      .fetch_req       (fetch_req),
      .fetch_req_ready (fetch_req_ready),
      .rtx_blocked     (rtx_blocked),
      .work_upd_valid  (work_upd_valid),
      .work_upd        (work_upd),
      .ar_valid        (wqe_ar_valid),
      .ar              (wqe_ar),
      .ar_ready        (wqe_ar_ready),
      .r_valid         (wqe_r_valid),
      .r               (wqe_r),
      .r_ready         (wqe_r_ready),
      .head_req_valid  (head_req_valid),
      .head_req        (head_req),
      .head_req_ready  (head_req_ready),
      .wqe_valid       (wqe_valid),
      .wqe             (wqe),
      .wqe_ready       (wqe_ready),
      .release_valid   (release_valid),
      .rel             (rel),
      .release_ready   (release_ready),
      .flush_valid     (flush_valid),
      .flush           (flush),
      .flush_ready     (flush_ready),
      .flush_rec_valid (flush_rec_valid),
      .flush_rec       (flush_rec),
      .flush_rec_ready (flush_rec_ready)
  );

  // ===========================================================================
  // QP context store
  // ===========================================================================

  lyr_qpc_store #(
      .CFG    (CFG),
      .CLIENTS(4)
  ) u_qpc (
      .clk       (unit_clk[CG_QPC]),
      .rst_n     (rst_n_sync),
      .active    (unit_active[CG_QPC]),
      .req_valid (qpc_req_valid),
      .req       (qpc_req),
      .req_ready (qpc_req_ready),
      .rsp_valid (qpc_rsp_valid),
      .rsp       (qpc_rsp),
      .ram_access(ev_qpc_access)
  );

  // ===========================================================================
  // Segmenter
  // ===========================================================================

  lyr_segmenter #(
      .CFG(CFG)
  ) u_seg (
      .clk             (unit_clk[CG_SEG]),
      .rst_n           (rst_n_sync),
      .active          (unit_active[CG_SEG]),
      .ackreq_mask     (ackreq_mask),
      .grant_valid     (grant_valid),
      .grant           (grant),
      .grant_ready     (grant_ready),
      .qpc_co_valid    (qpc_req_valid[0]),
      .qpc_co          (qpc_req[0]),
      .qpc_co_ready    (qpc_req_ready[0]),
      .qpc_co_rsp_valid(qpc_rsp_valid[0]),
      .qpc_co_rsp      (qpc_rsp[0]),
      .qpc_ci_valid    (qpc_req_valid[1]),
      .qpc_ci          (qpc_req[1]),
      .qpc_ci_ready    (qpc_req_ready[1]),
      .head_req_valid  (head_req_valid),
      .head_req        (head_req),
      .head_req_ready  (head_req_ready),
      .wqe_valid       (wqe_valid),
      .wqe             (wqe),
      .wqe_ready       (wqe_ready),
      .release_valid   (release_valid),
      .rel             (rel),
      .release_ready   (release_ready),
      .checkin_valid   (checkin_valid),
      .checkin_qpn     (checkin_qpn),
      .read_gate_valid (read_gate_valid),
      .read_gate_qpn   (read_gate_qpn),
      .cred_req_valid  (cred_req_valid),
      .cred_req        (cred_req),
      .cred_rsp_valid  (cred_rsp_valid),
      .cred_rsp        (cred_rsp),
      .build_valid     (build_valid),
      .build           (build),
      .build_ready     (build_ready),
      .rsp_free        (rsp_free),
      .dma_cmd_valid   (dma_cmd_valid),
      .dma_cmd         (dma_cmd),
      .dma_cmd_ready   (dma_cmd_ready),
      .inl_valid       (inl_valid),
      .inl             (inl),
      .inl_ready       (inl_ready),
      .hdr_valid       (hdr_valid),
      .hdr             (hdr),
      .hdr_ready       (hdr_ready),
      .iss_valid       (iss_valid),
      .iss             (iss),
      .iss_ready       (iss_ready)
  );

  // ===========================================================================
  // Payload DMA
  // ===========================================================================

  assign qp_restart_valid = rtx_cfg_valid & rtx_cfg_ready & ~rtx_cfg.modify;

  lyr_payload_dma #(
      .CFG(CFG)
  ) u_dma (
      .clk          (unit_clk[CG_DMA]),
      .rst_n        (rst_n_sync),
      .active       (unit_active[CG_DMA]),
      .dma_cmd_valid(dma_cmd_valid),
      .dma_cmd      (dma_cmd),
      .dma_cmd_ready(dma_cmd_ready),
      .inl_valid    (inl_valid),
      .inl          (inl),
      .inl_ready    (inl_ready),
      .ar_valid     (dma_ar_valid),
      .ar           (dma_ar),
      .ar_ready     (dma_ar_ready),
      .r_valid      (dma_r_valid),
      .r            (dma_r),
      .r_ready      (dma_r_ready),
      .pay_valid    (pay_valid),
      .pay          (pay),
      .pay_ready    (pay_ready),
      .rd_err_valid (rd_err_valid),
      .rd_err       (rd_err),
      .rd_err_ready (rd_err_ready),
      .restart_valid(qp_restart_valid),
      .restart_qpn  (rtx_cfg.qpn)
  );

  // ===========================================================================
  // Header builder and frame closer
  // ===========================================================================

  lyr_hdr_builder #(
      .CFG(CFG)
  ) u_hdr (
      .clk       (unit_clk[CG_HDR]),
      .rst_n     (rst_n_sync),
      .active    (unit_active[CG_HDR]),
      .glb_cfg   (glb_cfg),
      .desc_valid(hdr_valid),
      .desc      (hdr),
      .desc_ready(hdr_ready),
      .hb_valid  (hb_valid),
      .hb        (hb),
      .hb_ready  (hb_ready)
  );

  lyr_icrc_closer #(
      .CFG(CFG)
  ) u_closer (
      .clk      (unit_clk[CG_CLOSER]),
      .rst_n    (rst_n_sync),
      .active   (unit_active[CG_CLOSER]),
      .hb_valid (hb_valid),
      .hb       (hb),
      .hb_ready (hb_ready),
      .pay_valid(pay_valid),
      .pay      (pay),
      .pay_ready(pay_ready),
      .tx_tdata (m_axis_tx_tdata),
      .tx_tkeep (m_axis_tx_tkeep),
      .tx_tlast (m_axis_tx_tlast),
      .tx_tvalid(tx_tvalid),
      .tx_tready(m_axis_tx_tready & run),
      .ev_frame (ev_frame),
      .ev_frame_bytes(ev_frame_bytes)
  );

  assign m_axis_tx_tvalid = tx_tvalid & run;

  // ===========================================================================
  // Records, retransmit and completions
  // ===========================================================================

  lyr_rec_demux u_rec (
      .clk        (unit_clk[CG_REC]),
      .rst_n      (rst_n_sync),
      .active     (unit_active[CG_REC]),
      .rec_tdata  (s_axis_rec_tdata),
      .rec_tvalid (s_axis_rec_tvalid & run),
      .rec_tready (rec_tready),
      .ack_valid  (ack_valid),
      .ack        (ack),
      .ack_ready  (ack_ready),
      .build_valid(build_valid),
      .build      (build),
      .build_ready(build_ready),
      .rsp_free   (rsp_free),
      .ev_rec_drop(ev_rec_drop)
  );

  assign s_axis_rec_tready = rec_tready & run;

  lyr_rtx #(
      .CFG(CFG)
  ) u_rtx (
      .clk             (unit_clk[CG_RTX]),
      .rst_n           (rst_n_sync),
      .active          (unit_active[CG_RTX]),
      .glb_cfg         (glb_cfg),
      .rtx_cfg_valid   (rtx_cfg_valid),
      .rtx_cfg         (rtx_cfg),
      .rtx_cfg_ready   (rtx_cfg_ready),
      .rtx_cfg_applied (rtx_cfg_applied),
      .iss_valid       (iss_valid),
      .iss             (iss),
      .iss_ready       (iss_ready),
      .ack_valid       (ack_valid),
      .ack             (ack),
      .ack_ready       (ack_ready),
      .cq_stall        (cq_stall),
      .rd_err_valid    (rd_err_valid),
      .rd_err          (rd_err),
      .rd_err_ready    (rd_err_ready),
      .credit_ret_valid(credit_ret_valid),
      .credit_ret      (credit_ret),
      .hold_valid      (hold_valid[HOLD_RTX]),
      .hold            (hold[HOLD_RTX]),
      .block_valid     (block_valid),
      .block_qpn       (block_qpn),
      .block_set       (block_set),
      .block_read      (block_read),
      .qpc_req_valid   (qpc_req_valid[2]),
      .qpc_req         (qpc_req[2]),
      .qpc_req_ready   (qpc_req_ready[2]),
      .qpc_rsp_valid   (qpc_rsp_valid[2]),
      .qpc_rsp         (qpc_rsp[2]),
      .flush_valid     (flush_valid),
      .flush           (flush),
      .flush_ready     (flush_ready),
      .flush_rec_valid (flush_rec_valid),
      .flush_rec       (flush_rec),
      .flush_rec_ready (flush_rec_ready),
      .cmpl_valid      (cmpl_valid),
      .cmpl            (cmpl),
      .cmpl_ready      (cmpl_ready),
      .stat_ev         (stat_ev)
  );

  lyr_cmpl_writer #(
      .CFG(CFG)
  ) u_cmpl (
      .clk         (unit_clk[CG_CMPL]),
      .rst_n       (rst_n_sync),
      .active      (unit_active[CG_CMPL]),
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

  lyr_axi_master u_axi (
      .clk          (unit_clk[CG_AXI]),
      .rst_n        (rst_n_sync),
      .active       (unit_active[CG_AXI]),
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
      .m_axi_bvalid (m_axi_bvalid & run),
      .m_axi_bready (axi_bready),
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
      .m_axi_rvalid (m_axi_rvalid & run),
      .m_axi_rready (axi_rready)
  );

  assign m_axi_rready = axi_rready & run;
  assign m_axi_bready = axi_bready & run;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Hold acknowledgement bounds, counting only cycles in which the segmenter's
  // outputs and the completion path move, because a stalled MAC or CQ can delay
  // a hold without end. Both follow from the walk time of a 14-SGE packet.
  localparam int HOLD_RTX_BOUND = 882;
  localparam int HOLD_REGS_BOUND = 509;

  logic             pipe_stall;
  logic             rtx_hold_wait;
  logic [QPN_W-1:0] rtx_hold_qpn;
  int unsigned      rtx_hold_cycles;
  logic             regs_hold_wait;
  logic [QPN_W-1:0] regs_hold_qpn;
  int unsigned      regs_hold_cycles;

  assign pipe_stall = (hdr_valid && !hdr_ready) || (dma_cmd_valid && !dma_cmd_ready)
      || (inl_valid && !inl_ready) || (iss_valid && !iss_ready) || (cmpl_valid && !cmpl_ready);

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      rtx_hold_wait    <= 1'b0;
      rtx_hold_qpn     <= '0;
      rtx_hold_cycles  <= '0;
      regs_hold_wait   <= 1'b0;
      regs_hold_qpn    <= '0;
      regs_hold_cycles <= '0;
    end else begin
      if (hold_valid[HOLD_RTX] && hold[HOLD_RTX].set) begin
        rtx_hold_wait   <= 1'b1;
        rtx_hold_qpn    <= hold[HOLD_RTX].qpn;
        rtx_hold_cycles <= '0;
      end else if (rtx_hold_wait) begin
        if (iss_valid && iss.kind == ISS_HOLD_ACK && iss.qpn == rtx_hold_qpn) rtx_hold_wait <= 1'b0;
        if (!pipe_stall) rtx_hold_cycles <= rtx_hold_cycles + 1;
      end

      if (hold_valid[HOLD_REGS] && hold[HOLD_REGS].set) begin
        regs_hold_wait   <= 1'b1;
        regs_hold_qpn    <= hold[HOLD_REGS].qpn;
        regs_hold_cycles <= '0;
      end else if (regs_hold_wait) begin
        if (regs_hold_ack_valid && regs_hold_ack_qpn == regs_hold_qpn) regs_hold_wait <= 1'b0;
        if (!pipe_stall) regs_hold_cycles <= regs_hold_cycles + 1;
      end
    end
  end

  a_rtx_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      rtx_hold_wait |-> rtx_hold_cycles <= HOLD_RTX_BOUND)
  else $error("lyr_rnic_tx: hold of QP %0d not acknowledged to the retransmit unit in %0d cycles",
      rtx_hold_qpn, HOLD_RTX_BOUND);

  a_regs_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      regs_hold_wait |-> regs_hold_cycles <= HOLD_REGS_BOUND)
  else $error("lyr_rnic_tx: hold of QP %0d not acknowledged to the registers in %0d cycles",
      regs_hold_qpn, HOLD_REGS_BOUND);

  // ACK path bound. An ACK or READ_RSP record waits at the record port for at
  // most the bound, counting neither the cycles named above nor those in which
  // the retransmit unit waits on the QP context store or the prefetch unit,
  // takes a flush record, has an RNR expiry waiting, hands out a completion or
  // searches a QP's list for the WQE of a read error. A release of its hold
  // starts the count again, because a recovery of another QP may come first.
  // The longest case is a NAK at the head of the ACK queue that waits for its
  // hold, four issue records and its recovery.
  localparam int ACK_PATH_BOUND = 999;

  logic        rtx_qpc_read;
  logic        rtx_search;
  logic        rtx_rnr_expiry;
  logic        ack_wait;
  logic        ack_excused;
  int unsigned ack_wait_cycles;

  // the search takes three cycles per entry ahead of the failed WQE
  assign rtx_search = u_rtx.u_decide.u_recover.step_search;
  assign rtx_rnr_expiry = u_rtx.u_pick.u_select.fire_wait;

  assign ack_wait = ack_valid && !ack_ready;
  assign ack_excused = pipe_stall || cq_stall || (qpc_req_valid[2] && !qpc_req_ready[2])
      || rtx_qpc_read || (flush_valid && !flush_ready) || flush_rec_valid || cmpl_valid || rtx_search
      || rtx_rnr_expiry;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      rtx_qpc_read    <= 1'b0;
      ack_wait_cycles <= '0;
    end else begin
      if (qpc_req_valid[2] && qpc_req_ready[2] && qpc_req[2].op == QPC_READ) rtx_qpc_read <= 1'b1;
      else if (qpc_rsp_valid[2]) rtx_qpc_read <= 1'b0;

      if (!ack_wait || hold_valid[HOLD_RTX] && !hold[HOLD_RTX].set) ack_wait_cycles <= '0;
      else if (!ack_excused) ack_wait_cycles <= ack_wait_cycles + 1;
    end
  end

  a_ack_path_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sync) ack_wait_cycles <= ACK_PATH_BOUND)
  else $error("lyr_rnic_tx: ACK record held at the record port for %0d cycles", ack_wait_cycles);
`endif

endmodule
