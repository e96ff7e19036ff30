// =============================================================================
// lyr_wqe_prefetch.sv : ring table, WQE fetch and shared slot buffer
// =============================================================================

module lyr_wqe_prefetch
  import lyr_pkg::*;
  import lyr_wqe_prefetch_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      doorbell_t  = lyr_pkg::doorbell_t,
    parameter type      ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type      fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type      work_upd_t  = lyr_pkg::work_upd_t,
    parameter type      head_req_t  = lyr_pkg::head_req_t,
    parameter type      wqe_beat_t  = lyr_pkg::wqe_beat_t,
    parameter type      release_t   = lyr_pkg::release_t,
    parameter type      wqe_flush_t = lyr_pkg::wqe_flush_t,
    parameter type      flush_rec_t = lyr_pkg::flush_rec_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    // doorbells
    input  logic                  db_valid,
    input  doorbell_t             db,
    output logic                  db_ready,

    // ring configuration
    input  logic                  ring_cfg_valid,
    input  ring_cfg_t             ring_cfg,
    output logic                  ring_cfg_ready,

    // scheduler
    output logic                  fetch_need_valid,
    output logic [QPN_W-1:0]      fetch_need_qpn,
    input  logic                  fetch_req_valid,
    input  fetch_req_t            fetch_req,
    output logic                  fetch_req_ready,
    input  logic [CFG.num_qp-1:0] rtx_blocked,
    output logic                  work_upd_valid,
    output work_upd_t             work_upd,

    // AXI read, IDs 32 to 35
    output logic                  ar_valid,
    output axi_ar_t               ar,
    input  logic                  ar_ready,
    input  logic                  r_valid,
    input  axi_r_t                r,
    output logic                  r_ready,

    // segmenter
    input  logic                  head_req_valid,
    input  head_req_t             head_req,
    output logic                  head_req_ready,
    output logic                  wqe_valid,
    output wqe_beat_t             wqe,
    input  logic                  wqe_ready,
    input  logic                  release_valid,
    input  release_t              rel,
    output logic                  release_ready,

    // retransmit unit, slot flush and refetch
    input  logic                  flush_valid,
    input  wqe_flush_t            flush,
    output logic                  flush_ready,

    // flush records of QPs in flush mode
    output logic                  flush_rec_valid,
    output flush_rec_t            flush_rec,
    input  logic                  flush_rec_ready
);

  localparam int SLOTS = CFG.wqe_slots;
  localparam int SL_W = $clog2(SLOTS);
  localparam int POS = CFG.qp_slot_cap;
  localparam int POS_W = $clog2(POS);
  localparam int FREE_W = $clog2(SLOTS + 1);
  localparam int READY = 8;
  localparam int READY_W = $clog2(READY + 1);
  localparam int WQE_MAX = 4;

  // slots are placed by ring index modulo the cap
  if (POS != (1 << POS_W)) begin : g_cap_check
    $error("lyr_wqe_prefetch: the per-QP slot cap must be a power of two");
  end

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic             in_db_valid;
  doorbell_t        in_db;
  logic             in_db_ready;
  logic             in_cfg_valid;
  ring_cfg_t        in_cfg;
  logic             in_cfg_taken;
  logic             cfg_busy;
  logic             cfg_done;
  logic             in_flush_valid;
  wqe_flush_t       in_flush;
  logic             in_flush_taken;
  logic             flush_busy;
  logic             flush_done;
  logic             in_fetch_valid;
  fetch_req_t       in_fetch;
  logic             in_fetch_ready;
  logic             in_rel_valid;
  release_t         in_rel;
  logic             in_rel_drain;
  logic             in_rel_ready;
  logic             in_head_valid;
  head_req_t        in_head;
  logic             in_head_ready;
  logic             in_r_valid;
  axi_r_t           in_r;

  // releases after flush records
  logic             drain_rel_valid;
  logic [QPN_W-1:0] drain_rel_qpn;
  logic             drain_rel_ready;
  logic             drain_void;
  logic             drain_active;

  lyr_wqe_prefetch_inputs #(
      .doorbell_t (doorbell_t),
      .ring_cfg_t (ring_cfg_t),
      .fetch_req_t(fetch_req_t),
      .head_req_t (head_req_t),
      .release_t  (release_t),
      .wqe_flush_t(wqe_flush_t)
  ) u_inputs (
      .clk            (clk),
      .rst_n          (rst_n),
      .db_valid       (db_valid),
      .db             (db),
      .db_ready       (db_ready),
      .in_db_valid    (in_db_valid),
      .in_db          (in_db),
      .in_db_ready    (in_db_ready),
      .ring_cfg_valid (ring_cfg_valid),
      .ring_cfg       (ring_cfg),
      .ring_cfg_ready (ring_cfg_ready),
      .in_cfg_valid   (in_cfg_valid),
      .in_cfg         (in_cfg),
      .cfg_busy       (cfg_busy),
      .cfg_taken      (in_cfg_taken),
      .cfg_done       (cfg_done),
      .flush_valid    (flush_valid),
      .flush          (flush),
      .flush_ready    (flush_ready),
      .in_flush_valid (in_flush_valid),
      .in_flush       (in_flush),
      .flush_busy     (flush_busy),
      .flush_taken    (in_flush_taken),
      .flush_done     (flush_done),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req      (fetch_req),
      .fetch_req_ready(fetch_req_ready),
      .in_fetch_valid (in_fetch_valid),
      .in_fetch       (in_fetch),
      .in_fetch_ready (in_fetch_ready),
      .release_valid  (release_valid),
      .rel            (rel),
      .release_ready  (release_ready),
      .drain_rel_valid(drain_rel_valid),
      .drain_rel_qpn  (drain_rel_qpn),
      .drain_rel_ready(drain_rel_ready),
      .in_rel_valid   (in_rel_valid),
      .in_rel         (in_rel),
      .in_rel_drain   (in_rel_drain),
      .in_rel_ready   (in_rel_ready),
      .head_req_valid (head_req_valid),
      .head_req       (head_req),
      .head_req_ready (head_req_ready),
      .in_head_valid  (in_head_valid),
      .in_head        (in_head),
      .in_head_ready  (in_head_ready),
      .r_valid        (r_valid),
      .r              (r),
      .r_ready        (r_ready),
      .in_r_valid     (in_r_valid),
      .in_r           (in_r)
  );

  // ===========================================================================
  // Fetches in flight
  // ===========================================================================

  logic               id_any;
  logic [FID_W-1:0]   id_pick;
  logic               done_valid;
  logic [FID_W-1:0]   done_fid;
  logic [QPN_W-1:0]   done_qpn;
  logic               done_ready;
  logic               ar_push;
  logic               fetch_end;
  logic               done_stale;
  logic               done_drain;
  logic [SL_W-1:0]    stale_slot [WQE_MAX];
  logic [WQE_MAX-1:0] stale_mask;
  logic               buf_we;
  logic [SL_W:0]      buf_waddr;
  logic               cnt_we;
  logic               valid_we;
  logic [SL_W-1:0]    r_slot;
  logic [2:0]         r_count;
  logic [1:0]         r_op;
  logic               fetch_active;

  // ===========================================================================
  // Operation pick and stages
  // ===========================================================================

  logic               s1_valid;
  op_e                s1_kind;
  logic [QPN_W-1:0]   s1_qpn;
  logic               s2_valid;
  op_t                s2_op;
  logic               s2_rel;
  logic               s3_valid;
  logic [QPN_W-1:0]   s3_qpn;
  logic [FID_W-1:0]   s3_fid;
  logic               s3_ram_write;
  logic [RING_W-1:0]  s3_ring;
  logic [ADDR_W-1:0]  s3_addr;
  logic [2:0]         s3_n;
  logic [WQE_MAX-1:0] s3_take;
  logic               s3_more;
  logic               s3_wait_cap;
  logic               s3_wait_free;
  logic               s3_starve;
  logic [1:0]         s3_need;
  logic [SL_W-1:0]    s3_head_slot;
  logic               s3_alloc_head;
  logic [WIDX_W-1:0]  s3_idx              [WQE_MAX];
  logic               s3_db_need;
  logic [POS-1:0]     s3_pos_free;
  logic [POS_W:0]     s3_pos_freed;
  logic               s3_head_en;
  logic [POS_W-1:0]   s3_head_pos;
  logic               s3_has_work;
  logic               s3_announce;
  logic               s3_drain;
  logic               is_fetch;
  logic               is_db;
  logic               is_cfg;
  logic               is_rel;
  logic               is_seg_rel;
  logic               is_drain_rel;
  logic               is_done;
  logic [QPN_W-1:0]   s0_qpn;

  lyr_wqe_prefetch_pick #(
      .doorbell_t (doorbell_t),
      .ring_cfg_t (ring_cfg_t),
      .fetch_req_t(fetch_req_t),
      .release_t  (release_t),
      .wqe_flush_t(wqe_flush_t)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .done_valid (done_valid),
      .done_fid   (done_fid),
      .done_qpn   (done_qpn),
      .done_ready (done_ready),
      .rel_valid  (in_rel_valid),
      .rel        (in_rel),
      .rel_drain  (in_rel_drain),
      .rel_ready  (in_rel_ready),
      .cfg_valid  (in_cfg_valid),
      .cfg        (in_cfg),
      .cfg_busy   (cfg_busy),
      .cfg_taken  (in_cfg_taken),
      .db_valid   (in_db_valid),
      .db         (in_db),
      .db_ready   (in_db_ready),
      .fetch_valid(in_fetch_valid),
      .fetch      (in_fetch),
      .id_any     (id_any),
      .id_pick    (id_pick),
      .fetch_ready(in_fetch_ready),
      .flush_valid(in_flush_valid),
      .flush      (in_flush),
      .flush_busy (flush_busy),
      .flush_taken(in_flush_taken),
      .drain_void (drain_void),
      .ram_write  (s3_ram_write),
      .s0_qpn     (s0_qpn),
      .s1_valid   (s1_valid),
      .s1_kind    (s1_kind),
      .s1_qpn     (s1_qpn),
      .s2_valid   (s2_valid),
      .s2_op      (s2_op),
      .s2_rel     (s2_rel),
      .s3_valid    (s3_valid),
      .s3_qpn      (s3_qpn),
      .s3_fid      (s3_fid),
      .is_fetch    (is_fetch),
      .is_db       (is_db),
      .is_cfg      (is_cfg),
      .is_rel      (is_rel),
      .is_seg_rel  (is_seg_rel),
      .is_drain_rel(is_drain_rel),
      .is_done     (is_done)
  );

  // ===========================================================================
  // Ring table
  // ===========================================================================

  logic [RING_W-1:0] s2_ring;
  logic              s2_drop;
  logic [BASE_W-1:0] s2_base;
  logic [3:0]        s2_log_size;
  logic              s3_flush;
  flush_mode_e       s3_flush_mode;
  logic              s3_refetch;

  lyr_wqe_prefetch_ring #(
      .CFG(CFG)
  ) u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_en      (in_db_ready | in_fetch_ready | in_flush_taken),
      .read_qpn     (s0_qpn),
      .s1_valid     (s1_valid),
      .s1_kind      (s1_kind),
      .s2_valid     (s2_valid),
      .s2_op        (s2_op),
      .flush_mode   (in_flush.mode),
      .s2_ring      (s2_ring),
      .s2_drop      (s2_drop),
      .s2_base      (s2_base),
      .s2_log_size  (s2_log_size),
      .write_en     (s3_ram_write),
      .write_qpn    (s3_qpn),
      .write_ring   (s3_ring),
      .s3_flush     (s3_flush),
      .s3_flush_mode(s3_flush_mode),
      .s3_refetch   (s3_refetch)
  );

  logic                   view_head_found;
  logic [SL_W-1:0]        view_head_slot;
  logic [POS_W-1:0]       view_head_pos;
  logic [2:0]             view_head_cnt;
  logic                   view_head_valid;
  logic                   view_head_announced;
  logic [POS-1:0]         view_alloc;
  logic [POS-1:0]         view_valid;
  logic [2:0]             view_cnt            [POS];
  logic [FREE_W-1:0]      free_count;
  logic [READY_W-1:0]     ready_count;
  logic [SL_W-1:0]        ready_slot          [WQE_MAX];

  // The retransmit unit blocks a QP for its RNR wait before it sends the
  // rewind flush, so a fetch that finds the bit clear here is ahead of the
  // flush in the pipeline, and the flush discards what it fetched.
  logic s2_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_blocked <= 1'b0;
    else s2_blocked <= rtx_blocked[s1_qpn];
  end

  // ===========================================================================
  // Stage 2: decide
  // ===========================================================================

  lyr_wqe_prefetch_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .s2_valid           (s2_valid),
      .s2_fetch           (s2_op.kind == OP_FETCH),
      .s2_blocked         (s2_blocked),
      .s2_db              (s2_op.kind == OP_DB),
      .s2_cfg             (s2_drop),
      .s2_rel             (s2_rel),
      .s2_idx             (s2_op.idx),
      .s2_base            (s2_base),
      .s2_log_size        (s2_log_size),
      .s2_ring            (s2_ring),
      .view_head_found    (view_head_found),
      .view_head_slot     (view_head_slot),
      .view_head_pos      (view_head_pos),
      .view_head_cnt      (view_head_cnt),
      .view_head_valid    (view_head_valid),
      .view_head_announced(view_head_announced),
      .view_alloc         (view_alloc),
      .view_valid         (view_valid),
      .view_cnt           (view_cnt),
      .free_count         (free_count),
      .ready_count        (ready_count),
      .s3_ram_write       (s3_ram_write),
      .s3_ring            (s3_ring),
      .s3_n               (s3_n),
      .s3_take            (s3_take),
      .s3_addr            (s3_addr),
      .s3_more            (s3_more),
      .s3_wait_cap        (s3_wait_cap),
      .s3_wait_free       (s3_wait_free),
      .s3_starve          (s3_starve),
      .s3_need            (s3_need),
      .s3_head_slot       (s3_head_slot),
      .s3_alloc_head      (s3_alloc_head),
      .s3_idx             (s3_idx),
      .s3_db_need         (s3_db_need),
      .s3_pos_free        (s3_pos_free),
      .s3_pos_freed       (s3_pos_freed),
      .s3_head_en         (s3_head_en),
      .s3_head_pos        (s3_head_pos),
      .s3_has_work        (s3_has_work),
      .s3_announce        (s3_announce),
      .s3_drain           (s3_drain)
  );

  // ===========================================================================
  // Stage 3: commit
  // ===========================================================================

  logic is_drop;
  logic query_cap;
  logic query_free;

  assign is_drop    = is_cfg | s3_flush;
  assign cfg_done   = is_cfg;
  assign flush_done = s3_flush;

  assign ar_push   = is_fetch & (s3_n != '0);
  assign fetch_end = (is_fetch & (s3_n == '0)) | is_done;

  // fetch needed again, and waiters woken
  logic             commit_need;
  logic             reserve_wake_valid;
  logic [QPN_W-1:0] reserve_wake_qpn;
  logic             reserve_wake_ready;
  logic             free_wake_valid;
  logic [QPN_W-1:0] free_wake_qpn;
  logic             free_wake_ready;

  assign commit_need = (is_db & s3_db_need) | (is_fetch & (s3_n != '0) & s3_more)
      | (is_rel & query_cap) | (is_done & ~done_stale & query_free)
      | (s3_flush & s3_refetch & (s3_flush_mode != FLUSH_RESET));

  assign reserve_wake_ready = ~commit_need;
  assign free_wake_ready    = ~commit_need & ~reserve_wake_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_need_valid <= 1'b0;
      fetch_need_qpn   <= '0;
    end else begin
      fetch_need_valid <= commit_need | reserve_wake_valid | free_wake_valid;
      if (commit_need) fetch_need_qpn <= s3_qpn;
      else if (reserve_wake_valid) fetch_need_qpn <= reserve_wake_qpn;
      else if (free_wake_valid) fetch_need_qpn <= free_wake_qpn;
    end
  end

  // has-work updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_upd_valid <= 1'b0;
      work_upd       <= '0;
    end else begin
      work_upd_valid      <= is_drop | is_seg_rel
          | (is_done & ~done_stale & ~done_drain & s3_announce);
      work_upd            <= '0;
      work_upd.qpn        <= s3_qpn;
      work_upd.has_work   <= (is_seg_rel & s3_has_work) | is_done;
      work_upd.clear_busy <= is_seg_rel;
    end
  end

  // ===========================================================================
  // Fetches and read data
  // ===========================================================================

  lyr_wqe_prefetch_fetch #(
      .CFG(CFG)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (fetch_active),
      .id_any      (id_any),
      .id_pick     (id_pick),
      .issue_en    (in_fetch_ready),
      .issue_qpn   (in_fetch.qpn),
      .commit_fid  (s3_fid),
      .req_en      (ar_push),
      .req_addr    (s3_addr),
      .req_n       (s3_n),
      .req_drain   (s3_drain),
      .req_slot    (ready_slot),
      .end_en      (fetch_end),
      .commit_stale(done_stale),
      .commit_drain(done_drain),
      .commit_slot (stale_slot),
      .commit_mask (stale_mask),
      .drop_en     (is_drop),
      .drop_qpn    (s3_qpn),
      .ar_valid    (ar_valid),
      .ar          (ar),
      .ar_ready    (ar_ready),
      .r_valid     (in_r_valid),
      .r           (in_r),
      .buf_we      (buf_we),
      .buf_waddr   (buf_waddr),
      .cnt_we      (cnt_we),
      .valid_we    (valid_we),
      .data_slot   (r_slot),
      .data_count  (r_count),
      .data_op     (r_op),
      .done_valid  (done_valid),
      .done_fid    (done_fid),
      .done_qpn    (done_qpn),
      .done_ready  (done_ready)
  );

  // ===========================================================================
  // Slot table
  // ===========================================================================

  logic [SLOTS-1:0]   slot_live;
  logic [SLOTS-1:0]   slot_head;
  logic [QPN_W-1:0]   slot_qpn            [SLOTS];
  logic [WIDX_W-1:0]  slot_idx            [SLOTS];
  logic [2:0]         slot_cnt            [SLOTS];
  logic [SLOTS-1:0]   slot_valid;
  logic [SLOTS-1:0]   slot_announced;
  logic [SLOTS-1:0]   slot_drain;
  logic [1:0]         slot_op             [SLOTS];
  logic               slots_active;

  lyr_wqe_prefetch_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .active             (slots_active),
      .query_valid        (s1_valid),
      .query_qpn          (s1_qpn),
      .view_head_found    (view_head_found),
      .view_head_slot     (view_head_slot),
      .view_head_pos      (view_head_pos),
      .view_head_cnt      (view_head_cnt),
      .view_head_valid    (view_head_valid),
      .view_head_announced(view_head_announced),
      .view_alloc         (view_alloc),
      .view_valid         (view_valid),
      .view_cnt           (view_cnt),
      .free_count         (free_count),
      .ready_count        (ready_count),
      .ready_slot         (ready_slot),
      .alloc_en           (ar_push),
      .alloc_n            (s3_n),
      .alloc_take         (s3_take),
      .alloc_qpn          (s3_qpn),
      .alloc_idx          (s3_idx),
      .alloc_head         (s3_alloc_head),
      .alloc_drain        (s3_drain),
      .alloc_fid          (s3_fid),
      .starve_en          (is_fetch & s3_starve),
      .starve_slot        (s3_head_slot),
      .starve_need        (s3_need),
      .pos_en             (is_rel | is_drop),
      .pos_qpn            (s3_qpn),
      .pos_free           (s3_pos_free),
      .pos_freed          (s3_pos_freed),
      .pos_stale_rest     (is_drop),
      .pos_head_en        (is_rel & s3_head_en),
      .pos_head           (s3_head_pos),
      .pos_head_announce  (s3_has_work),
      .stale_en           (is_done & done_stale),
      .stale_fid          (s3_fid),
      .stale_slot         (stale_slot),
      .stale_mask         (stale_mask),
      .announce_en        (is_done & ~done_stale & s3_announce),
      .announce_slot      (s3_head_slot),
      .cnt_we             (cnt_we),
      .cnt_slot           (r_slot),
      .cnt_value          (r_count),
      .op_value           (r_op),
      .valid_we           (valid_we),
      .valid_slot         (r_slot),
      .wake_valid         (reserve_wake_valid),
      .wake_qpn           (reserve_wake_qpn),
      .wake_ready         (reserve_wake_ready),
      .slot_live          (slot_live),
      .slot_head          (slot_head),
      .slot_qpn           (slot_qpn),
      .slot_idx           (slot_idx),
      .slot_cnt           (slot_cnt),
      .slot_valid         (slot_valid),
      .slot_announced     (slot_announced),
      .slot_drain         (slot_drain),
      .slot_op            (slot_op)
  );

  // ===========================================================================
  // Waiting QPs
  // ===========================================================================

  logic wait_active;

  lyr_wqe_prefetch_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (wait_active),
      .query_qpn (s2_op.qpn),
      .query_cap (query_cap),
      .query_free(query_free),
      .upd_qpn   (s3_qpn),
      .set_cap   (is_fetch & s3_wait_cap),
      .clr_cap   (is_drop | (is_rel & query_cap)),
      .set_free  (is_fetch & s3_wait_free),
      .clr_free  (is_drop | (is_done & ~done_stale & query_free)),
      .free_count(free_count),
      .wake_valid(free_wake_valid),
      .wake_qpn  (free_wake_qpn),
      .wake_ready(free_wake_ready)
  );

  // ===========================================================================
  // WQE buffer and head stream
  // ===========================================================================

  logic stream_active;

  lyr_wqe_prefetch_stream #(
      .CFG       (CFG),
      .head_req_t(head_req_t),
      .wqe_beat_t(wqe_beat_t)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (stream_active),
      .head_req_valid(in_head_valid),
      .head_req      (in_head),
      .head_req_ready(in_head_ready),
      .wqe_valid     (wqe_valid),
      .wqe           (wqe),
      .wqe_ready     (wqe_ready),
      .slot_live     (slot_live),
      .slot_head     (slot_head),
      .slot_qpn      (slot_qpn),
      .slot_idx      (slot_idx),
      .slot_cnt      (slot_cnt),
      .slot_valid    (slot_valid),
      .buf_we        (buf_we),
      .buf_waddr     (buf_waddr),
      .buf_wdata     (in_r.data)
  );

  // ===========================================================================
  // Flush records
  // ===========================================================================

  lyr_wqe_prefetch_drain #(
      .CFG        (CFG),
      .flush_rec_t(flush_rec_t)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .active         (drain_active),
      .slot_live      (slot_live),
      .slot_head      (slot_head),
      .slot_announced (slot_announced),
      .slot_drain     (slot_drain),
      .slot_qpn       (slot_qpn),
      .slot_idx       (slot_idx),
      .slot_cnt       (slot_cnt),
      .slot_op        (slot_op),
      .drop_en        (is_drop),
      .drop_qpn       (s3_qpn),
      .rel_valid      (drain_rel_valid),
      .rel_qpn        (drain_rel_qpn),
      .rel_ready      (drain_rel_ready),
      .rel_done       (is_drain_rel),
      .rel_void       (drain_void),
      .flush_rec_valid(flush_rec_valid),
      .flush_rec      (flush_rec),
      .flush_rec_ready(flush_rec_ready)
  );

  // one more clock after a commit lets the wake pickers see the new slot state
  logic commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_q <= 1'b0;
    else commit_q <= s3_valid;
  end

  assign active = in_db_valid | in_cfg_valid | in_flush_valid | in_fetch_valid | in_rel_valid | in_head_valid
      | in_r_valid | s1_valid | s2_valid | s3_valid | commit_q | fetch_active | work_upd_valid
      | fetch_need_valid | stream_active | slots_active | wait_active
      | drain_active;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_drain_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_rel && s2_op.drain |-> view_head_found && view_head_announced)
  else $error("lyr_wqe_prefetch: release after a flush record without an announced head");
  a_drain_no_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_done && !done_stale && done_drain |=> !work_upd_valid)
  else $error("lyr_wqe_prefetch: QP in flush mode reported with work");
`endif

endmodule
