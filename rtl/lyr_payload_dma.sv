// =============================================================================
// lyr_payload_dma.sv : tagged payload reads, reorder buffer and aligner
// =============================================================================

module lyr_payload_dma
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG           = LYR_CFG,
    parameter type      dma_cmd_t     = lyr_pkg::dma_cmd_t,
    parameter type      inline_beat_t = lyr_pkg::inline_beat_t,
    parameter type      pay_beat_t    = lyr_pkg::pay_beat_t,
    parameter type      rd_err_t      = lyr_pkg::rd_err_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // commands from the walk
    input  logic         dma_cmd_valid,
    input  dma_cmd_t     dma_cmd,
    output logic         dma_cmd_ready,
    input  logic         inl_valid,
    input  inline_beat_t inl,
    output logic         inl_ready,

    // AXI read, IDs 0 to 31
    output logic    ar_valid,
    output axi_ar_t ar,
    input  logic    ar_ready,
    input  logic    r_valid,
    input  axi_r_t  r,
    output logic    r_ready,

    // payload to the closer
    output logic      pay_valid,
    output pay_beat_t pay,
    input  logic      pay_ready,

    // read errors
    output logic    rd_err_valid,
    output rd_err_t rd_err,
    input  logic    rd_err_ready,

    // context WRITE of a QP
    input logic             restart_valid,
    input logic [QPN_W-1:0] restart_qpn
);

  localparam int PKT_W = $clog2(CFG.read_tags);
  localparam int REGION_W = $clog2(CFG.rob_regions);
  localparam int REGION_BEATS = 512 / KEEP_W;
  localparam int BEAT_W = $clog2(REGION_BEATS);
  localparam int LANE_W = $clog2(KEEP_W);
  localparam int BANK_ADDR_W = REGION_W + BEAT_W - 1;

  // ===========================================================================
  // Read issue and returns
  // ===========================================================================

  logic                   issue_busy;
  logic                   slot_free;
  logic                   region_free;
  logic [      PKT_W-1:0] new_slot;
  logic [      PKT_W-1:0] open_slot;
  logic [   REGION_W-1:0] new_region;
  logic                   acc_valid;
  logic                   acc_first;
  logic                   acc_last;
  logic                   acc_inline;
  logic                   acc_empty;
  logic [     LANE_W-1:0] acc_lane;
  logic [      QPN_W-1:0] acc_qpn;
  logic [     WIDX_W-1:0] acc_wqe_idx;
  logic                   acc_is_rsp;
  logic [     LANE_W-1:0] acc_start;
  logic [     BEAT_W-1:0] acc_last_beat;
  logic [     BEAT_W-1:0] acc_last_chunk;
  logic [       LANE_W:0] acc_tail;
  logic                   ret_valid;
  logic [      PKT_W-1:0] ret_slot;
  logic                   fail_valid;
  logic [      PKT_W-1:0] fail_slot;
  logic                   rob_we;
  logic                   rob_wbank;
  logic [BANK_ADDR_W-1:0] rob_waddr;
  logic [     DATA_W-1:0] rob_wdata;

  lyr_dma_issue #(
      .CFG      (CFG),
      .dma_cmd_t(dma_cmd_t)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (issue_busy),
      .dma_cmd_valid (dma_cmd_valid),
      .dma_cmd       (dma_cmd),
      .dma_cmd_ready (dma_cmd_ready),
      .ar_valid      (ar_valid),
      .ar            (ar),
      .ar_ready      (ar_ready),
      .r_valid       (r_valid),
      .r             (r),
      .r_ready       (r_ready),
      .slot_free     (slot_free),
      .region_free   (region_free),
      .new_slot      (new_slot),
      .open_slot     (open_slot),
      .new_region    (new_region),
      .acc_valid     (acc_valid),
      .acc_first     (acc_first),
      .acc_last      (acc_last),
      .acc_inline    (acc_inline),
      .acc_empty     (acc_empty),
      .acc_lane      (acc_lane),
      .acc_qpn       (acc_qpn),
      .acc_wqe_idx   (acc_wqe_idx),
      .acc_is_rsp    (acc_is_rsp),
      .acc_start     (acc_start),
      .acc_last_beat (acc_last_beat),
      .acc_last_chunk(acc_last_chunk),
      .acc_tail      (acc_tail),
      .ret_valid     (ret_valid),
      .ret_slot      (ret_slot),
      .fail_valid    (fail_valid),
      .fail_slot     (fail_slot),
      .rob_we        (rob_we),
      .rob_wbank     (rob_wbank),
      .rob_waddr     (rob_waddr),
      .rob_wdata     (rob_wdata)
  );

  // ===========================================================================
  // Packet release and regions
  // ===========================================================================

  logic                tracker_busy;
  logic                cand_valid;
  logic                cand_inline;
  logic                cand_empty;
  logic [  LANE_W-1:0] cand_lane;
  logic [   QPN_W-1:0] cand_qpn;
  logic [  WIDX_W-1:0] cand_wqe_idx;
  logic                cand_is_rsp;
  logic                cand_failed;
  logic                cand_poisoned;
  logic [   PKT_W-1:0] cand_reads;
  logic [  BEAT_W-1:0] cand_last_chunk;
  logic [    LANE_W:0] cand_tail;
  logic                cand_load;
  logic                pkt_done;
  logic [    BEAT_W:0] inl_unclaimed;
  logic [REGION_W-1:0] read_region;
  logic [  LANE_W-1:0] read_start;
  logic [  BEAT_W-1:0] read_last_beat;
  logic [  BEAT_W-1:0] read_last_chunk;
  logic [    LANE_W:0] read_tail;
  logic                read_pkt_last;
  logic                read_load;
  logic                read_free;
  logic                reads_drop;
  logic [   PKT_W-1:0] drop_count;
  logic                poison_valid;
  logic                poison_halt;
  logic [   QPN_W-1:0] poison_qpn;

  lyr_dma_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (tracker_busy),
      .slot_free      (slot_free),
      .region_free    (region_free),
      .new_slot       (new_slot),
      .open_slot      (open_slot),
      .new_region     (new_region),
      .acc_valid      (acc_valid),
      .acc_first      (acc_first),
      .acc_last       (acc_last),
      .acc_inline     (acc_inline),
      .acc_empty      (acc_empty),
      .acc_lane       (acc_lane),
      .acc_qpn        (acc_qpn),
      .acc_wqe_idx    (acc_wqe_idx),
      .acc_is_rsp     (acc_is_rsp),
      .acc_start      (acc_start),
      .acc_last_beat  (acc_last_beat),
      .acc_last_chunk (acc_last_chunk),
      .acc_tail       (acc_tail),
      .ret_valid      (ret_valid),
      .ret_slot       (ret_slot),
      .fail_valid     (fail_valid),
      .fail_slot      (fail_slot),
      .cand_valid     (cand_valid),
      .cand_inline    (cand_inline),
      .cand_empty     (cand_empty),
      .cand_lane      (cand_lane),
      .cand_qpn       (cand_qpn),
      .cand_wqe_idx   (cand_wqe_idx),
      .cand_is_rsp    (cand_is_rsp),
      .cand_failed    (cand_failed),
      .cand_poisoned  (cand_poisoned),
      .cand_reads     (cand_reads),
      .cand_last_chunk(cand_last_chunk),
      .cand_tail      (cand_tail),
      .cand_load      (cand_load),
      .pkt_done       (pkt_done),
      .inl_unclaimed  (inl_unclaimed),
      .read_region    (read_region),
      .read_start     (read_start),
      .read_last_beat (read_last_beat),
      .read_last_chunk(read_last_chunk),
      .read_tail      (read_tail),
      .read_pkt_last  (read_pkt_last),
      .read_load      (read_load),
      .read_free      (read_free),
      .reads_drop     (reads_drop),
      .drop_count     (drop_count),
      .poison_valid   (poison_valid),
      .poison_halt    (poison_halt),
      .poison_qpn     (poison_qpn),
      .restart_valid  (restart_valid),
      .restart_qpn    (restart_qpn)
  );

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================

  logic [            1:0] rob_re;
  logic [BANK_ADDR_W-1:0] rob_raddr[2];
  logic [     DATA_W-1:0] rob_rdata[2];

  lyr_dma_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk  (clk),
      .we   (rob_we),
      .wbank(rob_wbank),
      .waddr(rob_waddr),
      .wdata(rob_wdata),
      .re   (rob_re),
      .raddr(rob_raddr),
      .rdata(rob_rdata)
  );

  // ===========================================================================
  // Streamer
  // ===========================================================================

  logic              streamer_busy;
  logic              chunk_valid;
  logic [DATA_W-1:0] chunk_data;
  logic [LANE_W-1:0] chunk_start;
  logic [  LANE_W:0] chunk_count;
  logic              chunk_sop;
  logic              chunk_eop;
  logic [LANE_W-1:0] chunk_lane;
  logic              chunk_drop;
  logic              chunk_ready;

  lyr_dma_streamer #(
      .CFG          (CFG),
      .inline_beat_t(inline_beat_t),
      .rd_err_t     (rd_err_t)
  ) u_streamer (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (streamer_busy),
      .inl_valid      (inl_valid),
      .inl            (inl),
      .inl_ready      (inl_ready),
      .cand_valid     (cand_valid),
      .cand_inline    (cand_inline),
      .cand_empty     (cand_empty),
      .cand_lane      (cand_lane),
      .cand_qpn       (cand_qpn),
      .cand_wqe_idx   (cand_wqe_idx),
      .cand_is_rsp    (cand_is_rsp),
      .cand_failed    (cand_failed),
      .cand_poisoned  (cand_poisoned),
      .cand_reads     (cand_reads),
      .cand_last_chunk(cand_last_chunk),
      .cand_tail      (cand_tail),
      .cand_load      (cand_load),
      .pkt_done       (pkt_done),
      .inl_unclaimed  (inl_unclaimed),
      .read_region    (read_region),
      .read_start     (read_start),
      .read_last_beat (read_last_beat),
      .read_last_chunk(read_last_chunk),
      .read_tail      (read_tail),
      .read_pkt_last  (read_pkt_last),
      .read_load      (read_load),
      .read_free      (read_free),
      .reads_drop     (reads_drop),
      .drop_count     (drop_count),
      .poison_valid   (poison_valid),
      .poison_halt    (poison_halt),
      .poison_qpn     (poison_qpn),
      .rob_re         (rob_re),
      .rob_raddr      (rob_raddr),
      .rob_rdata      (rob_rdata),
      .chunk_valid    (chunk_valid),
      .chunk_data     (chunk_data),
      .chunk_start    (chunk_start),
      .chunk_count    (chunk_count),
      .chunk_sop      (chunk_sop),
      .chunk_eop      (chunk_eop),
      .chunk_lane     (chunk_lane),
      .chunk_drop     (chunk_drop),
      .chunk_ready    (chunk_ready),
      .rd_err_valid   (rd_err_valid),
      .rd_err         (rd_err),
      .rd_err_ready   (rd_err_ready)
  );

  // ===========================================================================
  // Aligner
  // ===========================================================================

  logic aligner_busy;

  lyr_dma_aligner #(
      .pay_beat_t(pay_beat_t)
  ) u_aligner (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (aligner_busy),
      .in_valid (chunk_valid),
      .in_data  (chunk_data),
      .in_start (chunk_start),
      .in_count (chunk_count),
      .in_sop   (chunk_sop),
      .in_eop   (chunk_eop),
      .in_lane  (chunk_lane),
      .in_drop  (chunk_drop),
      .in_ready (chunk_ready),
      .out_valid(pay_valid),
      .out      (pay),
      .out_ready(pay_ready)
  );

  assign active = issue_busy || tracker_busy || streamer_busy || aligner_busy;

endmodule
