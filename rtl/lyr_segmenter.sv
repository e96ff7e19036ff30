// =============================================================================
// lyr_segmenter.sv : packet decision, SGL walk and response queue
// =============================================================================

module lyr_segmenter
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
#(
    parameter lyr_cfg_t CFG           = LYR_CFG,
    parameter type      grant_t       = lyr_pkg::grant_t,
    parameter type      qpc_req_t     = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t     = lyr_pkg::qpc_rsp_t,
    parameter type      head_req_t    = lyr_pkg::head_req_t,
    parameter type      wqe_beat_t    = lyr_pkg::wqe_beat_t,
    parameter type      release_t     = lyr_pkg::release_t,
    parameter type      cred_req_t    = lyr_pkg::cred_req_t,
    parameter type      cred_rsp_t    = lyr_pkg::cred_rsp_t,
    parameter type      build_cmd_t   = lyr_pkg::build_cmd_t,
    parameter type      dma_cmd_t     = lyr_pkg::dma_cmd_t,
    parameter type      inline_beat_t = lyr_pkg::inline_beat_t,
    parameter type      hdr_desc_t    = lyr_pkg::hdr_desc_t,
    parameter type      issue_rec_t   = lyr_pkg::issue_rec_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // PSN bits that must all be ones for AckReq inside a message
    input logic [ACKREQ_W-1:0] ackreq_mask,

    // grants
    input  logic   grant_valid,
    input  grant_t grant,
    output logic   grant_ready,

    // QP context, checkout and response reads
    output logic     qpc_co_valid,
    output qpc_req_t qpc_co,
    input  logic     qpc_co_ready,
    input  logic     qpc_co_rsp_valid,
    input  qpc_rsp_t qpc_co_rsp,

    // QP context, check-in
    output logic     qpc_ci_valid,
    output qpc_req_t qpc_ci,
    input  logic     qpc_ci_ready,

    // head WQE
    output logic      head_req_valid,
    output head_req_t head_req,
    input  logic      head_req_ready,
    input  logic      wqe_valid,
    input  wqe_beat_t wqe,
    output logic      wqe_ready,
    output logic      release_valid,
    output release_t  rel,
    input  logic      release_ready,

    // busy clear without release
    output logic             checkin_valid,
    output logic [QPN_W-1:0] checkin_qpn,
    output logic             read_gate_valid,
    output logic [QPN_W-1:0] read_gate_qpn,

    // extra Read credits
    output logic      cred_req_valid,
    output cred_req_t cred_req,
    input  logic      cred_rsp_valid,
    input  cred_rsp_t cred_rsp,

    // build commands
    input  logic             build_valid,
    input  build_cmd_t       build,
    output logic             build_ready,
    output logic       [6:0] rsp_free,

    // payload DMA
    output logic         dma_cmd_valid,
    output dma_cmd_t     dma_cmd,
    input  logic         dma_cmd_ready,
    output logic         inl_valid,
    output inline_beat_t inl,
    input  logic         inl_ready,

    // header builder
    output logic      hdr_valid,
    output hdr_desc_t hdr,
    input  logic      hdr_ready,

    // issue records
    output logic       iss_valid,
    output issue_rec_t iss,
    input  logic       iss_ready
);

  // ===========================================================================
  // Run enable
  // ===========================================================================

  // Inputs stay refused until the first cycle after reset ends.
  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Stage channels
  // ===========================================================================

  logic                          front_busy;
  logic                          capture_busy;
  logic                          decide_busy;
  logic                          prep_busy;
  logic                          walk_busy;
  logic                          retire_busy;

  logic                          tok_valid;
  token_t                        tok;
  logic                          tok_ready;
  logic                          ctx_valid;
  ctx_t                          ctx;
  logic                          ctx_pop;
  logic                          info_valid;
  wqe_info_t                     info;
  logic        [SEG_ENTRY_W-1:0] info_entry;
  logic                          info_pop;
  logic        [SEG_ENTRIES-1:0] data_ready;
  logic                          entry_free;
  logic                          mtu_valid;
  logic        [            2:0] mtu_pmtu;

  logic                          wd_in_valid;
  walk_desc_t                    wd_in;
  logic                          wd_in_ready;
  logic                          wd_valid;
  walk_desc_t                    wd;
  logic                          wd_ready;
  logic                          sd_in_valid;
  side_t                         sd_in;
  logic                          sd_in_ready;
  logic                          sd_valid;
  side_t                         sd;
  logic                          sd_ready;
  logic                          st_in_valid;
  walk_start_t                   st_in;
  logic                          st_in_ready;
  logic                          st_valid;
  walk_start_t                   st;
  logic                          st_ready;
  logic                          early_in_valid;
  checkin_t                      early_in;
  logic                          early_in_ready;
  logic                          early_valid;
  checkin_t                      early;
  logic                          early_ready;
  logic        [            1:0] early_count_unused;
  logic                          done_valid;
  walk_done_t                    done;
  logic                          done_ready;

  logic                          wram_we;
  logic        [SEG_WRAM_AW-1:0] wram_waddr;
  logic        [     DATA_W-1:0] wram_wdata;
  logic                          wram_re;
  logic        [SEG_WRAM_AW-1:0] wram_raddr;
  logic        [     DATA_W-1:0] wram_rdata;
  logic                          prep_re;
  logic        [SEG_WRAM_AW-1:0] prep_raddr;
  logic                          walk_re;
  logic        [SEG_WRAM_AW-1:0] walk_raddr;

  // ===========================================================================
  // Front end
  // ===========================================================================

  lyr_seg_front #(
      .CFG(CFG)
  ) u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .busy          (front_busy),
      .grant_valid   (grant_valid),
      .grant         (grant),
      .grant_ready   (grant_ready),
      .qpc_co_valid  (qpc_co_valid),
      .qpc_co        (qpc_co),
      .qpc_co_ready  (qpc_co_ready),
      .head_req_valid(head_req_valid),
      .head_req      (head_req),
      .head_req_ready(head_req_ready),
      .build_valid   (build_valid),
      .build         (build),
      .build_ready   (build_ready),
      .rsp_free      (rsp_free),
      .tok_valid     (tok_valid),
      .tok           (tok),
      .tok_ready     (tok_ready),
      .ctx_taken     (ctx_pop),
      .entry_freed   (entry_free),
      .mtu_valid     (mtu_valid),
      .mtu_pmtu      (mtu_pmtu)
  );

  lyr_seg_capture u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .busy         (capture_busy),
      .qpc_rsp_valid(qpc_co_rsp_valid),
      .qpc_rsp      (qpc_co_rsp),
      .ctx_valid    (ctx_valid),
      .ctx          (ctx),
      .ctx_pop      (ctx_pop),
      .wqe_valid    (wqe_valid),
      .wqe          (wqe),
      .wqe_ready    (wqe_ready),
      .wram_we      (wram_we),
      .wram_waddr   (wram_waddr),
      .wram_wdata   (wram_wdata),
      .info_valid   (info_valid),
      .info         (info),
      .info_entry   (info_entry),
      .info_pop     (info_pop),
      .data_ready   (data_ready),
      .entry_free   (entry_free)
  );

  // ===========================================================================
  // Decide
  // ===========================================================================

  lyr_seg_decide u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (decide_busy),
      .ackreq_mask   (ackreq_mask),
      .tok_valid     (tok_valid),
      .tok           (tok),
      .tok_ready     (tok_ready),
      .ctx_valid     (ctx_valid),
      .ctx           (ctx),
      .ctx_pop       (ctx_pop),
      .info_valid    (info_valid),
      .info          (info),
      .info_entry    (info_entry),
      .info_pop      (info_pop),
      .mtu_valid     (mtu_valid),
      .mtu_pmtu      (mtu_pmtu),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .cred_rsp_valid(cred_rsp_valid),
      .cred_rsp      (cred_rsp),
      .wd_valid      (wd_in_valid),
      .wd            (wd_in),
      .wd_ready      (wd_in_ready),
      .sd_valid      (sd_in_valid),
      .sd            (sd_in),
      .sd_ready      (sd_in_ready),
      .ci_valid      (early_in_valid),
      .ci            (early_in),
      .ci_ready      (early_in_ready),
      .gate_valid    (read_gate_valid),
      .gate_qpn      (read_gate_qpn)
  );

  logic [1:0] wd_count_unused;

  lyr_fifo #(
      .T    (walk_desc_t),
      .DEPTH(2)
  ) u_walk_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wd_in_valid),
      .in_data  (wd_in),
      .in_ready (wd_in_ready),
      .out_valid(wd_valid),
      .out_data (wd),
      .out_ready(wd_ready),
      .count    (wd_count_unused)
  );

  logic [$clog2(SEG_SIDE + 1)-1:0] sd_count_unused;

  lyr_fifo #(
      .T    (side_t),
      .DEPTH(SEG_SIDE)
  ) u_side_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sd_in_valid),
      .in_data  (sd_in),
      .in_ready (sd_in_ready),
      .out_valid(sd_valid),
      .out_data (sd),
      .out_ready(sd_ready),
      .count    (sd_count_unused)
  );

  lyr_fifo #(
      .T    (checkin_t),
      .DEPTH(2)
  ) u_early_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_in_valid),
      .in_data  (early_in),
      .in_ready (early_in_ready),
      .out_valid(early_valid),
      .out_data (early),
      .out_ready(early_ready),
      .count    (early_count_unused)
  );

  // ===========================================================================
  // Walk
  // ===========================================================================

  // The walk's next-beat and inline reads go first, the prep stage reads when the port is free.
  assign wram_re    = walk_re || prep_re;
  assign wram_raddr = walk_re ? walk_raddr : prep_raddr;

  lyr_ram_1r1w #(
      .DEPTH(SEG_WRAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_wqe_ram (
      .clk  (clk),
      .re   (wram_re),
      .raddr(wram_raddr),
      .rdata(wram_rdata),
      .we   (wram_we),
      .waddr(wram_waddr),
      .wdata(wram_wdata)
  );

  lyr_seg_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .busy      (prep_busy),
      .wd_valid  (wd_valid),
      .wd        (wd),
      .wd_ready  (wd_ready),
      .data_ready(data_ready),
      .port_busy (walk_re),
      .re        (prep_re),
      .raddr     (prep_raddr),
      .rdata     (wram_rdata),
      .st_valid  (st_in_valid),
      .st        (st_in),
      .st_ready  (st_in_ready)
  );

  logic [1:0] st_count_unused;

  lyr_fifo #(
      .T    (walk_start_t),
      .DEPTH(2)
  ) u_start_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (st_in_valid),
      .in_data  (st_in),
      .in_ready (st_in_ready),
      .out_valid(st_valid),
      .out_data (st),
      .out_ready(st_ready),
      .count    (st_count_unused)
  );

  lyr_seg_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (walk_busy),
      .st_valid     (st_valid),
      .st           (st),
      .st_ready     (st_ready),
      .re           (walk_re),
      .raddr        (walk_raddr),
      .rdata        (wram_rdata),
      .dma_cmd_valid(dma_cmd_valid),
      .dma_cmd      (dma_cmd),
      .dma_cmd_ready(dma_cmd_ready),
      .inl_valid    (inl_valid),
      .inl          (inl),
      .inl_ready    (inl_ready),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .entry_free   (entry_free)
  );

  // ===========================================================================
  // Retire
  // ===========================================================================

  lyr_seg_retire u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (retire_busy),
      .sd_valid     (sd_valid),
      .sd           (sd),
      .sd_ready     (sd_ready),
      .done_valid   (done_valid),
      .done         (done),
      .done_ready   (done_ready),
      .early_valid  (early_valid),
      .early        (early),
      .early_ready  (early_ready),
      .hdr_valid    (hdr_valid),
      .hdr          (hdr),
      .hdr_ready    (hdr_ready),
      .iss_valid    (iss_valid),
      .iss          (iss),
      .iss_ready    (iss_ready),
      .qpc_ci_valid (qpc_ci_valid),
      .qpc_ci       (qpc_ci),
      .qpc_ci_ready (qpc_ci_ready),
      .release_valid(release_valid),
      .rel          (rel),
      .release_ready(release_ready),
      .checkin_valid(checkin_valid),
      .checkin_qpn  (checkin_qpn)
  );

  assign active = front_busy || capture_busy || decide_busy || wd_valid || sd_valid
      || early_valid || prep_busy || st_valid || walk_busy || retire_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_ready |=>
      grant_valid && $stable(
      grant
  ))
  else $error("lyr_segmenter: grant withdrawn by the scheduler");
  a_dma_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_valid && !dma_cmd_ready |=>
      dma_cmd_valid && $stable(
      dma_cmd
  ))
  else $error("lyr_segmenter: DMA command withdrawn");
  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid && !hdr_ready |=>
      hdr_valid && $stable(
      hdr
  ))
  else $error("lyr_segmenter: header descriptor withdrawn");
  a_iss_hold :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && !iss_ready |=>
      iss_valid && $stable(
      iss
  ))
  else $error("lyr_segmenter: issue record withdrawn");
  // Every Read request's gate pulse comes no later than the first cycle its issue record is
  // offered. Pulses and records leave in the same order, so counting them is enough.
  logic       iss_stalled;
  logic       iss_fresh_read;
  logic [4:0] gates_ahead;

  assign iss_fresh_read = iss_valid && !iss_stalled && (iss.kind != ISS_HOLD_ACK)
      && (iss.wqe_op == 2'(WQE_READ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_stalled <= 1'b0;
      gates_ahead <= '0;
    end else begin
      iss_stalled <= iss_valid && !iss_ready;
      gates_ahead <= gates_ahead + 5'(read_gate_valid) - 5'(iss_fresh_read);
    end
  end

  a_gate_before_record :
  assert property (@(posedge clk) disable iff (!rst_n) iss_fresh_read |->
      (gates_ahead != '0) || read_gate_valid)
  else $error("lyr_segmenter: Read request record offered before its gate pulse");
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !active |->
      !qpc_co_valid && !head_req_valid && !dma_cmd_valid && !inl_valid && !hdr_valid
      && !iss_valid && !qpc_ci_valid && !release_valid && !checkin_valid && !read_gate_valid)
  else $error("lyr_segmenter: output pending while the unit reports idle");
`endif

endmodule
