// =============================================================================
// lyr_wqe_prefetch.sv : ring table, WQE fetch and shared slot buffer
// =============================================================================

module lyr_wqe_prefetch
  import lyr_pkg::*;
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
  localparam int FID_W = 2;
  localparam int RING_W = 128;
  localparam int BASE_W = 56;
  localparam int SOURCES = 6;

  // slots are placed by ring index modulo the cap
  if (POS != (1 << POS_W)) begin : g_cap_check
    $error("lyr_wqe_prefetch: the per-QP slot cap must be a power of two");
  end

  // ===========================================================================
  // Types
  // ===========================================================================

  // values double as arbiter source numbers
  typedef enum logic [2:0] {
    OP_DONE  = 3'd0,
    OP_REL   = 3'd1,
    OP_CFG   = 3'd2,
    OP_DB    = 3'd3,
    OP_FETCH = 3'd4,
    OP_FLUSH = 3'd5
  } op_e;

  typedef struct packed {
    op_e               kind;
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] idx;       // doorbell PI, ring start index or flush index
    logic [BASE_W-1:0] base;
    logic [3:0]        log_size;
    logic [FID_W-1:0]  fid;
    logic              drain;     // release after a flush record
  } op_t;

  typedef struct packed {
    logic     drain;
    release_t rel;
  } rel_in_t;

  // ===========================================================================
  // Run enable
  // ===========================================================================

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic       in_db_valid;
  doorbell_t  in_db;
  logic       in_db_ready;
  logic       in_cfg_valid;
  ring_cfg_t  in_cfg;
  logic       in_cfg_taken;
  logic       in_fetch_valid;
  fetch_req_t in_fetch;
  logic       in_fetch_ready;
  logic       in_rel_valid;
  rel_in_t    in_rel;
  logic       in_rel_ready;
  logic       in_head_valid;
  head_req_t  in_head;
  logic       in_head_ready;

  // releases after flush records
  rel_in_t          rel_push;
  logic             rel_skid_ready;
  logic             drain_rel_valid;
  logic [QPN_W-1:0] drain_rel_qpn;
  logic             drain_void;
  logic             drain_active;

  lyr_skid #(
      .T(doorbell_t)
  ) u_db_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_valid),
      .in_data  (db),
      .in_ready (db_ready),
      .out_valid(in_db_valid),
      .out_data (in_db),
      .out_ready(in_db_ready)
  );

  // A ring configuration is held here and acknowledged only once it is applied, so that the
  // registers release their hold on the QP after its slots are dropped and has_work is cleared.
  logic cfg_done;
  logic cfg_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cfg_valid   <= 1'b0;
      cfg_busy       <= 1'b0;
      ring_cfg_ready <= 1'b0;
    end else begin
      ring_cfg_ready <= cfg_done;
      if (ring_cfg_ready) in_cfg_valid <= 1'b0;
      else if (ring_cfg_valid && run) in_cfg_valid <= 1'b1;
      if (ring_cfg_ready) cfg_busy <= 1'b0;
      else if (in_cfg_taken) cfg_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_cfg_valid && !in_cfg_valid && !ring_cfg_ready) in_cfg <= ring_cfg;
  end

  // a flush is held and acknowledged the same way, so the hold on the QP outlasts it
  logic       in_flush_valid;
  wqe_flush_t in_flush;
  logic       in_flush_taken;
  logic       flush_done;
  logic       flush_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flush_valid <= 1'b0;
      flush_busy     <= 1'b0;
      flush_ready    <= 1'b0;
    end else begin
      flush_ready <= flush_done;
      if (flush_ready) in_flush_valid <= 1'b0;
      else if (flush_valid && run) in_flush_valid <= 1'b1;
      if (flush_ready) flush_busy <= 1'b0;
      else if (in_flush_taken) flush_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid && !in_flush_valid && !flush_ready) in_flush <= flush;
  end

  lyr_skid #(
      .T(fetch_req_t)
  ) u_fetch_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_req_valid),
      .in_data  (fetch_req),
      .in_ready (fetch_req_ready),
      .out_valid(in_fetch_valid),
      .out_data (in_fetch),
      .out_ready(in_fetch_ready)
  );

  // Releases after a flush record share the segmenter's queue and go first. The segmenter never
  // releases a QP in flush mode, so neither source can overtake the other on one QP.
  always_comb begin
    rel_push       = '0;
    rel_push.drain = drain_rel_valid;
    rel_push.rel   = rel;
    if (drain_rel_valid) rel_push.rel.qpn = drain_rel_qpn;
  end

  assign release_ready = rel_skid_ready & ~drain_rel_valid;

  lyr_skid #(
      .T(rel_in_t)
  ) u_rel_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_valid | drain_rel_valid),
      .in_data  (rel_push),
      .in_ready (rel_skid_ready),
      .out_valid(in_rel_valid),
      .out_data (in_rel),
      .out_ready(in_rel_ready)
  );

  lyr_skid #(
      .T(head_req_t)
  ) u_head_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_req_valid),
      .in_data  (head_req),
      .in_ready (head_req_ready),
      .out_valid(in_head_valid),
      .out_data (in_head),
      .out_ready(in_head_ready)
  );

  // read data is always taken, so a plain register stage is enough
  logic   in_r_valid;
  axi_r_t in_r;

  assign r_ready = run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_r_valid <= 1'b0;
    else in_r_valid <= r_valid & r_ready;
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) in_r <= r;
  end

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
  // Stage 0: pick one operation
  // ===========================================================================

  logic               s1_valid;
  op_t                s1_op;
  logic               s2_valid;
  op_t                s2_op;
  logic               s3_valid;
  op_e                s3_kind;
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

  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_ram;
  logic [QPN_W-1:0]   src_qpn   [SOURCES];
  logic [SOURCES-1:0] src_elig;
  logic [SOURCES-1:0] grant;
  logic [2:0]         rr_ptr;
  logic [2:0]         pick;
  logic               pick_any;
  op_t                s0_op;

  assign src_valid[OP_DONE]  = done_valid;
  assign src_valid[OP_REL]   = in_rel_valid;
  assign src_valid[OP_CFG]   = in_cfg_valid & ~cfg_busy;
  assign src_valid[OP_DB]    = in_db_valid;
  assign src_valid[OP_FETCH] = in_fetch_valid & id_any;
  assign src_valid[OP_FLUSH] = in_flush_valid & ~flush_busy;

  assign src_ram = SOURCES'(1 << OP_CFG) | SOURCES'(1 << OP_DB) | SOURCES'(1 << OP_FETCH)
      | SOURCES'(1 << OP_FLUSH);

  assign src_qpn[OP_DONE]  = done_qpn;
  assign src_qpn[OP_REL]   = in_rel.rel.qpn;
  assign src_qpn[OP_CFG]   = in_cfg.qpn;
  assign src_qpn[OP_DB]    = in_db.qpn;
  assign src_qpn[OP_FETCH] = in_fetch.qpn;
  assign src_qpn[OP_FLUSH] = in_flush.qpn;

  // An operation waits while an earlier one of its QP is in stage 1 or 2, so its view and its ring
  // entry already hold that operation's commit. Ring reads are issued here and writes in stage 3, so a
  // ring operation also waits out a stage-3 write.
  // The compare takes its own copies of the stage 1 and 2 QP numbers, loaded every cycle and
  // valid with their stage. The stage registers also drive the slot and wait queries, and their
  // load would otherwise sit in front of the pick.
  logic [QPN_W-1:0] s1_qpn;
  logic [QPN_W-1:0] s2_qpn;

  always_ff @(posedge clk) begin
    s1_qpn <= s0_op.qpn;
    s2_qpn <= s1_qpn;
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_elig[s] = src_valid[s] & ~(s1_valid & (s1_qpn == src_qpn[s]))
          & ~(s2_valid & (s2_qpn == src_qpn[s])) & ~(src_ram[s] & s3_ram_write);
    end
  end

  // round robin from the pointer
  always_comb begin
    pick_any = 1'b0;
    pick     = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (src_elig[s]) begin
        pick_any = 1'b1;
        pick     = 3'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (src_elig[s] && 3'(s) >= rr_ptr) pick = 3'(s);
    end
    grant = pick_any ? SOURCES'(1 << pick) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_ptr <= '0;
    else if (pick_any) rr_ptr <= (pick == 3'(SOURCES - 1)) ? '0 : pick + 1'b1;
  end

  assign done_ready     = grant[OP_DONE];
  assign in_rel_ready   = grant[OP_REL];
  assign in_cfg_taken   = grant[OP_CFG];
  assign in_db_ready    = grant[OP_DB];
  assign in_fetch_ready = grant[OP_FETCH];
  assign in_flush_taken = grant[OP_FLUSH];

  always_comb begin
    s0_op      = '0;
    s0_op.kind = op_e'(pick);
    for (int k = 0; k < SOURCES; k++) begin
      if (grant[k]) s0_op.qpn = src_qpn[k];
    end
    unique case (pick)
      OP_CFG:   s0_op.idx = in_cfg.start_idx;
      OP_FLUSH: s0_op.idx = in_flush.idx;
      default:  s0_op.idx = in_db.pi;
    endcase
    s0_op.base     = in_cfg.base;
    s0_op.log_size = in_cfg.log_size;
    s0_op.fid      = (pick == OP_DONE) ? done_fid : id_pick;
    s0_op.drain    = (pick == OP_REL) & in_rel.drain;
  end

  // A flush runs as a ring configuration that keeps the QP's base, size and
  // producer index, so the drop of slots and in-flight fetches is shared.
  typedef struct packed {
    logic [RING_W-BASE_W-6-2*WIDX_W-1:0] rsvd;
    logic                                stop;   // reset, fetches nothing
    logic                                drain;  // flush mode
    logic [WIDX_W-1:0]                   fi;
    logic [WIDX_W-1:0]                   pi;
    logic [3:0]                          log_size;
    logic [BASE_W-1:0]                   base;
  } ring_entry_t;

  ring_entry_t       s2_entry;
  logic              s2_flush;
  logic              s2_drop;
  logic [BASE_W-1:0] s2_base;
  logic [3:0]        s2_log_size;
  logic              s3_flush;
  flush_mode_e       s3_flush_mode;
  logic              s3_refetch;
  logic              s2_rel;
  logic              s2_skip;
  logic              s3_skip;
  logic              s3_op_drain;
  logic              s3_drain;
  logic [WIDX_W-1:0] s3_keep_pi;
  ring_entry_t       flush_ring;

  // ===========================================================================
  // Ring table
  // ===========================================================================

  logic              ram_ce;
  logic              ram_we;
  logic [QPN_W-1:0]  ram_addr;
  logic [RING_W-1:0] ram_wdata;
  logic [RING_W-1:0] ram_rdata;

  assign ram_ce    = s3_ram_write | grant[OP_DB] | grant[OP_FETCH] | grant[OP_FLUSH];
  assign ram_we    = s3_ram_write;
  assign ram_addr  = s3_ram_write ? s3_qpn : s0_op.qpn;
  assign ram_wdata = s3_flush ? flush_ring : s3_ring;

  lyr_ram_1p #(
      .DEPTH(CFG.num_qp),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Stage 1: read data and QP view
  // ===========================================================================

  logic [RING_W-1:0] s2_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= pick_any;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_any) s1_op <= s0_op;
    if (s1_valid) s2_op <= s1_op;
    if (s1_valid && (s1_op.kind == OP_DB || s1_op.kind == OP_FETCH || s1_op.kind == OP_FLUSH)) begin
      s2_ring <= ram_rdata;
    end
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  assign s2_entry    = s2_ring;
  assign s2_flush    = s2_op.kind == OP_FLUSH;
  assign s2_drop     = s2_op.kind == OP_CFG || s2_flush;
  assign s2_base     = s2_flush ? s2_entry.base : s2_op.base;
  assign s2_log_size = s2_flush ? s2_entry.log_size : s2_op.log_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_flush <= 1'b0;
    else s3_flush <= s2_valid && s2_flush;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_refetch <= s2_entry.pi != s2_op.idx;
      s3_keep_pi <= s2_entry.pi;
    end
  end

  // The flush request is held until its ready, so its mode is still valid here. Stage 3 flags
  // added for recovery load every cycle to keep load off s2_valid, which feeds the pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_flush_mode <= FLUSH_REWIND;
    else s3_flush_mode <= in_flush.mode;
  end

  // A reset leaves the producer index at the fetch index, so a fetch request still queued in the
  // scheduler finds nothing to fetch.
  always_comb begin
    flush_ring       = s3_ring;
    flush_ring.drain = s3_flush_mode == FLUSH_ERROR;
    flush_ring.stop  = s3_flush_mode == FLUSH_RESET;
    if (s3_flush_mode != FLUSH_RESET) flush_ring.pi = s3_keep_pi;
  end

  // a release whose record was voided by a later drop frees nothing
  assign s2_skip = s2_op.drain & drain_void;
  assign s2_rel  = (s2_op.kind == OP_REL) & ~s2_skip;

  logic unused_flush;
  assign unused_flush = ^{s2_entry.rsvd, s2_entry.stop, s2_entry.drain};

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_kind <= s2_op.kind;
      s3_qpn  <= s2_op.qpn;
      s3_fid  <= s2_op.fid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_drain <= 1'b0;
      s3_skip     <= 1'b0;
    end else begin
      s3_op_drain <= s2_op.drain;
      s3_skip     <= s2_skip;
    end
  end

  // ===========================================================================
  // Stage 3: commit
  // ===========================================================================

  logic is_fetch;
  logic is_db;
  logic is_cfg;
  logic is_rel;
  logic is_seg_rel;
  logic is_drain_rel;
  logic is_done;
  logic is_drop;
  logic query_cap;
  logic query_free;

  assign is_fetch     = s3_valid & (s3_kind == OP_FETCH);
  assign is_db        = s3_valid & (s3_kind == OP_DB);
  assign is_cfg       = s3_valid & (s3_kind == OP_CFG);
  assign cfg_done     = is_cfg;
  assign is_rel       = s3_valid & (s3_kind == OP_REL) & ~s3_skip;
  assign is_seg_rel   = is_rel & ~s3_op_drain;
  assign is_drain_rel = s3_valid & (s3_kind == OP_REL) & s3_op_drain;
  assign is_done      = s3_valid & (s3_kind == OP_DONE);
  assign is_drop      = is_cfg | s3_flush;
  assign flush_done   = s3_flush;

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
      .issue_en    (grant[OP_FETCH]),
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
      .query_qpn          (s1_op.qpn),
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

  logic              buf_re;
  logic [SL_W:0]     buf_raddr;
  logic [DATA_W-1:0] buf_rdata;
  logic              stream_active;

  lyr_ram_1r1w #(
      .DEPTH(2 * SLOTS),
      .WIDTH(DATA_W)
  ) u_wqe_ram (
      .clk  (clk),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(in_r.data)
  );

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
      .buf_re        (buf_re),
      .buf_raddr     (buf_raddr),
      .buf_rdata     (buf_rdata)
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
      .rel_ready      (rel_skid_ready),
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
  a_stage_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_valid || s1_qpn == s1_op.qpn) && (!s2_valid || s2_qpn == s2_op.qpn))
  else $error("lyr_wqe_prefetch: stage QP copies differ from the stages");
  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_cfg_valid |-> ring_cfg_valid)
  else $error("lyr_wqe_prefetch: ring_cfg withdrawn before it was taken");
  a_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_flush_valid |-> flush_valid)
  else $error("lyr_wqe_prefetch: flush withdrawn before it was taken");
  logic [WIDX_W-1:0] flush_back;
  logic [WIDX_W-1:0] flush_ahead;
  assign flush_back  = s2_entry.pi - s2_op.idx;
  assign flush_ahead = s2_entry.pi - s2_entry.fi;

  a_flush_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_flush && in_flush.mode != FLUSH_RESET |-> flush_back >= flush_ahead
      && 17'(flush_back) <= (17'(1) << s2_entry.log_size))
  else
    $error(
        "lyr_wqe_prefetch: flush index %h not between the ring start and the fetch index %h (PI %h)",
        s2_op.idx,
        s2_entry.fi,
        s2_entry.pi
    );
  a_drain_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_rel && s2_op.drain |-> view_head_found && view_head_announced)
  else $error("lyr_wqe_prefetch: release after a flush record without an announced head");
  a_drain_no_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_done && !done_stale && done_drain |=> !work_upd_valid)
  else $error("lyr_wqe_prefetch: QP in flush mode reported with work");
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !db_ready && !ring_cfg_ready && !flush_ready && !fetch_req_ready && !release_ready
          && !r_ready)
  else $error("lyr_wqe_prefetch: transfer accepted in reset");
`endif

endmodule
