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
  localparam int EVENT_W = 32;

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

  localparam int CFG_FIELDS_W = 3 + 3 + 5 + 3 + CQN_W + 3;
  localparam int LIST_W = 2 * PSN_W + 2 * PTR_W + 1 + CNT_W;
  localparam int SPARE_W = ROW_W - CFG_FIELDS_W - LIST_W - $bits(entry_head_t);

  // The tail entry's fixed fields sit in the row, so extending a Read writes
  // the pool without reading it first.
  typedef struct packed {
    logic [SPARE_W-1:0] spare;
    logic [CNT_W-1:0]   count;       // entries in the list
    entry_head_t        tail_entry;
    logic [PSN_W-1:0]   nxt;         // one past the newest tracked PSN
    logic [PSN_W-1:0]   una;         // oldest unacknowledged PSN
    logic [PTR_W-1:0]   tail;
    logic [PTR_W-1:0]   head;
    logic               empty;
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
    ST_DECIDE,
    ST_WALK,
    ST_FINISH,
    ST_HEAD,
    ST_CTX,
    ST_REWIND,
    ST_APPLY,
    ST_RELEASE
  } state_e;

  typedef enum logic [2:0] {
    JOB_APPEND,
    JOB_EXTEND,
    JOB_CONFIG,
    JOB_ACK,
    JOB_NAK
  } job_e;

  state_e                   state;
  job_e                     job;
  logic       [  QPN_W-1:0] row_key;
  qp_row_t                  row_update;
  qp_row_t                  row_finish;
  logic                     list_was_empty;
  logic                     walk_drop;
  logic                     window_hit;
  logic       [ NUM_QP-1:0] known;
  logic                     known_q;
  qp_row_t                  row_q;
  logic       [  PSN_W-1:0] psn_plus;  // newest PSN of the record plus one
  logic       [  PSN_W-1:0] walk_psn;  // newest PSN the record acknowledges

  // free list, threaded through the link RAM
  logic       [  PTR_W-1:0] free_head;
  logic       [  CNT_W-1:0] free_len;
  logic       [  CNT_W-1:0] fresh;  // entries never handed out yet
  logic       [  PTR_W-1:0] alloc_next;
  logic       [  PTR_W-1:0] alloc_ptr;
  logic                     alloc_popped;
  logic                     entry_avail;

  // acknowledgement window, relative to the oldest unacknowledged PSN
  logic       [  PSN_W-1:0] rel_psn;
  logic       [  PSN_W-1:0] rel_psn_plus;
  logic       [  PSN_W-1:0] rel_span;
  logic       [  PSN_W-1:0] una_minus_one;

  // events, counted until the recovery step gives them actions
  logic       [EVENT_W-1:0] cnt_drop;
  logic       [EVENT_W-1:0] cnt_nak;
  logic       [EVENT_W-1:0] cnt_implied;
  logic       [EVENT_W-1:0] cnt_rd_err;
  logic       [EVENT_W-1:0] cnt_hold_ack;

  logic                     state_drop;
  logic                     nak_drop;
  logic                     nak_skip;
  logic                     walk_skip;
  logic                     decide_nak;

  // ===========================================================================
  // Input queues, record choice and hold
  // ===========================================================================

  logic                     ready_en;
  logic                     cfg_head_valid;
  rtx_cfg_t                 cfg_head;
  logic                     cfg_pop;
  logic                     iss_head_valid;
  issue_rec_t               iss_head;
  logic                     iss_pop_late;
  logic                     ack_head_valid;
  ack_rec_t                 ack_head;
  logic                     ack_pop;
  logic                     pick;
  logic                     is_nak_unused;
  logic                     take_cfg;
  logic                     take_iss;
  logic                     take_append;
  logic                     take_extend;
  logic                     take_other;
  logic                     take_ack;
  logic                     take_nak;
  logic                     take_seq;
  logic       [  QPN_W-1:0] pick_qpn;
  job_e                     pick_job;
  logic                     hold_busy;
  logic                     hold_held;
  logic       [  QPN_W-1:0] hold_qpn;

  assign pick = state == ST_IDLE;

  always_comb begin
    pick_job = JOB_ACK;
    if (take_cfg) pick_job = JOB_CONFIG;
    else if (take_append) pick_job = JOB_APPEND;
    else if (take_extend) pick_job = JOB_EXTEND;
    else if (take_seq) pick_job = JOB_NAK;
  end
  assign entry_avail  = free_len != '0 || fresh != CNT_W'(ENTRIES);
  assign rd_err_ready = ready_en;

  lyr_rtx_select #(
      .rtx_cfg_t  (rtx_cfg_t),
      .issue_rec_t(issue_rec_t),
      .ack_rec_t  (ack_rec_t),
      .hold_req_t (hold_req_t),
      .ISS_DEPTH  (ISS_DEPTH),
      .ACK_DEPTH  (ACK_DEPTH),
      .CFG_DEPTH  (CFG_DEPTH)
  ) u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_en      (ready_en),
      .rtx_cfg_valid (rtx_cfg_valid),
      .rtx_cfg       (rtx_cfg),
      .rtx_cfg_ready (rtx_cfg_ready),
      .iss_valid     (iss_valid),
      .iss           (iss),
      .iss_ready     (iss_ready),
      .ack_valid     (ack_valid),
      .ack           (ack),
      .ack_ready     (ack_ready),
      .cfg_head_valid(cfg_head_valid),
      .cfg_head      (cfg_head),
      .cfg_pop       (cfg_pop),
      .iss_head_valid(iss_head_valid),
      .iss_head      (iss_head),
      .iss_pop_late  (iss_pop_late),
      .ack_head_valid(ack_head_valid),
      .ack_head      (ack_head),
      .ack_pop       (ack_pop),
      .pick          (pick),
      .entry_avail   (entry_avail),
      .is_nak        (is_nak_unused),
      .take_cfg      (take_cfg),
      .take_iss      (take_iss),
      .take_append   (take_append),
      .take_extend   (take_extend),
      .take_other    (take_other),
      .take_ack      (take_ack),
      .take_nak      (take_nak),
      .take_seq      (take_seq),
      .pick_qpn      (pick_qpn),
      .release_hold  (state == ST_RELEASE),
      .hold_valid    (hold_valid),
      .hold          (hold),
      .hold_busy     (hold_busy),
      .hold_held     (hold_held),
      .hold_qpn      (hold_qpn)
  );

  // ===========================================================================
  // Rewind of the held QP
  // ===========================================================================

  logic                 ctx_rsp;
  logic                 apply_done;
  qp_row_t              row_rewound;
  entry_t               head_entry;
  logic                 rewind_keep_unused;
  logic                 rewind_reopen;
  logic                 rewind_chain_any;
  logic    [ PTR_W-1:0] rewind_chain_start;
  logic    [ CNT_W-1:0] rewind_chain_count;
  logic    [CRED_W-1:0] rewind_discard;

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
      .step_ctx     (state == ST_CTX),
      .step_rewind  (state == ST_REWIND),
      .step_apply   (state == ST_APPLY),
      .row_key      (row_key),
      .row_q        (row_q),
      .ctx_rsp      (ctx_rsp),
      .apply_done   (apply_done),
      .pool_rdata   (pool_rdata),
      .link_rdata   (link_rdata),
      .row_rewound  (row_rewound),
      .head_entry   (head_entry),
      .keep         (rewind_keep_unused),
      .reopen       (rewind_reopen),
      .chain_any    (rewind_chain_any),
      .chain_start  (rewind_chain_start),
      .chain_count  (rewind_chain_count),
      .discard      (rewind_discard),
      .qpc_req_valid(qpc_req_valid),
      .qpc_req      (qpc_req),
      .qpc_req_ready(qpc_req_ready),
      .qpc_rsp_valid(qpc_rsp_valid),
      .qpc_rsp      (qpc_rsp),
      .flush_valid  (flush_valid),
      .flush        (flush),
      .flush_ready  (flush_ready)
  );

  // ===========================================================================
  // Walk of the acknowledged entries
  // ===========================================================================

  logic                         first_read;
  logic                         walk_can_start;
  logic                         walk_busy;
  logic                         walk_read;
  logic        [     PTR_W-1:0] walk_addr;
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
      .psn_plus     (psn_plus),
      .rel_psn      (rel_psn),
      .rel_psn_plus (rel_psn_plus),
      .read         (walk_read),
      .read_addr    (walk_addr),
      .pool_rdata   (pool_rdata),
      .link_rdata   (link_rdata),
      .cmpl_count   (cmpl_count),
      .retire       (retire),
      .retire_entry (retire_entry),
      .stop         (stop),
      .implied      (implied),
      .bad_rsp      (bad_rsp),
      .rel_una      (rel_una),
      .una_new      (una_abs),
      .retired_any  (retired_any),
      .retired_cnt  (retired_cnt),
      .chain_last   (chain_last),
      .new_head     (new_head),
      .new_empty    (new_empty)
  );

  // ===========================================================================
  // Memory ports
  // ===========================================================================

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
    if (take_append || take_extend || take_cfg || take_ack || take_seq) row_ce = 1'b1;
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
      link_ce                   = free_len != '0;
      link_addr                 = free_head;
    end

    // write the updated row
    if (state == ST_WRITE) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_update;
      if (job == JOB_APPEND && !list_was_empty) begin
        link_ce    = 1'b1;
        link_we    = 1'b1;
        link_addr  = row_rdata.tail;
        link_wdata = alloc_ptr;
      end
      if (job == JOB_EXTEND) begin
        pool_ce             = 1'b1;
        pool_we             = 1'b1;
        pool_addr           = row_rdata.tail;
        pool_wdata.head     = row_rdata.tail_entry;
        pool_wdata.last_psn = iss_head.last_psn;
        pool_wdata.done     = iss_head.done;
      end
    end

    // follow the list
    if (walk_read) begin
      pool_ce = 1'b1;
      link_ce = 1'b1;
    end

    // head entry of a rewind
    if (state == ST_HEAD) begin
      pool_ce   = 1'b1;
      pool_addr = row_q.head;
      link_ce   = 1'b1;
      link_addr = row_q.head;
    end

    // truncate the list after the rewind point
    if (state == ST_REWIND) begin
      row_ce    = 1'b1;
      row_we    = 1'b1;
      row_addr  = row_key;
      row_wdata = row_rewound;
      if (rewind_chain_any) begin
        link_ce    = 1'b1;
        link_we    = 1'b1;
        link_addr  = row_q.tail;
        link_wdata = free_head;
      end
      if (rewind_reopen) begin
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

  assign alloc_next     = (free_len != '0) ? free_head : PTR_W'(fresh);
  assign list_was_empty = !known_q || row_rdata.empty;

  always_comb begin
    row_update = row_rdata;
    unique case (job)
      JOB_APPEND: begin
        if (list_was_empty) begin
          row_update.head = alloc_ptr;
          if (!known_q) row_update.una = iss_head.first_psn;
        end
        row_update.tail                 = alloc_ptr;
        row_update.empty                = 1'b0;
        row_update.count                = list_was_empty ? CNT_W'(1) : row_rdata.count + 1'b1;
        row_update.nxt                  = psn_plus;
        row_update.tail_entry.wqe_idx   = iss_head.wqe_idx;
        row_update.tail_entry.slots     = iss_head.slots;
        row_update.tail_entry.op        = iss_head.wqe_op;
        row_update.tail_entry.first_psn = iss_head.first_psn;
      end
      JOB_EXTEND: row_update.nxt = psn_plus;
      JOB_CONFIG: begin
        if (list_was_empty) begin
          row_update       = '0;
          row_update.empty = 1'b1;
          row_update.una   = cfg_head.psn;
          row_update.nxt   = cfg_head.psn;
        end
        row_update.state     = cfg_head.state;
        row_update.cqn       = cfg_head.cqn;
        row_update.pmtu      = cfg_head.pmtu;
        row_update.timeout   = cfg_head.timeout;
        row_update.retry_cnt = cfg_head.retry_cnt;
        row_update.rnr_retry = cfg_head.rnr_retry;
      end
      default:    ;
    endcase
  end

  always_comb begin
    row_finish     = row_q;
    row_finish.una = una_abs;
    if (retired_any) begin
      row_finish.head  = new_head;
      row_finish.empty = new_empty;
      row_finish.count = row_q.count - retired_cnt;
    end
  end

  // ===========================================================================
  // Engine sequencing
  // ===========================================================================

  assign state_drop = !known_q || row_q.state != QPS_RTS;
  assign walk_drop = state_drop || row_q.empty || !window_hit;
  assign window_hit = rel_psn < rel_span;

  // a NAK at p acknowledges the PSNs before p, so its walk runs to p - 1
  assign decide_nak = state == ST_DECIDE && job == JOB_NAK;
  assign nak_drop = state_drop || row_q.empty || rel_psn_plus >= rel_span;
  assign nak_skip = rel_psn_plus == '0;
  assign walk_skip = (job == JOB_NAK) ? nak_drop || nak_skip : walk_drop;

  assign iss_pop_late = state == ST_WRITE && (job == JOB_APPEND || job == JOB_EXTEND);
  assign cfg_pop = state == ST_WRITE && job == JOB_CONFIG;
  assign ack_pop    = take_nak || state == ST_RELEASE
      || (job == JOB_ACK && (state == ST_DECIDE && walk_drop || state == ST_FINISH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      job     <= JOB_APPEND;
      row_key <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (take_ack || take_seq) state <= ST_CHECK;
          else if (take_append || take_extend || take_cfg) state <= ST_WRITE;
        end
        ST_WRITE:   state <= ST_IDLE;
        ST_CHECK:   state <= ST_DECIDE;
        ST_DECIDE: begin
          if (decide_nak && nak_drop) state <= ST_RELEASE;
          else if (decide_nak && nak_skip) state <= ST_HEAD;
          else if (job == JOB_ACK && walk_drop) state <= ST_IDLE;
          else if (first_read) state <= ST_WALK;
        end
        ST_WALK:    if (stop) state <= ST_FINISH;
        ST_FINISH:  state <= (job == JOB_NAK) ? ST_HEAD : ST_IDLE;
        ST_HEAD:    state <= ST_CTX;
        ST_CTX:     if (ctx_rsp) state <= ST_REWIND;
        ST_REWIND:  state <= ST_APPLY;
        ST_APPLY:   if (apply_done) state <= ST_RELEASE;
        ST_RELEASE: state <= ST_IDLE;
        default:    state <= ST_IDLE;
      endcase
      if (pick) begin
        job     <= pick_job;
        row_key <= pick_qpn;
      end
    end
  end

  // record fields computed at selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q      <= 1'b0;
      psn_plus     <= '0;
      walk_psn     <= '0;
      alloc_ptr    <= '0;
      alloc_popped <= 1'b0;
    end else if (pick) begin
      known_q <= known[pick_qpn];
      psn_plus <= take_seq ? ack_head.psn : (take_iss ? iss_head.last_psn : ack_head.psn) + 1'b1;
      walk_psn <= take_seq ? ack_head.psn - 1'b1 : ack_head.psn;
      alloc_ptr <= alloc_next;
      alloc_popped <= take_append && free_len != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (state == ST_WRITE && job == JOB_CONFIG) begin
      known[row_key] <= 1'b1;
    end
  end

  // row and window, acknowledgements only
  always_ff @(posedge clk) begin
    if (state == ST_FINISH) row_q <= row_finish;
    if (state == ST_CHECK) begin
      row_q         <= row_rdata;
      rel_psn       <= walk_psn - row_rdata.una;
      rel_psn_plus  <= psn_plus - row_rdata.una;
      rel_span      <= row_rdata.nxt - row_rdata.una;
      una_minus_one <= row_rdata.una - 1'b1;
    end
  end

  // free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= '0;
      free_len  <= '0;
      fresh     <= '0;
    end else begin
      if (take_append) begin
        if (free_len != '0) free_len <= free_len - 1'b1;
        else fresh <= fresh + 1'b1;
      end
      if (state == ST_WRITE && alloc_popped) free_head <= link_rdata;
      if (state == ST_FINISH && retired_any) begin
        free_head <= row_q.head;
        free_len  <= free_len + retired_cnt;
      end
      if (state == ST_REWIND && rewind_chain_any) begin
        free_head <= rewind_chain_start;
        free_len  <= free_len + rewind_chain_count;
      end
    end
  end

  // ===========================================================================
  // Completions and credits
  // ===========================================================================

  assign cmpl_push = retire;

  always_comb begin
    cmpl_in          = '0;
    cmpl_in.qpn      = row_key;
    cmpl_in.cqn      = row_q.cqn;
    cmpl_in.wqe_idx  = retire_entry.wqe_idx;
    cmpl_in.opcode   = 8'(retire_entry.op);
    cmpl_in.status   = 8'(CST_SUCCESS);
    cmpl_in.syndrome = '0;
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
      credit_ret_valid <= state == ST_FINISH && rel_una != '0
          || state == ST_REWIND && rewind_discard != '0;
      credit_ret <= (state == ST_REWIND) ? rewind_discard : CRED_W'(rel_una);
    end
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_drop     <= '0;
      cnt_nak      <= '0;
      cnt_implied  <= '0;
      cnt_rd_err   <= '0;
      cnt_hold_ack <= '0;
    end else begin
      if (state == ST_DECIDE && job == JOB_ACK && walk_drop || bad_rsp) cnt_drop <= cnt_drop + 1'b1;
      if (decide_nak && nak_drop) cnt_drop <= cnt_drop + 1'b1;
      if (take_nak || decide_nak && !nak_drop) cnt_nak <= cnt_nak + 1'b1;
      if (implied && job == JOB_ACK) cnt_implied <= cnt_implied + 1'b1;
      if (rd_err_valid && rd_err_ready) cnt_rd_err <= cnt_rd_err + 1'b1;
      if (take_other) cnt_hold_ack <= cnt_hold_ack + 1'b1;
    end
  end

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic [2:0] nak_kind;
  logic [4:0] nak_code;

  assign nak_kind = ack_head.syndrome[7:5];
  assign nak_code = ack_head.syndrome[4:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_ev <= '0;
    end else begin
      stat_ev <= '0;
      stat_ev.nak_seq <= decide_nak && !nak_drop;
      stat_ev.nak_rnr <= take_nak && nak_kind == 3'b001;
      stat_ev.nak_invalid_req   <= take_nak && nak_kind == 3'b011 && (nak_code == 5'd1 || nak_code == 5'd4);
      stat_ev.nak_remote_access <= take_nak && nak_kind == 3'b011 && nak_code == 5'd2;
      stat_ev.nak_remote_op <= take_nak && nak_kind == 3'b011 && nak_code == 5'd3;
      stat_ev.drop_state        <= state == ST_DECIDE && (job == JOB_ACK && walk_drop
          || job == JOB_NAK && nak_drop) && state_drop;
      stat_ev.drop_window       <= state == ST_DECIDE && (job == JOB_ACK && walk_drop
          || job == JOB_NAK && nak_drop) && !state_drop || bad_rsp;
      stat_ev.retx <= (state == ST_REWIND) ? rewind_discard : '0;
    end
  end

  // ===========================================================================
  // Recovery ports not used yet
  // ===========================================================================

  assign block_valid = 1'b0;
  assign block_qpn = '0;
  assign block_set = 1'b0;
  assign block_read = 1'b0;

  assign flush_rec_ready = ready_en;

  logic unused_inputs;
  assign unused_inputs = ^{glb_cfg, rd_err, flush_rec_valid, flush_rec, cfg_head.modify,
      cfg_head.max_rd, cmpl_in_ready, ack_head.bth_opcode, retire_entry.slots,
      retire_entry.first_psn, is_nak_unused, rewind_keep_unused, hold_held, head_entry.done,
      head_entry.last_psn, head_entry.head.first_psn, cfg_head.qpn, iss_head.qpn, ack_head.qpn};

  assign active = state != ST_IDLE || iss_head_valid || ack_head_valid || cfg_head_valid
      || cmpl_valid || credit_ret_valid || walk_busy || hold_valid || stat_ev != '0 || hold_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh <= CNT_W'(ENTRIES) && free_len <= fresh)
  else $error("lyr_rtx: free list count out of range");

  a_entry_for_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pick && iss_head_valid && iss_head.kind == ISS_MESSAGE && !entry_avail))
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
      state == ST_WRITE && job == JOB_EXTEND |-> known_q && !row_rdata.empty
          && row_rdata.tail_entry.op == 2'(WQE_READ) && iss_head.first_psn == row_rdata.nxt)
  else $error("lyr_rtx: Read extension of QP %0d without an open Read", row_key);

  a_known_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_WRITE && job == JOB_APPEND |-> known_q)
  else $error("lyr_rtx: issue record for unconfigured QP %0d", row_key);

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

  a_rewind_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_APPLY |-> hold_held && hold_qpn == row_key)
  else $error("lyr_rtx: rewind of QP %0d without its hold", row_key);

`endif

endmodule
