// =============================================================================
// lyr_rtx.sv : tracking, acknowledgement and recovery
// =============================================================================

module lyr_rtx
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type      ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type      rd_err_t    = lyr_pkg::rd_err_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter type      cmpl_t      = lyr_pkg::cmpl_t,
    parameter type      wqe_flush_t = lyr_pkg::wqe_flush_t,
    parameter type      flush_rec_t = lyr_pkg::flush_rec_t,
    parameter type      tmr_cmd_t   = lyr_pkg::tmr_cmd_t,
    parameter type      tmr_fire_t  = lyr_pkg::tmr_fire_t,
    parameter type      stat_ev_t   = lyr_regs_pkg::stat_ev_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input glb_cfg_t glb_cfg,

    input  logic     rtx_cfg_valid,
    input  rtx_cfg_t rtx_cfg,
    output logic     rtx_cfg_ready,

    input  logic       iss_valid,
    input  issue_rec_t iss,
    output logic       iss_ready,

    input  logic     ack_valid,
    input  ack_rec_t ack,
    output logic     ack_ready,

    input  logic    rd_err_valid,
    input  rd_err_t rd_err,
    output logic    rd_err_ready,

    // scheduler
    output logic                   credit_ret_valid,
    output logic      [CRED_W-1:0] credit_ret,
    output logic                   hold_valid,
    output hold_req_t              hold,
    output logic                   block_valid,
    output logic      [ QPN_W-1:0] block_qpn,
    output logic                   block_set,
    output logic                   block_read,

    // QP context, read-modify-write of held QPs
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    // prefetch, slot flush and refetch
    output logic       flush_valid,
    output wqe_flush_t flush,
    input  logic       flush_ready,

    // flush records of QPs in error
    input  logic       flush_rec_valid,
    input  flush_rec_t flush_rec,
    output logic       flush_rec_ready,

    // completions
    output logic  cmpl_valid,
    output cmpl_t cmpl,
    input  logic  cmpl_ready,

    // statistics
    output stat_ev_t stat_ev
);

  localparam int NUM_QP = CFG.num_qp;
  localparam int ENTRIES = CFG.track_entries;
  localparam int PTR_W = $clog2(ENTRIES);
  localparam int CNT_W = $clog2(ENTRIES + 1);
  localparam int ROW_W = 256;
  localparam int ISS_DEPTH = 8;
  localparam int ACK_DEPTH = 4;
  localparam int CFG_DEPTH = 2;
  localparam int CMPL_DEPTH = 4;
  localparam int CMPL_CNT_W = $clog2(CMPL_DEPTH + 1);
  localparam int TMR_DEPTH = 2;
  localparam logic [2:0] RNR_UNLIMITED = 3'd7;

  // ===========================================================================
  // Table layouts
  // ===========================================================================

  typedef struct packed {
    logic [WIDX_W-1:0] wqe_idx;
    logic [2:0]        slots;
    logic [1:0]        op;
    logic [PSN_W-1:0]  first_psn;
  } entry_head_t;

  typedef struct packed {
    entry_head_t      head;
    logic [PSN_W-1:0] last_psn;
    logic             done;
  } entry_t;

  // error cause, completed by the flush record of its WQE
  typedef struct packed {
    logic              valid;
    logic [2:0]        status;
    logic [7:0]        syndrome;
    logic [WIDX_W-1:0] wqe_idx;
  } cause_t;

  // replay state, kept while the QP is in RTS
  typedef struct packed {
    logic             replay;   // records may name PSNs not sent again yet
    logic             ignore;   // out-of-order records wait for the expected response
    logic [PSN_W-1:0] horizon;
    logic [PSN_W-1:0] live;     // one past the newest PSN sent
  } replay_t;

  typedef struct packed {
    logic [$bits(replay_t)-$bits(cause_t)-1:0] pad;
    cause_t                                    cause;
  } error_t;

  // A QP in error keeps its cause where a QP in RTS keeps its replay.
  typedef union packed {
    replay_t run;
    error_t  fail;
  } mode_t;

  // retry state
  typedef struct packed {
    logic [2:0]       retry_left;
    logic [2:0]       rnr_left;
    logic             rnr_wait;    // blocked until the RNR delay expires
    logic             nak_valid;   // no PSN acknowledged since the last NAK rewind
    logic [PSN_W-1:0] nak_psn;
  } retry_t;

  localparam int CFG_FIELDS_W = 5 + 5 + 3 + 3 + 5 + 3 + CQN_W + 3;
  localparam int LIST_W = 2 * PSN_W + 2 * PTR_W + 1 + CNT_W;
  localparam int SPARE_W = ROW_W - CFG_FIELDS_W - LIST_W - $bits(
      entry_head_t
  ) - $bits(
      mode_t
  ) - $bits(
      retry_t
  );

  // The tail entry's fixed fields sit in the row, so extending a Read writes
  // the pool without reading it first.
  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    retry_t             retry;
    mode_t              mode;
    logic [CNT_W-1:0]   count;       // entries in the list
    entry_head_t        tail_entry;
    logic [PSN_W-1:0]   nxt;         // one past the newest tracked PSN
    logic [PSN_W-1:0]   una;         // oldest unacknowledged PSN
    logic [PTR_W-1:0]   tail;
    logic [PTR_W-1:0]   head;
    logic               empty;
    logic [4:0]         reads;       // Read requests in the list
    logic [4:0]         max_rd;
    logic [2:0]         rnr_retry;
    logic [2:0]         retry_cnt;
    logic [4:0]         timeout;
    logic [2:0]         pmtu;
    logic [CQN_W-1:0]   cqn;
    logic [2:0]         state;
  } qp_row_t;

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic                row_ce;
  logic                row_we;
  logic    [QPN_W-1:0] row_addr;
  qp_row_t             row_wdata;
  qp_row_t             row_rdata;

  logic                pool_ce;
  logic                pool_we;
  logic    [PTR_W-1:0] pool_addr;
  entry_t              pool_wdata;
  entry_t              pool_rdata;

  logic                link_ce;
  logic                link_we;
  logic    [PTR_W-1:0] link_addr;
  logic    [PTR_W-1:0] link_wdata;
  logic    [PTR_W-1:0] link_rdata;

  lyr_ram_1p #(
      .DEPTH(NUM_QP),
      .WIDTH(ROW_W)
  ) u_qp_table (
      .clk  (clk),
      .ce   (row_ce),
      .we   (row_we),
      .addr (row_addr),
      .wdata(row_wdata),
      .rdata(row_rdata)
  );

  lyr_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_pool (
      .clk  (clk),
      .ce   (pool_ce),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  lyr_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH(PTR_W)
  ) u_links (
      .clk  (clk),
      .ce   (link_ce),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  // ===========================================================================
  // Record engine state
  // ===========================================================================

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WRITE,
    ST_CHECK,
    ST_BOUND,
    ST_DECIDE,
    ST_WALK,
    ST_FINISH,
    ST_HEAD,
    ST_SEARCH,
    ST_CTX,
    ST_TRUNC,
    ST_APPLY,
    ST_RELEASE,
    ST_FLUSH
  } state_e;

  typedef enum logic [2:0] {
    JOB_APPEND,
    JOB_EXTEND,
    JOB_CONFIG,
    JOB_ACK,
    JOB_REC,
    JOB_FIRE,
    JOB_FLUSH,
    JOB_LIVE
  } job_e;

  // recovery kinds, one per held QP
  typedef enum logic [2:0] {
    REC_SEQ,
    REC_RNR,
    REC_FATAL,
    REC_RD_ERR,
    REC_TIMEOUT,
    REC_TO_ERROR,
    REC_TO_RESET,
    REC_IMPLIED
  } rec_kind_e;

  state_e                  state;
  job_e                    job;
  rec_kind_e               rec_kind;
  logic       [ QPN_W-1:0] row_key;
  qp_row_t                 row_update;
  qp_row_t                 row_finish;
  qp_row_t                 row_trunc;
  qp_row_t                 row_fired;
  logic                    list_was_empty;
  logic                    replay_on;
  logic                    clamp;
  logic                    clamped;
  logic                    window_hit;
  logic       [ PSN_W-1:0] walk_psn_plus;
  logic                    nak_window;
  logic                    rsp_beyond;
  logic                    ack_void;
  logic                    walk_implied;
  logic                    ack_implied;
  logic                    implied_set;
  logic                    implied_ack;
  logic                    seq_like;
  logic                    start_replay;
  logic                    replay_after;
  logic       [ PSN_W-1:0] horizon_new;
  logic       [ PSN_W-1:0] horizon_q;
  logic       [ PSN_W-1:0] rel_live;
  logic       [ PSN_W-1:0] rel_horizon;

  logic                    walk_drop;
  logic       [NUM_QP-1:0] known;
  logic                    known_q;
  qp_row_t                 row_q;
  logic       [ PSN_W-1:0] psn_plus;  // newest PSN of the record plus one
  logic       [ PSN_W-1:0] walk_psn;  // newest PSN the record acknowledges
  logic       [ PSN_W-1:0] rec_psn;
  logic       [       7:0] rec_syndrome;
  logic       [WIDX_W-1:0] rec_idx;
  flush_rec_t              flush_q;

  // free list, threaded through the link RAM
  logic       [ PTR_W-1:0] free_head;
  logic       [ CNT_W-1:0] free_len;
  logic       [ CNT_W-1:0] fresh;  // entries never handed out yet
  logic       [ PTR_W-1:0] alloc_next;
  logic       [ PTR_W-1:0] alloc_ptr;
  logic                    alloc_popped;
  logic                    entry_avail;

  // acknowledgement window, relative to the oldest unacknowledged PSN
  logic       [ PSN_W-1:0] rel_psn;
  logic       [ PSN_W-1:0] rel_psn_plus;
  logic       [ PSN_W-1:0] rel_span;
  logic       [ PSN_W-1:0] una_minus_one;
  logic                    live_cut;
  logic       [ PSN_W-1:0] horizon_gap;
  logic       [ PSN_W-1:0] live_next;
  logic                    read_request;
  logic       [       4:0] reads_issued;
  logic       [       4:0] reads_left;
  logic       [       4:0] read_limit;
  logic       [       4:0] read_limit_q;
  logic                    gate_after_issue;
  logic                    gate_after_walk;

  logic                    state_drop;
  logic                    rec_is_nak;
  logic                    rec_drop;
  logic                    nak_skip;
  logic                    walk_skip;
  logic                    decide_ack;
  logic                    decide_rec;
  logic                    fire_live;
  logic                    retry_out;
  logic                    rnr_out;
  logic                    move_error;
  logic                    move_reset;
  logic                    move_any;
  cause_t                  cause_new;
  logic       [ PSN_W-1:0] err_psn;

  // ===========================================================================
  // Input queues, record choice and hold
  // ===========================================================================

  logic                    queued;
  logic       [       1:0] block_count;
  logic                    ready_en;
  logic                    cfg_head_valid;
  rtx_cfg_t                cfg_head;
  logic                    cfg_pop;
  logic                    iss_head_valid;
  issue_rec_t              iss_head;
  logic                    iss_pop_late;
  logic                    ack_head_valid;
  ack_rec_t                ack_head;
  logic                    ack_pop;
  rd_err_t                 err_head;
  logic                    err_pop;
  tmr_fire_t               fire_head;
  logic                    fire_pop;
  logic                    tmr_fire_valid;
  tmr_fire_t               tmr_fire;
  logic                    tmr_fire_ready;
  logic                    pick;
  logic                    room;
  logic                    cmpl_room;
  logic                    take_cfg;
  logic                    take_append;
  logic                    take_extend;
  logic                    take_other;
  logic                    take_live;

  logic                    take_rec;
  logic                    take_fire;
  logic                    take_flush;
  logic                    take_ack;
  logic                    take_junk;
  logic       [ QPN_W-1:0] pick_qpn;
  job_e                    pick_job;
  logic                    rec_cfg;
  logic                    rec_err;
  logic                    rec_fire;
  logic                    rec_nak;
  logic                    hold_busy;
  logic                    hold_held;
  logic       [ QPN_W-1:0] hold_qpn;

  assign pick        = state == ST_IDLE && ready_en;
  assign entry_avail = free_len != '0 || fresh != CNT_W'(ENTRIES);

  always_comb begin
    pick_job = JOB_ACK;
    if (take_cfg) pick_job = JOB_CONFIG;
    else if (take_append) pick_job = JOB_APPEND;
    else if (take_extend) pick_job = JOB_EXTEND;
    else if (take_rec) pick_job = JOB_REC;
    else if (take_fire) pick_job = JOB_FIRE;
    else if (take_flush) pick_job = JOB_FLUSH;
    else if (take_live) pick_job = JOB_LIVE;
  end

  lyr_rtx_select #(
      .rtx_cfg_t  (rtx_cfg_t),
      .issue_rec_t(issue_rec_t),
      .ack_rec_t  (ack_rec_t),
      .rd_err_t   (rd_err_t),
      .tmr_fire_t (tmr_fire_t),
      .hold_req_t (hold_req_t),
      .ISS_DEPTH  (ISS_DEPTH),
      .ACK_DEPTH  (ACK_DEPTH),
      .CFG_DEPTH  (CFG_DEPTH)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready_en       (ready_en),
      .queued         (queued),
      .rtx_cfg_valid  (rtx_cfg_valid),
      .rtx_cfg        (rtx_cfg),
      .rtx_cfg_ready  (rtx_cfg_ready),
      .iss_valid      (iss_valid),
      .iss            (iss),
      .iss_ready      (iss_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .rd_err_valid   (rd_err_valid),
      .rd_err         (rd_err),
      .rd_err_ready   (rd_err_ready),
      .fire_valid     (tmr_fire_valid),
      .fire           (tmr_fire),
      .fire_ready     (tmr_fire_ready),
      .cfg_head_valid (cfg_head_valid),
      .cfg_head       (cfg_head),
      .cfg_pop        (cfg_pop),
      .iss_head_valid (iss_head_valid),
      .iss_head       (iss_head),
      .iss_pop_late   (iss_pop_late),
      .ack_head_valid (ack_head_valid),
      .ack_head       (ack_head),
      .ack_pop        (ack_pop),
      .err_head       (err_head),
      .err_pop        (err_pop),
      .fire_head      (fire_head),
      .fire_pop       (fire_pop),
      .pick           (pick),
      .entry_avail    (entry_avail),
      .room           (room),
      .cmpl_room      (cmpl_room),
      .flush_rec_valid(flush_rec_valid),
      .flush_rec_qpn  (flush_rec.qpn),
      .take_cfg       (take_cfg),
      .take_append    (take_append),
      .take_extend    (take_extend),
      .take_live      (take_live),
      .take_other     (take_other),
      .take_rec       (take_rec),
      .take_fire      (take_fire),
      .take_flush     (take_flush),
      .take_ack       (take_ack),
      .take_junk      (take_junk),
      .pick_qpn       (pick_qpn),
      .implied_set    (implied_set),
      .ack_implied    (ack_implied),
      .rec_cfg        (rec_cfg),
      .rec_err        (rec_err),
      .rec_fire       (rec_fire),
      .rec_nak        (rec_nak),
      .release_hold   (state == ST_RELEASE),
      .hold_valid     (hold_valid),
      .hold           (hold),
      .hold_busy      (hold_busy),
      .hold_held      (hold_held),
      .hold_qpn       (hold_qpn)
  );

  assign flush_rec_ready = take_flush;

  // ===========================================================================
  // Rewind, error and reset moves of the held QP
  // ===========================================================================

  logic                 ctx_rsp;
  logic                 search_done;
  logic                 apply_done;
  logic                 search_read;
  logic    [ PTR_W-1:0] search_addr;
  logic    [ PSN_W-1:0] cause_psn;
  qp_row_t              row_rewound;
  entry_t               head_entry;
  logic                 trunc_keep;
  logic                 trunc_reopen;
  logic                 chain_any;
  logic    [ PTR_W-1:0] chain_start;
  logic    [ CNT_W-1:0] chain_count;
  logic    [CRED_W-1:0] discard;
  logic    [ PSN_W-1:0] live_psn;
  logic    [WIDX_W-1:0] oldest_idx;

  lyr_rtx_recover #(
      .CFG        (CFG),
      .row_t      (qp_row_t),
      .entry_t    (entry_t),
      .qpc_req_t  (qpc_req_t),
      .qpc_rsp_t  (qpc_rsp_t),
      .wqe_flush_t(wqe_flush_t)
  ) u_recover (
      .clk          (clk),
      .rst_n        (rst_n),
      .step_head    (state == ST_HEAD),
      .step_search  (state == ST_SEARCH),
      .step_ctx     (state == ST_CTX),
      .step_trunc   (state == ST_TRUNC),
      .step_apply   (state == ST_APPLY),
      .move_error   (move_error),
      .move_reset   (move_reset),
      .replay_write (replay_after),
      .horizon_write(horizon_q),
      .row_key      (row_key),
      .row_q        (row_q),
      .ctx_rsp      (ctx_rsp),
      .search_done  (search_done),
      .apply_done   (apply_done),
      .pool_rdata   (pool_rdata),
      .link_rdata   (link_rdata),
      .cause_idx    (rec_idx),
      .search_read  (search_read),
      .search_addr  (search_addr),
      .cause_psn    (cause_psn),
      .row_rewound  (row_rewound),
      .head_entry   (head_entry),
      .keep         (trunc_keep),
      .chain_any    (chain_any),
      .chain_start  (chain_start),
      .chain_count  (chain_count),
      .discard      (discard),
      .live_psn     (live_psn),
      .oldest_idx   (oldest_idx),
      .qpc_req_valid(qpc_req_valid),
      .qpc_req      (qpc_req),
      .qpc_req_ready(qpc_req_ready),
      .qpc_rsp_valid(qpc_rsp_valid),
      .qpc_rsp      (qpc_rsp),
      .flush_valid  (flush_valid),
      .flush        (flush),
      .flush_ready  (flush_ready)
  );

  assign trunc_reopen = trunc_keep && head_entry.head.op == 2'(WQE_READ);

  // ===========================================================================
  // Walk of the acknowledged entries
  // ===========================================================================

  logic                         first_read;
  logic                         walk_can_start;
  logic                         walk_busy;
  logic                         walk_read;
  logic        [     PTR_W-1:0] walk_addr;
  logic                         retire_done;
  logic                         read_freed;
  logic                         retire;
  entry_head_t                  retire_entry;
  logic                         stop;
  logic                         implied;
  logic                         bad_rsp;
  logic        [     PSN_W-1:0] rel_una;
  logic        [     PSN_W-1:0] una_abs;
  logic                         retired_any;
  logic        [     CNT_W-1:0] retired_cnt;
  logic        [     PTR_W-1:0] chain_last;
  logic        [     PTR_W-1:0] new_head;
  logic                         new_empty;

  logic                         cmpl_push;
  cmpl_t                        cmpl_in;
  logic                         cmpl_in_ready;
  logic        [CMPL_CNT_W-1:0] cmpl_count;

  // a walk starts only with a completion slot free for its first entry
  assign first_read = state == ST_DECIDE && !walk_skip && walk_can_start;

  lyr_rtx_walk #(
      .CFG       (CFG),
      .entry_t   (entry_t),
      .head_t    (entry_head_t),
      .CMPL_DEPTH(CMPL_DEPTH)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (walk_busy),
      .can_start    (walk_can_start),
      .start        (first_read),
      .is_rsp       (ack_head.is_rd_rsp),
      .list_head    (row_q.head),
      .list_tail    (row_q.tail),
      .una          (row_q.una),
      .una_minus_one(una_minus_one),
      .psn_plus     (walk_psn_plus),
      .rel_psn      (rel_psn),
      .rel_psn_plus (rel_psn_plus),
      .read         (walk_read),
      .read_addr    (walk_addr),
      .pool_rdata   (pool_rdata),
      .link_rdata   (link_rdata),
      .cmpl_count   (cmpl_count),
      .retire       (retire),
      .retire_done  (retire_done),
      .retire_entry (retire_entry),
      .stop         (stop),
      .implied      (implied),
      .bad_rsp      (bad_rsp),
      .rel_una      (rel_una),
      .una_new      (una_abs),
      .retired_any  (retired_any),
      .retired_cnt  (retired_cnt),
      .read_freed   (read_freed),
      .chain_last   (chain_last),
      .new_head     (new_head),
      .new_empty    (new_empty)
  );

  // ===========================================================================
  // Memory ports
  // ===========================================================================

  logic fire_write;
  logic flush_hit;
  logic flush_match;

  always_comb begin
    row_ce     = 1'b0;
    row_we     = 1'b0;
    row_addr   = pick_qpn;
    row_wdata  = row_q;

    pool_ce    = 1'b0;
    pool_we    = 1'b0;
    pool_addr  = walk_addr;
    pool_wdata = '0;

    link_ce    = 1'b0;
    link_we    = 1'b0;
    link_addr  = walk_addr;
    link_wdata = free_head;

    // read the row, take an entry and write it
    if (take_append || take_extend || take_live || take_cfg || take_ack || take_rec || take_fire
        || take_flush) begin
      row_ce = 1'b1;
    end
    if (take_append || take_extend) begin
      link_ce   = free_len != '0;
      link_addr = free_head;
    end
    if (take_append) begin
      pool_ce                   = 1'b1;
      pool_we                   = 1'b1;
      pool_addr                 = alloc_next;
      pool_wdata.head.wqe_idx   = iss_head.wqe_idx;
      pool_wdata.head.slots     = iss_head.slots;
      pool_wdata.head.op        = iss_head.wqe_op;
      pool_wdata.head.first_psn = iss_head.first_psn;
      pool_wdata.last_psn       = iss_head.last_psn;
      pool_wdata.done           = iss_head.done;
    end

    // write the updated row
    if (state == ST_WRITE) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_update;
      if ((job == JOB_APPEND || job == JOB_EXTEND) && !list_was_empty) begin
        link_ce    = 1'b1;
        link_we    = 1'b1;
        link_addr  = row_rdata.tail;
        link_wdata = alloc_ptr;
      end
      if (job == JOB_EXTEND) begin
        pool_ce             = 1'b1;
        pool_we             = 1'b1;
        pool_addr           = alloc_ptr;
        pool_wdata.head     = row_rdata.tail_entry;
        pool_wdata.last_psn = iss_head.last_psn;
        pool_wdata.done     = iss_head.done;
      end
    end

    // end of an RNR wait
    if (fire_write) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_fired;
    end

    // a flush record consumes the error cause
    if (state == ST_FLUSH && flush_hit && flush_match) begin
      row_ce                          = 1'b1;
      row_we                          = 1'b1;
      row_addr                        = row_key;
      row_wdata                       = row_rdata;
      row_wdata.mode.fail.cause.valid = 1'b0;
    end

    // follow the list
    if (walk_read) begin
      pool_ce = 1'b1;
      link_ce = 1'b1;
    end
    if (search_read) begin
      pool_ce   = 1'b1;
      pool_addr = search_addr;
      link_ce   = 1'b1;
      link_addr = search_addr;
    end

    // head entry of a recovery
    if (state == ST_HEAD) begin
      pool_ce   = 1'b1;
      pool_addr = row_q.head;
      link_ce   = 1'b1;
      link_addr = row_q.head;
    end

    // truncate the list after the rewind point, or give all of it back
    if (state == ST_TRUNC) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_trunc;
      if (chain_any) begin
        link_ce    = 1'b1;
        link_we    = 1'b1;
        link_addr  = row_q.tail;
        link_wdata = free_head;
      end
      if (trunc_reopen) begin
        pool_ce             = 1'b1;
        pool_we             = 1'b1;
        pool_addr           = row_q.head;
        pool_wdata.head     = head_entry.head;
        pool_wdata.last_psn = row_q.una - 1'b1;
        pool_wdata.done     = 1'b0;
      end
    end

    // write back the head and splice the retired chain onto the free list
    if (state == ST_FINISH) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_finish;
      if (retired_any) begin
        link_ce    = 1'b1;
        link_we    = 1'b1;
        link_addr  = chain_last;
        link_wdata = free_head;
      end
    end
  end

  // ===========================================================================
  // Row updates
  // ===========================================================================

  assign alloc_next = (free_len != '0) ? free_head : PTR_W'(fresh);

  // During a replay a message's first record stands for its first packet
  // only, while the packets after it are still below the horizon and each
  // brings a replay record of its own.
  assign horizon_gap = row_rdata.mode.run.horizon - iss_head.first_psn;
  assign live_cut = iss_head.kind == ISS_MESSAGE && iss_head.wqe_op != 2'(WQE_READ)
      && row_rdata.mode.run.replay && horizon_gap != '0 && !horizon_gap[PSN_W-1];
  assign live_next = live_cut ? iss_head.first_psn + 1'b1 : psn_plus;

  // Read requests in the list, against the QP's limit (0 stands for 16)
  assign read_request = iss_head.wqe_op == 2'(WQE_READ);
  assign reads_issued = (list_was_empty ? '0 : row_rdata.reads) + 5'(read_request);
  assign reads_left = row_q.reads - 5'(read_freed);
  assign read_limit = (row_rdata.max_rd == '0) ? 5'd16 : row_rdata.max_rd;
  assign read_limit_q = (row_q.max_rd == '0) ? 5'd16 : row_q.max_rd;
  assign gate_after_issue = state == ST_WRITE && (job == JOB_APPEND || job == JOB_EXTEND)
      && read_request && reads_issued < read_limit;
  assign gate_after_walk = state == ST_FINISH && read_freed && reads_left < read_limit_q;
  assign list_was_empty = !known_q || row_rdata.empty;

  always_comb begin
    row_update = row_rdata;
    unique case (job)
      JOB_APPEND, JOB_EXTEND: begin
        if (list_was_empty) begin
          row_update.head = alloc_ptr;
          if (!known_q) row_update.una = iss_head.first_psn;
        end
        row_update.tail  = alloc_ptr;
        row_update.empty = 1'b0;
        row_update.count = list_was_empty ? CNT_W'(1) : row_rdata.count + 1'b1;
        row_update.nxt   = psn_plus;
        row_update.reads = reads_issued;
        if (row_rdata.state == QPS_RTS) row_update.mode.run.live = live_next;
        if (job == JOB_APPEND) begin
          row_update.tail_entry.wqe_idx   = iss_head.wqe_idx;
          row_update.tail_entry.slots     = iss_head.slots;
          row_update.tail_entry.op        = iss_head.wqe_op;
          row_update.tail_entry.first_psn = iss_head.first_psn;
        end
      end
      JOB_LIVE: if (row_rdata.state == QPS_RTS) row_update.mode.run.live = psn_plus;
      JOB_CONFIG: begin
        if (cfg_head.modify) begin
          row_update.state = cfg_head.state;
        end else begin
          if (list_was_empty) begin
            row_update       = '0;
            row_update.empty = 1'b1;
            row_update.una   = cfg_head.psn;
            row_update.nxt   = cfg_head.psn;
          end
          row_update.state            = cfg_head.state;
          row_update.cqn              = cfg_head.cqn;
          row_update.pmtu             = cfg_head.pmtu;
          row_update.timeout          = cfg_head.timeout;
          row_update.retry_cnt        = cfg_head.retry_cnt;
          row_update.rnr_retry        = cfg_head.rnr_retry;
          row_update.max_rd           = cfg_head.max_rd;
          row_update.retry.retry_left = cfg_head.retry_cnt;
          row_update.retry.rnr_left   = cfg_head.rnr_retry;
        end
      end
      default:  ;
    endcase
  end

  // new PSNs acknowledged by an ACK or Read response reload the retry counts
  always_comb begin
    row_finish     = row_q;
    row_finish.una = una_abs;
    if (retired_any) begin
      row_finish.head  = new_head;
      row_finish.empty = new_empty;
      row_finish.count = row_q.count - retired_cnt;
      row_finish.reads = reads_left;
    end
    if (job == JOB_ACK && rel_una != '0 && !walk_implied) begin
      row_finish.retry.retry_left = row_q.retry_cnt;
      row_finish.retry.rnr_left   = row_q.rnr_retry;
      row_finish.retry.nak_valid  = 1'b0;
      if (ack_head.is_rd_rsp) row_finish.mode.run.ignore = 1'b0;
    end
    if (replay_on && rel_una >= rel_horizon) begin
      row_finish.mode.run.replay = 1'b0;
      row_finish.mode.run.ignore = 1'b0;
    end
  end

  always_comb begin
    row_fired                = row_q;
    row_fired.retry.rnr_wait = 1'b0;
  end

  // recovery outcome, from the row after the walk of a NAK
  assign seq_like = rec_kind == REC_SEQ || rec_kind == REC_TIMEOUT || rec_kind == REC_IMPLIED;
  assign retry_out = seq_like && row_q.retry.retry_left == '0;

  // A timeout or an implied sequence error starts a replay, and a rewind
  // during a replay moves its horizon on to the live PSN if that is further.
  assign start_replay = rec_kind == REC_TIMEOUT || rec_kind == REC_IMPLIED;
  assign replay_after = start_replay || replay_on;
  assign horizon_new = replay_on && live_psn - row_q.una <= row_q.mode.run.horizon - row_q.una
      ? row_q.mode.run.horizon : live_psn;
  assign rnr_out = rec_kind == REC_RNR && row_q.retry.rnr_left == '0;
  assign move_error = job == JOB_REC && (rec_kind == REC_FATAL || rec_kind == REC_RD_ERR
      || rec_kind == REC_TO_ERROR || retry_out || rnr_out);
  assign move_reset = job == JOB_REC && rec_kind == REC_TO_RESET;
  assign move_any = move_error || move_reset;

  always_comb begin
    cause_new          = '0;
    cause_new.valid    = rec_kind != REC_TO_ERROR;
    cause_new.wqe_idx  = (rec_kind == REC_RD_ERR) ? rec_idx : oldest_idx;
    cause_new.syndrome = rec_is_nak ? rec_syndrome : '0;
    err_psn            = row_q.una;
    unique case (rec_kind)
      REC_FATAL: begin
        cause_new.status = 3'(CST_REMOTE_INVALID);
        if (rec_syndrome[4:0] == 5'd2) cause_new.status = 3'(CST_REMOTE_ACCESS);
        if (rec_syndrome[4:0] == 5'd3) cause_new.status = 3'(CST_REMOTE_OP);
        err_psn = rec_psn;
      end
      REC_RNR: begin
        cause_new.status = 3'(CST_RNR_EXCEEDED);
        err_psn          = rec_psn;
      end
      REC_RD_ERR: begin
        cause_new.status = 3'(CST_LOCAL_ACCESS);
        err_psn          = cause_psn;
      end
      default: cause_new.status = 3'(CST_RETRY_EXCEEDED);
    endcase
  end

  always_comb begin
    row_trunc                  = row_rewound;
    row_trunc.reads            = '0;
    row_trunc.mode.run.live    = row_q.una;
    row_trunc.mode.run.replay  = replay_after;
    row_trunc.mode.run.horizon = replay_after ? horizon_new : row_q.mode.run.horizon;
    if (move_any) begin
      row_trunc       = row_q;
      row_trunc.empty = 1'b1;
      row_trunc.count = '0;
      row_trunc.una   = live_psn;
      row_trunc.nxt   = live_psn;
      row_trunc.state = move_reset ? QPS_RESET : QPS_ERROR;
      row_trunc.mode  = '0;
      if (!move_reset) row_trunc.mode.fail.cause = cause_new;
      row_trunc.reads           = '0;
      row_trunc.retry.rnr_wait  = 1'b0;
      row_trunc.retry.nak_valid = 1'b0;
    end else if (rec_kind == REC_RNR) begin
      row_trunc.retry.rnr_wait = 1'b1;
      if (row_q.retry.rnr_left != RNR_UNLIMITED) begin
        row_trunc.retry.rnr_left = row_q.retry.rnr_left - 1'b1;
      end
    end else begin
      row_trunc.retry.retry_left = row_q.retry.retry_left - 1'b1;
      if (start_replay) row_trunc.mode.run.ignore = 1'b1;
      if (rec_kind == REC_SEQ) begin
        row_trunc.retry.nak_valid = 1'b1;
        row_trunc.retry.nak_psn   = rec_psn;
      end
    end
  end

  // ===========================================================================
  // Engine sequencing
  // ===========================================================================

  assign state_drop = !known_q || row_q.state != QPS_RTS;

  // During a replay the window reaches at least to the horizon, and nothing at
  // or past the live PSN is acknowledged. A Read response there is dropped, and
  // an ACK or NAK is cut back to it in the bound step.
  assign replay_on  = row_q.state == QPS_RTS && row_q.mode.run.replay;
  assign walk_drop  = state_drop || !window_hit || rsp_beyond;
  assign ack_void   = !walk_drop && (row_q.empty || rel_psn_plus == '0);
  assign decide_ack = state == ST_DECIDE && job == JOB_ACK;
  assign decide_rec = state == ST_DECIDE && job == JOB_REC;
  assign fire_live  = known_q && row_q.state == QPS_RTS && row_q.retry.rnr_wait;
  assign fire_write = state == ST_DECIDE && job == JOB_FIRE && fire_live;

  // A NAK at p acknowledges the PSNs before p, so its walk runs to p - 1. A
  // sequence NAK at the PSN of the last sequence NAK rewind, with nothing
  // acknowledged since, is a copy.
  assign rec_is_nak = rec_kind == REC_SEQ || rec_kind == REC_RNR || rec_kind == REC_FATAL;
  assign nak_skip   = rel_psn_plus == '0;

  always_comb begin
    unique case (rec_kind)
      REC_SEQ: begin
        rec_drop = state_drop || row_q.empty || !nak_window || row_q.retry.rnr_wait
            || row_q.retry.nak_valid && row_q.retry.nak_psn == rec_psn;
      end
      REC_RNR, REC_FATAL:
      rec_drop = state_drop || row_q.empty || !nak_window || row_q.retry.rnr_wait;
      REC_IMPLIED:
      rec_drop = state_drop || row_q.empty || row_q.mode.run.ignore || row_q.retry.rnr_wait;
      REC_RD_ERR: rec_drop = state_drop;
      REC_TIMEOUT: rec_drop = state_drop || row_q.empty || row_q.retry.rnr_wait;
      REC_TO_ERROR: rec_drop = !known_q || row_q.state == QPS_ERROR;
      default: rec_drop = !known_q;
    endcase
  end
  assign walk_skip = (job == JOB_REC) ? rec_drop || !rec_is_nak || nak_skip : walk_drop || ack_void;
  assign iss_pop_late = state == ST_WRITE && (job == JOB_APPEND || job == JOB_EXTEND || job == JOB_LIVE);
  assign cfg_pop = state == ST_WRITE && job == JOB_CONFIG || state == ST_RELEASE && rec_cfg;
  assign ack_pop = take_junk || state == ST_RELEASE && rec_nak
      || job == JOB_ACK && (state == ST_DECIDE && walk_skip || state == ST_FINISH && !implied_set);

  // An ACK or Read response that passes a missing Read response is an implied
  // sequence error. It stays queued, to act again once its QP is held.
  assign implied_set = state == ST_FINISH && job == JOB_ACK && walk_implied
      && !row_finish.mode.run.ignore;
  assign err_pop = state == ST_RELEASE && rec_err;
  assign fire_pop = state == ST_DECIDE && job == JOB_FIRE || state == ST_RELEASE && rec_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      job     <= JOB_APPEND;
      row_key <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (take_ack || take_rec || take_fire) state <= ST_CHECK;
          else if (take_append || take_extend || take_cfg || take_live) state <= ST_WRITE;
          else if (take_flush) state <= ST_FLUSH;
        end
        ST_WRITE:   state <= ST_IDLE;
        ST_FLUSH:   state <= ST_IDLE;
        ST_CHECK:   state <= ST_BOUND;
        ST_BOUND:   state <= ST_DECIDE;
        ST_DECIDE: begin
          if (job == JOB_FIRE) state <= ST_IDLE;
          else if (job == JOB_ACK && walk_skip) state <= ST_IDLE;
          else if (job == JOB_REC && rec_drop) state <= ST_RELEASE;
          else if (job == JOB_REC && walk_skip) state <= ST_HEAD;
          else if (first_read) state <= ST_WALK;
        end
        ST_WALK:    if (stop) state <= ST_FINISH;
        ST_FINISH: begin
          if (job != JOB_REC) state <= ST_IDLE;
          else if (rec_is_nak && walk_implied && row_finish.mode.run.ignore) state <= ST_RELEASE;
          else state <= ST_HEAD;
        end
        ST_HEAD:    state <= (rec_kind == REC_RD_ERR) ? ST_SEARCH : ST_CTX;
        ST_SEARCH:  if (search_done) state <= ST_CTX;
        ST_CTX:     if (ctx_rsp) state <= ST_TRUNC;
        ST_TRUNC:   state <= ST_APPLY;
        ST_APPLY:   if (apply_done && block_count == '0) state <= ST_RELEASE;
        ST_RELEASE: state <= ST_IDLE;
        default:    state <= ST_IDLE;
      endcase
      if (pick) begin
        job     <= pick_job;
        row_key <= pick_qpn;
      end
    end
  end

  // record fields taken at selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q      <= 1'b0;
      psn_plus     <= '0;
      walk_psn     <= '0;
      alloc_ptr    <= '0;
      alloc_popped <= 1'b0;
      rec_kind     <= REC_SEQ;
      rec_psn      <= '0;
      rec_syndrome <= '0;
      rec_idx      <= '0;
      implied_ack  <= 1'b0;
      flush_q      <= '0;
    end else begin
      if (state == ST_FINISH && job == JOB_REC && rec_is_nak && walk_implied) begin
        rec_kind <= REC_IMPLIED;
      end
      if (pick) begin
        known_q <= known[pick_qpn];
        psn_plus <= take_rec ? ack_head.psn
          : ((take_append || take_extend || take_live) ? iss_head.last_psn : ack_head.psn) + 1'b1;
        walk_psn <= take_rec ? ack_head.psn - 1'b1 : ack_head.psn;
        alloc_ptr <= alloc_next;
        alloc_popped <= (take_append || take_extend) && free_len != '0;
        if (take_rec) begin
          rec_psn      <= ack_head.psn;
          rec_syndrome <= ack_head.syndrome;
          rec_idx      <= err_head.wqe_idx;
          implied_ack  <= ack_implied;
          if (rec_cfg) rec_kind <= (cfg_head.state == QPS_ERROR) ? REC_TO_ERROR : REC_TO_RESET;
          else if (rec_err) rec_kind <= REC_RD_ERR;
          else if (rec_fire) rec_kind <= REC_TIMEOUT;
          else if (ack_implied) rec_kind <= REC_IMPLIED;
          else if (ack_head.syndrome[7:5] == 3'b001) rec_kind <= REC_RNR;
          else if (ack_head.syndrome[4:0] == 5'd0) rec_kind <= REC_SEQ;
          else rec_kind <= REC_FATAL;
        end
        if (take_flush) flush_q <= flush_rec;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (state == ST_WRITE && job == JOB_CONFIG && !cfg_head.modify) begin
      known[row_key] <= 1'b1;
    end
  end

  // row and window of the record under way
  always_ff @(posedge clk) begin
    if (state == ST_FINISH) row_q <= row_finish;
    if (state == ST_CHECK) begin
      row_q         <= row_rdata;
      rel_psn       <= walk_psn - row_rdata.una;
      rel_psn_plus  <= psn_plus - row_rdata.una;
      rel_span      <= row_rdata.nxt - row_rdata.una;
      rel_live      <= row_rdata.mode.run.live - row_rdata.una;
      rel_horizon   <= row_rdata.mode.run.horizon - row_rdata.una;
      una_minus_one <= row_rdata.una - 1'b1;
    end
    if (state == ST_BOUND && clamp) begin
      rel_psn      <= rel_live - 1'b1;
      rel_psn_plus <= rel_live;
    end
  end

  // bound step: window and live PSN, taken before the record acts
  assign clamp = replay_on && rel_psn_plus > rel_live && !ack_head.is_rd_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_hit <= 1'b0;
      nak_window <= 1'b0;
      rsp_beyond <= 1'b0;
      clamped    <= 1'b0;
    end else if (state == ST_BOUND) begin
      window_hit <= rel_psn < rel_span || replay_on && rel_psn < rel_horizon;
      nak_window <= rel_psn_plus < rel_span || replay_on && rel_psn_plus < rel_horizon;
      rsp_beyond <= replay_on && rel_psn_plus > rel_live && ack_head.is_rd_rsp;
      clamped    <= clamp;
    end
  end

  assign walk_psn_plus = clamped ? row_q.mode.run.live : psn_plus;

  always_ff @(posedge clk) begin
    if (state == ST_TRUNC) horizon_q <= horizon_new;
  end

  // implied sequence error seen by the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_implied <= 1'b0;
    else if (first_read) walk_implied <= 1'b0;
    else if (implied) walk_implied <= 1'b1;
  end

  // free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= '0;
      free_len  <= '0;
      fresh     <= '0;
    end else begin
      if (take_append || take_extend) begin
        if (free_len != '0) free_len <= free_len - 1'b1;
        else fresh <= fresh + 1'b1;
      end
      if (state == ST_WRITE && alloc_popped) free_head <= link_rdata;
      if (state == ST_FINISH && retired_any) begin
        free_head <= row_q.head;
        free_len  <= free_len + retired_cnt;
      end
      if (state == ST_TRUNC && chain_any) begin
        free_head <= chain_start;
        free_len  <= free_len + chain_count;
      end
    end
  end

  // ===========================================================================
  // Completions and credits
  // ===========================================================================

  // A flush record completes its WQE only for a QP in error, with the cause
  // status for the cause WQE and FLUSHED for every other one.
  assign flush_hit = known_q && row_rdata.state == QPS_ERROR;
  assign flush_match = row_rdata.mode.fail.cause.valid
      && row_rdata.mode.fail.cause.wqe_idx == flush_q.wqe_idx;
  assign cmpl_push = retire && retire_done || state == ST_FLUSH && flush_hit;
  assign cmpl_room = cmpl_count < CMPL_CNT_W'(CMPL_DEPTH);

  always_comb begin
    cmpl_in          = '0;
    cmpl_in.qpn      = row_key;
    cmpl_in.cqn      = row_q.cqn;
    cmpl_in.wqe_idx  = retire_entry.wqe_idx;
    cmpl_in.opcode   = 8'(retire_entry.op);
    cmpl_in.status   = 8'(CST_SUCCESS);
    cmpl_in.syndrome = '0;
    if (state == ST_FLUSH) begin
      cmpl_in.cqn      = row_rdata.cqn;
      cmpl_in.wqe_idx  = flush_q.wqe_idx;
      cmpl_in.opcode   = 8'(flush_q.wqe_op);
      cmpl_in.status   = flush_match ? 8'(row_rdata.mode.fail.cause.status) : 8'(CST_FLUSHED);
      cmpl_in.syndrome = flush_match ? row_rdata.mode.fail.cause.syndrome : '0;
    end
  end

  lyr_fifo #(
      .T    (cmpl_t),
      .DEPTH(CMPL_DEPTH)
  ) u_cmpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmpl_push),
      .in_data  (cmpl_in),
      .in_ready (cmpl_in_ready),
      .out_valid(cmpl_valid),
      .out_data (cmpl),
      .out_ready(cmpl_ready),
      .count    (cmpl_count)
  );

  // Credits go back only once the retired entries are on the free list, so a
  // new issue record always finds an entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_ret_valid <= 1'b0;
      credit_ret       <= '0;
    end else begin
      credit_ret_valid <= state == ST_FINISH && rel_una != '0 || state == ST_TRUNC && discard != '0;
      credit_ret <= (state == ST_TRUNC) ? discard : CRED_W'(rel_una);
    end
  end

  // ===========================================================================
  // Timer commands
  // ===========================================================================

  // The ACK timer runs while the list holds entries. An RNR wait owns the
  // QP's deadline, so nothing else arms or disarms it meanwhile.

  logic           tmr_push;
  tmr_cmd_t       tmr_push_cmd;
  logic           tmr_in_ready;
  logic           tmr_cmd_valid;
  tmr_cmd_t       tmr_cmd;
  logic           tmr_cmd_ready;
  logic           tmr_active;
  logic     [1:0] tmr_count_unused;

  always_comb begin
    tmr_push          = 1'b0;
    tmr_push_cmd      = '0;
    tmr_push_cmd.qpn  = row_key;
    tmr_push_cmd.op   = TMR_ACK;
    tmr_push_cmd.code = row_q.timeout;
    if (state == ST_WRITE && (job == JOB_APPEND || job == JOB_EXTEND)) begin
      tmr_push          = list_was_empty && known_q && !row_rdata.retry.rnr_wait;
      tmr_push_cmd.code = row_rdata.timeout;
    end
    if (state == ST_FINISH && job == JOB_ACK) begin
      tmr_push = rel_una != '0 && !row_q.retry.rnr_wait;
      if (row_finish.empty) tmr_push_cmd.op = TMR_DISARM;
    end
    if (fire_write) tmr_push = !row_q.empty;
    if (state == ST_TRUNC) begin
      tmr_push = 1'b1;
      if (move_any || !trunc_keep) tmr_push_cmd.op = TMR_DISARM;
      if (!move_any && rec_kind == REC_RNR) begin
        tmr_push_cmd.op   = TMR_RNR;
        tmr_push_cmd.code = rec_syndrome[4:0];
      end
    end
    if (tmr_push_cmd.op == TMR_DISARM) tmr_push_cmd.code = '0;
  end

  lyr_fifo #(
      .T    (tmr_cmd_t),
      .DEPTH(TMR_DEPTH)
  ) u_tmr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tmr_push),
      .in_data  (tmr_push_cmd),
      .in_ready (tmr_in_ready),
      .out_valid(tmr_cmd_valid),
      .out_data (tmr_cmd),
      .out_ready(tmr_cmd_ready),
      .count    (tmr_count_unused)
  );

  lyr_rtx_timer #(
      .CFG       (CFG),
      .tmr_cmd_t (tmr_cmd_t),
      .tmr_fire_t(tmr_fire_t)
  ) u_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (tmr_active),
      .prescale  (glb_cfg.prescale),
      .cmd_valid (tmr_cmd_valid),
      .cmd       (tmr_cmd),
      .cmd_ready (tmr_cmd_ready),
      .fire_valid(tmr_fire_valid),
      .fire      (tmr_fire),
      .fire_ready(tmr_fire_ready)
  );

  // ===========================================================================
  // Scheduler blocking
  // ===========================================================================

  // Up to two updates per record leave one per cycle. The Read gate update
  // goes first, so that a scheduler which does not yet tell the two apart
  // still ends with the QP blocked.

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic             set;
    logic             read;
  } block_msg_t;

  logic       block_load;
  logic       config_unblock;
  logic       block_two;
  block_msg_t block_first;
  block_msg_t block_second;
  block_msg_t block_head;
  block_msg_t block_next;

  // A context WRITE lifts the block of a QP left in error or in an RNR wait.
  assign config_unblock = state == ST_WRITE && job == JOB_CONFIG && !cfg_head.modify
      && list_was_empty && known_q
      && (row_rdata.state == QPS_ERROR || row_rdata.retry.rnr_wait);

  always_comb begin
    block_load       = 1'b0;
    block_two        = 1'b0;
    block_first      = '0;
    block_first.qpn  = row_key;
    block_first.read = 1'b1;
    block_second     = '0;
    block_second.qpn = row_key;
    if (config_unblock) begin
      block_load = 1'b1;
      block_two  = 1'b1;
    end
    if (state == ST_TRUNC && move_any) begin
      block_load       = 1'b1;
      block_two        = 1'b1;
      block_second.set = move_error;
    end
    if (state == ST_TRUNC && !move_any) begin
      block_load       = 1'b1;
      block_two        = rec_kind == REC_RNR;
      block_second.set = 1'b1;
    end
    if (gate_after_issue || gate_after_walk) block_load = 1'b1;
    if (fire_write) begin
      block_load       = 1'b1;
      block_first.read = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
      block_head  <= '0;
      block_next  <= '0;
    end else if (block_load) begin
      block_count <= block_two ? 2'd2 : 2'd1;
      block_head  <= block_first;
      block_next  <= block_second;
    end else if (block_count != '0) begin
      block_count <= block_count - 1'b1;
      block_head  <= block_next;
    end
  end

  assign block_valid = block_count != '0;
  assign block_qpn   = block_head.qpn;
  assign block_set   = block_head.set;
  assign block_read  = block_head.read;
  assign room        = block_count == '0 && tmr_in_ready;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic rec_taken;
  logic nak_code_access;
  logic nak_code_op;

  assign rec_taken = decide_rec && !rec_drop;
  assign nak_code_access = rec_syndrome[4:0] == 5'd2;
  assign nak_code_op = rec_syndrome[4:0] == 5'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ev <= '0;
    end else begin
      stat_ev <= '0;
      stat_ev.nak_seq <= rec_taken && rec_kind == REC_SEQ
          || state == ST_TRUNC && rec_kind == REC_IMPLIED && implied_ack;
      stat_ev.nak_rnr <= rec_taken && rec_kind == REC_RNR;
      stat_ev.nak_invalid_req   <= rec_taken && rec_kind == REC_FATAL && !nak_code_access
          && !nak_code_op;
      stat_ev.nak_remote_access <= rec_taken && rec_kind == REC_FATAL && nak_code_access;
      stat_ev.nak_remote_op <= rec_taken && rec_kind == REC_FATAL && nak_code_op;
      stat_ev.timeout <= rec_taken && rec_kind == REC_TIMEOUT;
      stat_ev.drop_state        <= (decide_ack && walk_drop || decide_rec && rec_drop && rec_is_nak)
          && state_drop;
      stat_ev.drop_window       <= (decide_ack && walk_drop || decide_rec && rec_drop && rec_is_nak)
          && !state_drop || bad_rsp;
      if (state == ST_TRUNC) begin
        stat_ev.retx      <= move_any ? '0 : discard;
        stat_ev.rnr_wait  <= !move_any && rec_kind == REC_RNR;
        stat_ev.err_valid <= move_error && cause_new.valid;
        stat_ev.err_qpn   <= row_key;
        stat_ev.err_cause <= cmpl_status_e'(8'(cause_new.status));
        stat_ev.err_psn   <= err_psn;
      end
    end
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  localparam int EVENT_W = 32;

  logic [EVENT_W-1:0] cnt_drop;
  logic [EVENT_W-1:0] cnt_nak;
  logic [EVENT_W-1:0] cnt_implied;
  logic [EVENT_W-1:0] cnt_rd_err;
  logic [EVENT_W-1:0] cnt_hold_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_drop     <= '0;
      cnt_nak      <= '0;
      cnt_implied  <= '0;
      cnt_rd_err   <= '0;
      cnt_hold_ack <= '0;
    end else begin
      if (decide_ack && walk_drop || bad_rsp || decide_rec && rec_drop && rec_is_nak) begin
        cnt_drop <= cnt_drop + 1'b1;
      end
      if (take_junk || rec_taken && rec_is_nak) cnt_nak <= cnt_nak + 1'b1;
      if (implied && job == JOB_ACK) cnt_implied <= cnt_implied + 1'b1;
      if (rd_err_valid && rd_err_ready) cnt_rd_err <= cnt_rd_err + 1'b1;
      if (take_other) cnt_hold_ack <= cnt_hold_ack + 1'b1;
    end
  end

  // ===========================================================================
  // Activity
  // ===========================================================================

  assign active = state != ST_IDLE || queued || cmpl_valid || credit_ret_valid || walk_busy
      || hold_valid || stat_ev != '0 || hold_busy || tmr_cmd_valid || tmr_active
      || block_count != '0;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_head_valid, ack_head_valid, ack_head.bth_opcode, retire_entry.slots, retire_entry.first_psn,
      cmpl_in_ready, hold_held, hold_qpn, head_entry.done, head_entry.last_psn,
      head_entry.head.first_psn, head_entry.head.slots, cfg_head.qpn, iss_head.qpn,
      ack_head.qpn, err_head.qpn, fire_head, flush_q.slots, flush_q.qpn, row_q.max_rd,
      glb_cfg.enable, glb_cfg.src_mac, glb_cfg.ttl};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh <= CNT_W'(ENTRIES) && free_len <= fresh)
  else $error("lyr_rtx: free list count out of range");

  a_entry_for_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pick && room && iss_head_valid && iss_head.kind == ISS_MESSAGE && !entry_avail
          && !take_cfg))
  else $error("lyr_rtx: no tracking entry for an issue record");

  a_append_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WRITE && job == JOB_APPEND && known_q |-> iss_head.first_psn == row_rdata.nxt)
  else
    $error(
        "lyr_rtx: message of QP %0d starts at PSN %0h, expected %0h",
        row_key,
        iss_head.first_psn,
        row_rdata.nxt
    );

  a_extend_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WRITE && job == JOB_EXTEND |-> known_q && row_rdata.tail_entry.op == 2'(WQE_READ)
          && row_rdata.tail_entry.wqe_idx == iss_head.wqe_idx && iss_head.first_psn == row_rdata.nxt)
  else $error("lyr_rtx: Read extension of QP %0d without an open Read", row_key);

  a_known_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WRITE && job == JOB_APPEND |-> known_q && row_rdata.state != QPS_ERROR)
  else $error("lyr_rtx: issue record for QP %0d, unconfigured or in error", row_key);

  a_cmpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |-> cmpl_in_ready)
  else $error("lyr_rtx: completion queue overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_FINISH |-> rel_una <= PSN_W'(CFG.psn_credits))
  else $error("lyr_rtx: one acknowledgement returns %0d credits", rel_una);

  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid && !cmpl_ready |=> cmpl_valid)
  else $error("lyr_rtx: completion withdrawn");

  a_recovery_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_TRUNC || state == ST_APPLY |-> hold_held && hold_qpn == row_key)
  else $error("lyr_rtx: recovery of QP %0d without its hold", row_key);

  logic row_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_fresh <= 1'b0;
    else row_fresh <= row_ce && !row_we;
  end

  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WRITE || state == ST_CHECK || state == ST_FLUSH |-> row_fresh)
  else $error("lyr_rtx: QP %0d row used without a read", row_key);

  a_tmr_room :
  assert property (@(posedge clk) disable iff (!rst_n) tmr_push |-> tmr_in_ready)
  else $error("lyr_rtx: timer command queue overflow");

  a_block_room :
  assert property (@(posedge clk) disable iff (!rst_n) block_load |-> block_count == '0)
  else $error("lyr_rtx: scheduler update lost");
`endif

endmodule
