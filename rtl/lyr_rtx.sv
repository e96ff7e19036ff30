// =============================================================================
// lyr_rtx.sv : tracking, acknowledgement and recovery
// =============================================================================

module lyr_rtx
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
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
    output logic     rtx_cfg_applied,

    input  logic       iss_valid,
    input  issue_rec_t iss,
    output logic       iss_ready,

    input  logic     ack_valid,
    input  ack_rec_t ack,
    output logic     ack_ready,

    // completion writer waiting on a full CQ
    input logic cq_stall,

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
  localparam int ACK_DEPTH = 8;
  localparam int CFG_DEPTH = 2;
  localparam int CMPL_DEPTH = 4;
  localparam int CMPL_CNT_W = $clog2(CMPL_DEPTH + 1);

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

  // record fields, carried from stage to stage
  typedef struct packed {
    job_e              job;
    logic [QPN_W-1:0]  qpn;
    logic              known;
    logic              check_nak;
    logic              is_rsp;
    rec_kind_e         kind;
    logic [PSN_W-1:0]  psn;
    logic [7:0]        syndrome;
    logic [WIDX_W-1:0] idx;
    logic [PSN_W-1:0]  psn_plus;   // newest PSN of the record plus one
    logic [PSN_W-1:0]  walk_psn;   // newest PSN the record acknowledges
  } rec_t;

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic                row_re;
  logic    [QPN_W-1:0] row_raddr;
  qp_row_t             row_rdata;
  logic                row_we;
  logic    [QPN_W-1:0] row_waddr;
  qp_row_t             row_wdata;

  logic                pool_ce;
  logic                pool_we;
  logic    [PTR_W-1:0] pool_addr;
  entry_t              pool_wdata;
  entry_t              pool_rdata;

  logic                link_re;
  logic    [PTR_W-1:0] link_raddr;
  logic    [PTR_W-1:0] link_rdata;
  logic                link_we;
  logic    [PTR_W-1:0] link_waddr;
  logic    [PTR_W-1:0] link_wdata;

  // The write commands of the table and the links are registered, so the
  // macro pins are loaded by a flop and wire only. A read of a word whose
  // write still waits in that register returns the registered data, so both
  // memories behave as if written in the cycle of the command. The address
  // compare is made after the read, from flops, to keep it off the pick path.
  logic                table_we;
  logic    [QPN_W-1:0] table_waddr;
  qp_row_t             table_wdata;
  qp_row_t             table_rdata;
  logic    [QPN_W-1:0] table_raddr;
  logic                table_landed;
  logic    [QPN_W-1:0] table_landed_addr;
  qp_row_t             table_landed_data;

  logic                links_we;
  logic    [PTR_W-1:0] links_waddr;
  logic    [PTR_W-1:0] links_wdata;
  logic    [PTR_W-1:0] links_rdata;
  logic    [PTR_W-1:0] links_raddr;
  logic                links_landed;
  logic    [PTR_W-1:0] links_landed_addr;
  logic    [PTR_W-1:0] links_landed_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_we     <= 1'b0;
      table_landed <= 1'b0;
      links_we     <= 1'b0;
      links_landed <= 1'b0;
    end else begin
      table_we <= row_we;
      links_we <= link_we;
      if (row_re) table_landed <= table_we;
      if (link_re) links_landed <= links_we;
    end
  end

  always_ff @(posedge clk) begin
    if (row_we) begin
      table_waddr <= row_waddr;
      table_wdata <= row_wdata;
    end
    if (link_we) begin
      links_waddr <= link_waddr;
      links_wdata <= link_wdata;
    end
    if (row_re) begin
      table_raddr       <= row_raddr;
      table_landed_addr <= table_waddr;
      table_landed_data <= table_wdata;
    end
    if (link_re) begin
      links_raddr       <= link_raddr;
      links_landed_addr <= links_waddr;
      links_landed_data <= links_wdata;
    end
  end

  assign row_rdata = (table_landed && table_landed_addr == table_raddr) ? table_landed_data
      : table_rdata;
  assign link_rdata = (links_landed && links_landed_addr == links_raddr) ? links_landed_data
      : links_rdata;

  // An issue record and an ACK record each read and write a row, so the
  // table and the links take one read and one write per cycle.
  lyr_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(ROW_W)
  ) u_qp_table (
      .clk  (clk),
      .re   (row_re),
      .raddr(row_raddr),
      .rdata(table_rdata),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata)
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

  lyr_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(PTR_W)
  ) u_links (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(links_rdata),
      .we   (links_we),
      .waddr(links_waddr),
      .wdata(links_wdata)
  );

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  // row stage
  logic                    c_valid;
  rec_t                    c_rec;
  issue_rec_t              c_iss;
  flush_rec_t              flush_q;
  logic       [ PTR_W-1:0] alloc_ptr;
  logic                    alloc_popped;
  logic                    c_write;
  logic                    c_entry;
  logic                    c_extend;
  logic                    c_flush;
  logic                    c_bound;
  logic                    c_known;

  // bound stage
  logic                    b_valid;
  rec_t                    b_rec;
  qp_row_t                 row_b;
  logic       [ PSN_W-1:0] b_rel_psn;
  logic       [ PSN_W-1:0] b_rel_psn_plus;
  logic                    b_walk_in_window;
  logic                    b_plus_in_window;
  logic       [ PSN_W-1:0] b_rel_live;
  logic       [ PSN_W-1:0] b_rel_live_less;
  logic       [ PSN_W-1:0] b_rel_horizon;
  logic                    b_replay_on;
  logic                    b_clamp;
  logic                    b_forward;
  logic                    c_forward;
  logic                    fin_done;
  logic                    b_wait;

  // walk stage
  state_e                  state;
  job_e                    job;
  logic       [ QPN_W-1:0] row_key;
  logic                    known_q;
  logic                    check_nak;
  logic                    walk_is_rsp;
  rec_kind_e               rec_kind;
  logic       [ PSN_W-1:0] rec_psn;
  logic       [       7:0] rec_syndrome;
  logic       [WIDX_W-1:0] rec_idx;
  logic       [ PSN_W-1:0] psn_plus;
  qp_row_t                 row_w;
  logic       [ PSN_W-1:0] rel_psn;
  logic       [ PSN_W-1:0] rel_psn_plus;
  logic       [ PSN_W-1:0] rel_horizon;
  logic       [ PSN_W-1:0] una_minus_one;
  logic                    window_hit;
  logic                    nak_window;
  logic                    rsp_beyond;
  logic                    clamped;

  // finish stage, and the row of a recovery
  logic                    fin_valid;
  job_e                    fin_job;
  logic       [ QPN_W-1:0] fin_key;
  logic                    fin_is_rsp;
  logic       [ PSN_W-1:0] fin_rel_horizon;
  qp_row_t                 row_q;

  // stage control
  logic                    pipe_empty;
  logic                    tmr_in_ready;
  logic                    solo;
  logic                    handoff;
  logic                    enter_ack;  // an ACK record can no longer be cancelled
  logic                    w_accept;
  logic                    w_stop;
  logic                    decide_done;
  logic                    finish_go;
  logic                    ack_cancel;
  logic       [       1:0] ack_pops;
  logic                    iss_clash;
  logic                    ack_clash;
  logic                    back_quiet;
  logic                    iss_free;
  logic                    ack_free_lane;
  logic       [ QPN_W-1:0] event_qpn;

  qp_row_t                 row_update;
  qp_row_t                 row_finish;
  qp_row_t                 row_trunc;
  qp_row_t                 row_fired;
  logic                    list_was_empty;
  logic                    replay_on;
  logic                    walk_implied;
  logic                    ack_implied;
  logic                    implied_set;
  logic                    nak_settled;
  logic                    replay_after;
  logic       [ PSN_W-1:0] horizon_new;
  logic       [ PSN_W-1:0] horizon_q;
  logic       [ PSN_W-1:0] walk_psn_plus;
  logic                    walk_drop;
  logic                    ack_void;
  logic       [NUM_QP-1:0] known;

  // free list, threaded through the link RAM
  logic       [ PTR_W-1:0] free_head;
  logic       [ CNT_W-1:0] free_len;
  logic       [ CNT_W-1:0] fresh;  // entries never handed out yet
  logic       [ PTR_W-1:0] alloc_next;
  logic                    entry_avail;

  logic                    gate_issue;
  logic                    gate_walk;
  logic                    gate_after_issue;
  logic                    gate_after_walk;

  logic                    state_drop;
  logic                    rec_is_nak;
  logic                    rec_drop;
  logic                    nak_skip;
  logic                    walk_skip;
  logic                    decide_ack;
  logic                    decide_rec;
  logic                    decide_check;
  logic                    pick_nak;
  logic                    nak_pass;
  logic                    fire_live;
  logic                    move_error;
  logic                    move_reset;
  cause_t                  cause_new;
  logic       [ PSN_W-1:0] err_psn;

  // ===========================================================================
  // Input queues, record choice and hold
  // ===========================================================================

  logic                    queued;
  logic       [       1:0] block_count;
  logic                    ready_en;
  logic                    pick_enable;
  logic                    cfg_head_valid;
  rtx_cfg_t                cfg_head;
  logic                    cfg_pop;
  logic                    iss_head_valid;
  issue_rec_t              iss_head;
  logic                    ack_head_valid;
  ack_rec_t                ack_head;
  ack_rec_t                ack_next;
  rd_err_t                 err_head;
  logic                    err_pop;
  tmr_fire_t               fire_head;
  logic                    fire_pop;
  logic                    tmr_fire_valid;
  tmr_fire_t               tmr_fire;
  logic                    tmr_fire_ready;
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
  logic                    take_row;
  logic       [ QPN_W-1:0] pick_qpn;
  job_e                    pick_job;
  rec_t                    pick_rec;
  logic                    rec_cfg;
  logic                    rec_err;
  logic                    rec_fire;
  logic                    rec_nak;
  logic                    hold_busy;
  logic                    hold_held;
  logic       [ QPN_W-1:0] hold_qpn;

  assign entry_avail = free_len != '0 || fresh != CNT_W'(ENTRIES);
  assign pipe_empty = !c_valid && !b_valid && state == ST_IDLE && !fin_valid;

  // A record that runs alone stops every pick until the pipeline is empty.
  assign pick_enable = ready_en && !(solo && !pipe_empty);
  assign take_row = take_append || take_extend || take_live || take_cfg || take_ack || take_rec
      || take_fire || take_flush;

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
      .CFG        (CFG),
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
      .rtx_cfg_applied(rtx_cfg_applied),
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
      .ack_head_valid (ack_head_valid),
      .ack_head       (ack_head),
      .ack_next       (ack_next),
      .ack_pops       (ack_pops),
      .ack_cancel     (ack_cancel),
      .err_head       (err_head),
      .err_pop        (err_pop),
      .fire_head      (fire_head),
      .fire_pop       (fire_pop),
      .pick           (pick_enable),
      .pipe_empty     (pipe_empty),
      .iss_free       (iss_free),
      .ack_free_lane  (ack_free_lane),
      .entry_avail    (entry_avail),
      .room           (room),
      .cmpl_room      (cmpl_room),
      .ack_stall      (cq_stall),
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
      .nak_pass       (nak_pass),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) solo <= 1'b0;
    else if (take_cfg || take_rec || take_fire || take_flush) solo <= 1'b1;
    else if (pipe_empty) solo <= 1'b0;
  end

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
  logic                         walk_port_free;
  logic                         walk_more;
  logic                         walk_deciding;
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

  // A walk starts only with a completion slot free for its first entry, and
  // not before the finish stage has used the previous walk's result.
  assign walk_port_free = !c_extend;
  assign first_read = state == ST_DECIDE && !walk_skip && walk_can_start && walk_port_free
      && (!fin_valid || finish_go);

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
      .port_free    (walk_port_free),
      .more         (walk_more),
      .deciding     (walk_deciding),
      .is_rsp       (walk_is_rsp),
      .list_head    (row_w.head),
      .list_tail    (row_w.tail),
      .una          (row_w.una),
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
  logic flush_write;
  logic pop_read;
  logic tail_link;

  assign pop_read    = (take_append || take_extend) && free_len != '0;
  assign tail_link   = c_entry && !list_was_empty;
  assign flush_write = c_flush && flush_hit && flush_match;

  always_comb begin
    row_re    = take_row;
    row_raddr = pick_qpn;
    row_we    = 1'b0;
    row_waddr = c_rec.qpn;
    row_wdata = row_update;

    pool_ce    = 1'b0;
    pool_we    = 1'b0;
    pool_addr  = walk_addr;
    pool_wdata = '0;

    link_re    = 1'b0;
    link_raddr = walk_addr;
    link_we    = 1'b0;
    link_waddr = chain_last;
    link_wdata = free_head;

    // take an entry off the free list and write it
    if (pop_read) begin
      link_re    = 1'b1;
      link_raddr = free_head;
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

    // row update of an issue or configuration record, and the tail link
    if (c_write) begin
      row_we    = 1'b1;
      row_waddr = c_rec.qpn;
      row_wdata = row_update;
    end
    if (tail_link) begin
      link_we    = 1'b1;
      link_waddr = row_rdata.tail;
      link_wdata = alloc_ptr;
    end
    if (c_extend) begin
      pool_ce             = 1'b1;
      pool_we             = 1'b1;
      pool_addr           = alloc_ptr;
      pool_wdata.head     = row_rdata.tail_entry;
      pool_wdata.last_psn = c_iss.last_psn;
      pool_wdata.done     = c_iss.done;
    end

    // a flush record consumes the error cause
    if (flush_write) begin
      row_we                          = 1'b1;
      row_waddr                       = c_rec.qpn;
      row_wdata                       = row_rdata;
      row_wdata.mode.fail.cause.valid = 1'b0;
    end

    // end of an RNR wait
    if (fire_write) begin
      row_we    = 1'b1;
      row_waddr = row_key;
      row_wdata = row_fired;
    end

    // follow the list
    if (walk_read) begin
      pool_ce = 1'b1;
      link_re = 1'b1;
    end
    if (search_read) begin
      pool_ce    = 1'b1;
      pool_addr  = search_addr;
      link_re    = 1'b1;
      link_raddr = search_addr;
    end

    // head entry of a recovery
    if (state == ST_HEAD) begin
      pool_ce    = 1'b1;
      pool_addr  = row_q.head;
      link_re    = 1'b1;
      link_raddr = row_q.head;
    end

    // truncate the list after the rewind point, or give all of it back
    if (state == ST_TRUNC) begin
      row_we    = 1'b1;
      row_waddr = row_key;
      row_wdata = row_trunc;
      if (chain_any) begin
        link_we    = 1'b1;
        link_waddr = row_q.tail;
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
    if (finish_go) begin
      row_we    = 1'b1;
      row_waddr = fin_key;
      row_wdata = row_finish;
      if (retired_any) begin
        link_we    = 1'b1;
        link_waddr = chain_last;
        link_wdata = free_head;
      end
    end
  end

  // ===========================================================================
  // Row updates
  // ===========================================================================

  assign alloc_next = (free_len != '0) ? free_head : PTR_W'(fresh);

  lyr_rtx_rows #(
      .CFG        (CFG),
      .row_t      (qp_row_t),
      .cause_t    (cause_t),
      .issue_rec_t(issue_rec_t),
      .rtx_cfg_t  (rtx_cfg_t)
  ) u_rows (
      .write_job     (c_rec.job),
      .job           (job),
      .finish_job    (fin_job),
      .rec_kind      (rec_kind),
      .known_q       (c_known),
      .row_rdata     (row_rdata),
      .row_walk      (row_w),
      .row_q         (row_q),
      .iss_head      (c_iss),
      .cfg_head      (cfg_head),
      .alloc_ptr     (alloc_ptr),
      .psn_plus      (c_rec.psn_plus),
      .una_abs       (una_abs),
      .retired_any   (retired_any),
      .new_head      (new_head),
      .new_empty     (new_empty),
      .retired_cnt   (retired_cnt),
      .read_freed    (read_freed),
      .rel_una       (rel_una),
      .walk_implied  (walk_implied),
      .is_rsp        (fin_is_rsp),
      .replay_on     (replay_on),
      .rel_horizon   (fin_rel_horizon),
      .row_rewound   (row_rewound),
      .live_psn      (live_psn),
      .oldest_idx    (oldest_idx),
      .cause_psn     (cause_psn),
      .rec_idx       (rec_idx),
      .rec_syndrome  (rec_syndrome),
      .rec_psn       (rec_psn),
      .rec_is_nak    (rec_is_nak),
      .list_was_empty(list_was_empty),
      .row_update    (row_update),
      .row_finish    (row_finish),
      .row_trunc     (row_trunc),
      .row_fired     (row_fired),
      .move_error    (move_error),
      .move_reset    (move_reset),
      .cause_new     (cause_new),
      .err_psn       (err_psn),
      .horizon_new   (horizon_new),
      .replay_after  (replay_after),
      .gate_issue    (gate_issue),
      .gate_walk     (gate_walk)
  );

  assign gate_after_issue = c_entry && gate_issue;
  assign gate_after_walk  = finish_go && gate_walk;

  // ===========================================================================
  // Pick stage
  // ===========================================================================

  // stages whose record may still write the row after a new record reads it
  localparam logic [3:0] FLIGHT_ROW_READ = 4'b1100;

  logic     [      3:0] flight_valid;
  logic     [      3:0] iss_match;
  logic     [      3:0] ack_match;
  logic     [      3:0] pick_match;
  logic     [QPN_W-1:0] flight_qpn   [4];
  ack_rec_t             source;

  // records in flight in C, B, W and F
  assign flight_valid  = {c_valid, b_valid, state != ST_IDLE, fin_valid};
  assign flight_qpn[0] = fin_key;
  assign flight_qpn[1] = row_key;
  assign flight_qpn[2] = b_rec.qpn;
  assign flight_qpn[3] = c_rec.qpn;

  for (genvar i = 0; i < 4; i++) begin : g_flight
    assign iss_match[i]  = flight_valid[i] && flight_qpn[i] == iss_head.qpn;
    assign ack_match[i]  = flight_valid[i] && flight_qpn[i] == ack_next.qpn;
    assign pick_match[i] = flight_valid[i] && flight_qpn[i] == pick_qpn;
  end

  // An issue record is picked only where its port uses and its row write
  // cannot meet the walk's reads or the finish stage. The test uses registers
  // only, so the walk's stop decision stays off the pick path.
  assign iss_clash = iss_match != '0;
  assign back_quiet = !(state == ST_DECIDE && !walk_skip) && !walk_more && !walk_deciding
      && !fin_valid;
  assign iss_free = back_quiet && !c_entry && !iss_clash;

  // An ACK record may follow one of its QP that is in the walk or finish
  // stage, because the finish stage forwards its row to the younger record.
  assign ack_clash = (ack_match & FLIGHT_ROW_READ) != '0;
  assign ack_free_lane = !b_valid && !c_bound && !ack_clash;

  // record fields
  assign pick_nak = take_ack && !ack_next.is_rd_rsp && ack_next.syndrome[7:5] != 3'd0;
  assign source = take_ack ? ack_next : ack_head;

  always_comb begin
    pick_rec = '0;
    pick_rec.job = pick_job;
    pick_rec.qpn = pick_qpn;
    pick_rec.check_nak = pick_nak;
    pick_rec.is_rsp = source.is_rd_rsp;
    pick_rec.kind = REC_SEQ;
    pick_rec.psn = source.psn;
    pick_rec.syndrome = source.syndrome;
    pick_rec.idx = err_head.wqe_idx;
    pick_rec.psn_plus = (take_rec || pick_nak) ? source.psn
        : ((take_append || take_extend || take_live) ? iss_head.last_psn : source.psn) + 1'b1;
    pick_rec.walk_psn = (take_rec || pick_nak) ? source.psn - 1'b1 : source.psn;
    if (pick_nak) begin
      if (source.syndrome[7:5] == 3'b001) pick_rec.kind = REC_RNR;
      else if (source.syndrome[4:0] == 5'd0) pick_rec.kind = REC_SEQ;
      else pick_rec.kind = REC_FATAL;
    end
    if (take_rec) begin
      if (rec_cfg) pick_rec.kind = (cfg_head.state == QPS_ERROR) ? REC_TO_ERROR : REC_TO_RESET;
      else if (rec_err) pick_rec.kind = REC_RD_ERR;
      else if (rec_fire) pick_rec.kind = REC_TIMEOUT;
      else if (ack_implied) pick_rec.kind = REC_IMPLIED;
      else if (source.syndrome[7:5] == 3'b001) pick_rec.kind = REC_RNR;
      else if (source.syndrome[4:0] == 5'd0) pick_rec.kind = REC_SEQ;
      else pick_rec.kind = REC_FATAL;
    end
  end

  // ===========================================================================
  // Row stage
  // ===========================================================================

  // the configured bit is looked up here, off the pick path
  assign c_known = known[c_rec.qpn];

  assign c_entry = c_valid && (c_rec.job == JOB_APPEND || c_rec.job == JOB_EXTEND);
  assign c_extend = c_valid && c_rec.job == JOB_EXTEND;
  assign c_write = c_entry || c_valid && (c_rec.job == JOB_LIVE || c_rec.job == JOB_CONFIG);
  assign c_flush = c_valid && c_rec.job == JOB_FLUSH;
  assign c_bound  = c_valid && (c_rec.job == JOB_ACK || c_rec.job == JOB_REC
      || c_rec.job == JOB_FIRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid      <= 1'b0;
      c_rec        <= '0;
      alloc_ptr    <= '0;
      alloc_popped <= 1'b0;
      flush_q      <= '0;
    end else begin
      c_valid <= take_row && !(ack_cancel && take_ack);
      if (take_row) begin
        c_rec        <= pick_rec;
        alloc_ptr    <= alloc_next;
        alloc_popped <= pop_read;
      end
      if (take_flush) flush_q <= flush_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (take_append || take_extend || take_live) c_iss <= iss_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (c_write && c_rec.job == JOB_CONFIG && !cfg_head.modify) begin
      known[c_rec.qpn] <= 1'b1;
    end
  end

  // ===========================================================================
  // Bound stage
  // ===========================================================================

  // Positions are taken relative to the oldest unacknowledged PSN, from the
  // registered row, so no arithmetic follows the table read.
  localparam int PSN_LOW_W = PSN_W / 2;
  localparam int PSN_HIGH_W = PSN_W - PSN_LOW_W;

  // Subtracts and compares of the stage are split in two halves, with the
  // upper half formed for both carries, because synthesis maps a 24-bit
  // subtract to a ripple chain that takes most of the cycle.
  function automatic logic [PSN_W-1:0] psn_minus(input logic [PSN_W-1:0] a,
                                                 input logic [PSN_W-1:0] b, input logic borrow);
    logic [PSN_LOW_W:0] low;
    logic [PSN_HIGH_W-1:0] high_carry;
    logic [PSN_HIGH_W-1:0] high_plain;
    low = {1'b0, a[PSN_LOW_W-1:0]} + {1'b0, ~b[PSN_LOW_W-1:0]} + (PSN_LOW_W + 1)'(!borrow);
    high_plain = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W];
    high_carry = a[PSN_W-1:PSN_LOW_W] + ~b[PSN_W-1:PSN_LOW_W] + 1'b1;
    return {low[PSN_LOW_W] ? high_carry : high_plain, low[PSN_LOW_W-1:0]};
  endfunction

  function automatic logic psn_below(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    logic high_less;
    logic high_equal;
    logic low_less;
    high_less  = a[PSN_W-1:PSN_LOW_W] < b[PSN_W-1:PSN_LOW_W];
    high_equal = a[PSN_W-1:PSN_LOW_W] == b[PSN_W-1:PSN_LOW_W];
    low_less   = a[PSN_LOW_W-1:0] < b[PSN_LOW_W-1:0];
    return high_less || high_equal && low_less;
  endfunction

  assign b_rel_psn       = psn_minus(b_rec.walk_psn, row_b.una, 1'b0);
  assign b_rel_psn_plus  = psn_minus(b_rec.psn_plus, row_b.una, 1'b0);
  assign b_rel_live      = psn_minus(row_b.mode.run.live, row_b.una, 1'b0);
  assign b_rel_live_less = psn_minus(row_b.mode.run.live, row_b.una, 1'b1);
  assign b_rel_horizon   = psn_minus(row_b.mode.run.horizon, row_b.una, 1'b0);

  // The window compares of (a - base) < (b - base) are made from three
  // compares side by side instead of a subtraction ahead of a compare,
  // because they end on the slowest path of the stage.
  function automatic logic relative_less(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b,
                                         input logic [PSN_W-1:0] base);
    logic a_wrapped;
    logic b_wrapped;
    a_wrapped = psn_below(a, base);
    b_wrapped = psn_below(b, base);
    return (a_wrapped == b_wrapped) ? psn_below(a, b) : b_wrapped;
  endfunction

  logic b_walk_below_next;
  logic b_walk_below_horizon;
  logic b_plus_below_next;
  logic b_plus_below_horizon;
  logic b_live_below_plus;

  assign b_walk_below_next    = relative_less(b_rec.walk_psn, row_b.nxt, row_b.una);
  assign b_walk_below_horizon = relative_less(b_rec.walk_psn, row_b.mode.run.horizon, row_b.una);
  assign b_plus_below_next    = relative_less(b_rec.psn_plus, row_b.nxt, row_b.una);
  assign b_plus_below_horizon = relative_less(b_rec.psn_plus, row_b.mode.run.horizon, row_b.una);
  assign b_live_below_plus    = relative_less(row_b.mode.run.live, b_rec.psn_plus, row_b.una);
  assign b_walk_in_window     = b_walk_below_next || b_replay_on && b_walk_below_horizon;
  assign b_plus_in_window     = b_plus_below_next || b_replay_on && b_plus_below_horizon;

  // During a replay the window reaches at least to the horizon, and nothing at
  // or past the live PSN is acknowledged. A Read response there is dropped, and
  // an ACK or NAK is cut back to it.
  assign b_replay_on          = row_b.state == QPS_RTS && row_b.mode.run.replay;
  assign b_clamp              = b_replay_on && b_live_below_plus && !b_rec.is_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (c_bound) b_valid <= !(ack_cancel && c_rec.job == JOB_ACK);
    else if (handoff || ack_cancel && b_rec.job == JOB_ACK) b_valid <= 1'b0;
  end

  // The finish stage writes the row of the QP waiting here, so its new row is
  // taken over. It waits while that record is still in the row stage.
  assign b_forward = b_valid && finish_go && fin_key == b_rec.qpn;

  // A record read its row in the cycle in which the finish stage wrote it, so
  // it takes the written row, which the finish stage keeps for a cycle.
  assign c_forward = fin_done && fin_key == c_rec.qpn;

  always_ff @(posedge clk) begin
    if (c_bound) begin
      b_rec       <= c_rec;
      b_rec.known <= c_known;
      row_b       <= c_forward ? row_q : row_rdata;
    end else if (b_forward) begin
      row_b <= row_finish;
    end
  end

  // ===========================================================================
  // Walk stage
  // ===========================================================================

  assign state_drop = !known_q || row_w.state != QPS_RTS;
  assign replay_on = row_q.state == QPS_RTS && row_q.mode.run.replay;
  assign walk_drop = state_drop || !window_hit || rsp_beyond;
  assign ack_void = !walk_drop && (row_w.empty || rel_psn_plus == '0);
  assign decide_ack = state == ST_DECIDE && job == JOB_ACK && !check_nak;
  assign decide_rec = state == ST_DECIDE && job == JOB_REC;
  assign decide_check = state == ST_DECIDE && job == JOB_ACK && check_nak;
  assign fire_live = known_q && row_w.state == QPS_RTS && row_w.retry.rnr_wait;
  assign fire_write = state == ST_DECIDE && job == JOB_FIRE && fire_live;
  assign walk_psn_plus = clamped ? row_w.mode.run.live : psn_plus;

  // A NAK at p acknowledges the PSNs before p, so its walk runs to p - 1. A
  // sequence NAK at the PSN of the last sequence NAK rewind, with nothing
  // acknowledged since, is a copy.
  assign rec_is_nak = rec_kind == REC_SEQ || rec_kind == REC_RNR || rec_kind == REC_FATAL;
  assign nak_skip = rel_psn_plus == '0;

  always_comb begin
    unique case (rec_kind)
      REC_SEQ: begin
        rec_drop = state_drop || row_w.empty || !nak_window || row_w.retry.rnr_wait
            || row_w.retry.nak_valid && row_w.retry.nak_psn == rec_psn;
      end
      REC_RNR, REC_FATAL:
      rec_drop = state_drop || row_w.empty || !nak_window || row_w.retry.rnr_wait;
      REC_IMPLIED:
      rec_drop = state_drop || row_w.empty || row_w.mode.run.ignore || row_w.retry.rnr_wait;
      REC_RD_ERR: rec_drop = state_drop;
      REC_TIMEOUT: rec_drop = state_drop || row_w.empty || row_w.retry.rnr_wait;
      REC_TO_ERROR: rec_drop = !known_q || row_w.state == QPS_ERROR;
      default: rec_drop = !known_q;
    endcase
  end

  // A NAK counts by its own kind once its walk has shown that it passes no
  // missing Read response. One that does counts as the implied sequence error.
  assign nak_settled = decide_rec && !rec_drop && rec_is_nak && nak_skip
      || finish_go && fin_job == JOB_REC && rec_is_nak && !walk_implied;

  assign walk_skip = (job == JOB_REC) ? rec_drop || !rec_is_nak || nak_skip
      : job != JOB_ACK || check_nak || walk_drop || ack_void;

  // A NAK first passes through the ACK path, which reads its row and drops it
  // there when it cannot act. Only a NAK that can act asks for a hold.
  assign nak_pass = decide_check && !rec_drop;
  assign decide_done = decide_ack && walk_skip || decide_check && rec_drop;
  assign w_stop = state == ST_WALK && stop;

  // The next record enters in the cycle after a stop, unless the walk saw a
  // missing Read response, which may keep the record queued.
  assign w_accept = state == ST_IDLE && !(fin_valid && walk_implied) || decide_done
      || w_stop && job == JOB_ACK && !walk_implied && !implied;
  // A record of the QP in the walk or finish stage waits for the forwarded row.
  // A NAK also waits until the finish stage will be empty at its DECIDE,
  // because a passing NAK returns the pick pointer to the queue head, which
  // must then be the NAK itself.
  assign b_wait = fin_valid && fin_key == b_rec.qpn || state != ST_IDLE && row_key == b_rec.qpn
      || b_rec.check_nak && (fin_valid && !finish_go || w_stop);
  assign handoff = b_valid && w_accept && !b_wait;
  assign enter_ack = handoff && b_rec.job == JOB_ACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE:    if (handoff) state <= ST_DECIDE;
        ST_DECIDE: begin
          if (job == JOB_FIRE) state <= ST_IDLE;
          else if (job == JOB_ACK && walk_skip) state <= handoff ? ST_DECIDE : ST_IDLE;
          else if (job == JOB_REC && rec_drop) state <= ST_RELEASE;
          else if (job == JOB_REC && walk_skip) state <= ST_HEAD;
          else if (first_read) state <= ST_WALK;
        end
        ST_WALK: begin
          if (stop && job == JOB_REC) state <= ST_FINISH;
          else if (stop) state <= handoff ? ST_DECIDE : ST_IDLE;
        end
        ST_FINISH: begin
          if (!finish_go) state <= ST_FINISH;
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
    end
  end

  // record and window taken over from the bound stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job          <= JOB_APPEND;
      row_key      <= '0;
      known_q      <= 1'b0;
      check_nak    <= 1'b0;
      walk_is_rsp  <= 1'b0;
      rec_kind     <= REC_SEQ;
      rec_psn      <= '0;
      rec_syndrome <= '0;
      rec_idx      <= '0;
      psn_plus     <= '0;
      window_hit   <= 1'b0;
      nak_window   <= 1'b0;
      rsp_beyond   <= 1'b0;
      clamped      <= 1'b0;
    end else if (handoff) begin
      job          <= b_rec.job;
      row_key      <= b_rec.qpn;
      known_q      <= b_rec.known;
      check_nak    <= b_rec.check_nak;
      walk_is_rsp  <= b_rec.is_rsp;
      rec_kind     <= b_rec.kind;
      rec_psn      <= b_rec.psn;
      rec_syndrome <= b_rec.syndrome;
      rec_idx      <= b_rec.idx;
      psn_plus     <= b_rec.psn_plus;
      window_hit   <= b_walk_in_window;
      nak_window   <= b_plus_in_window;
      rsp_beyond   <= b_replay_on && b_live_below_plus && b_rec.is_rsp;
      clamped      <= b_clamp;
    end else if (finish_go && fin_job == JOB_REC && rec_is_nak && walk_implied) begin
      rec_kind <= REC_IMPLIED;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      row_w         <= row_b;
      rel_psn       <= b_clamp ? b_rel_live_less : b_rel_psn;
      rel_psn_plus  <= b_clamp ? b_rel_live : b_rel_psn_plus;
      rel_horizon   <= b_rel_horizon;
      una_minus_one <= psn_minus(row_b.una, PSN_W'(1), 1'b0);
    end
  end

  // implied sequence error seen by the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_implied <= 1'b0;
    else if (first_read) walk_implied <= 1'b0;
    else if (implied) walk_implied <= 1'b1;
  end

  // ===========================================================================
  // Finish stage
  // ===========================================================================

  // The finish stage waits for room for its gate message and timer command.
  // Nothing else writes a row or a link in its cycle, because no issue record
  // is picked while it is full or about to fill.
  assign finish_go = fin_valid && block_count == '0 && tmr_in_ready
      && !(c_bound && c_rec.qpn == fin_key);

  assign implied_set = finish_go && fin_job == JOB_ACK && walk_implied
      && !row_finish.mode.run.ignore;
  assign ack_cancel = nak_pass || implied_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fin_done <= 1'b0;
    else fin_done <= finish_go;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
      fin_job   <= JOB_APPEND;
      fin_key   <= '0;
    end else begin
      if (w_stop) begin
        fin_valid <= 1'b1;
        fin_job   <= job;
        fin_key   <= row_key;
      end else if (finish_go) begin
        fin_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_stop) begin
      fin_is_rsp      <= walk_is_rsp;
      fin_rel_horizon <= rel_horizon;
    end
    if (w_stop || decide_rec) row_q <= row_w;
    else if (finish_go) row_q <= row_finish;
    if (state == ST_TRUNC) horizon_q <= horizon_new;
  end

  // ACK queue records completed in this cycle
  logic decide_pop;
  logic finish_pop;
  logic release_pop;

  assign decide_pop  = decide_done;
  assign finish_pop  = finish_go && fin_job == JOB_ACK && !implied_set;
  assign release_pop = state == ST_RELEASE && rec_nak;
  assign ack_pops    = 2'(decide_pop) + 2'(finish_pop) + 2'(take_junk) + 2'(release_pop);

  assign cfg_pop  = c_write && c_rec.job == JOB_CONFIG || state == ST_RELEASE && rec_cfg;
  assign err_pop  = state == ST_RELEASE && rec_err;
  assign fire_pop = state == ST_DECIDE && job == JOB_FIRE || state == ST_RELEASE && rec_fire;

  // ===========================================================================
  // Free list
  // ===========================================================================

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
      if (c_entry && alloc_popped) free_head <= link_rdata;
      if (finish_go && retired_any) begin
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
  assign flush_hit = c_known && row_rdata.state == QPS_ERROR;
  assign flush_match = row_rdata.mode.fail.cause.valid
      && row_rdata.mode.fail.cause.wqe_idx == flush_q.wqe_idx;
  assign cmpl_push = retire && retire_done || c_flush && flush_hit;
  assign cmpl_room = cmpl_count < CMPL_CNT_W'(CMPL_DEPTH);

  always_comb begin
    cmpl_in          = '0;
    cmpl_in.qpn      = row_key;
    cmpl_in.cqn      = row_w.cqn;
    cmpl_in.wqe_idx  = retire_entry.wqe_idx;
    cmpl_in.opcode   = 8'(retire_entry.op);
    cmpl_in.status   = 8'(CST_SUCCESS);
    cmpl_in.syndrome = '0;
    if (c_flush) begin
      cmpl_in.qpn      = c_rec.qpn;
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
      credit_ret_valid <= finish_go && rel_una != '0 || state == ST_TRUNC && discard != '0;
      credit_ret <= (state == ST_TRUNC) ? discard : CRED_W'(rel_una);
    end
  end

  // ===========================================================================
  // Timer commands, scheduler blocking and statistics
  // ===========================================================================

  logic tmr_cmd_valid;
  logic tmr_active;
  logic config_unblock;

  // A context WRITE lifts the block of a QP left in error or in an RNR wait.
  assign config_unblock = c_write && c_rec.job == JOB_CONFIG && !cfg_head.modify
      && list_was_empty && c_known
      && (row_rdata.state == QPS_ERROR || row_rdata.retry.rnr_wait);

  // The row stage and the finish stage never report in one cycle.
  assign event_qpn = (c_write || c_flush) ? c_rec.qpn : (fin_valid ? fin_key : row_key);

  lyr_rtx_notify #(
      .CFG       (CFG),
      .row_t     (qp_row_t),
      .tmr_cmd_t (tmr_cmd_t),
      .tmr_fire_t(tmr_fire_t),
      .stat_ev_t (stat_ev_t)
  ) u_notify (
      .clk             (clk),
      .rst_n           (rst_n),
      .prescale        (glb_cfg.prescale),
      .issue_write     (c_entry),
      .finish_ack      (finish_go && fin_job == JOB_ACK),
      .step_trunc      (state == ST_TRUNC),
      .walk_ack        (job == JOB_ACK),
      .rec_kind        (rec_kind),
      .event_qpn       (event_qpn),
      .issue_row       (row_rdata),
      .walk_row        (row_w),
      .row_q           (row_q),
      .row_finish      (row_finish),
      .list_was_empty  (list_was_empty),
      .known_q         (c_known),
      .rel_una         (rel_una),
      .discard         (discard),
      .fire_write      (fire_write),
      .move_error      (move_error),
      .move_reset      (move_reset),
      .trunc_keep      (trunc_keep),
      .rec_code        (rec_syndrome[4:0]),
      .config_unblock  (config_unblock),
      .gate_after_issue(gate_after_issue),
      .gate_after_walk (gate_after_walk),
      .decide_ack      (decide_ack),
      .decide_rec      (decide_rec),
      .decide_check    (decide_check),
      .walk_drop       (walk_drop),
      .rec_drop        (rec_drop),
      .rec_is_nak      (rec_is_nak),
      .state_drop      (state_drop),
      .bad_rsp         (bad_rsp),
      .cause_valid     (cause_new.valid),
      .cause_status    (cause_new.status),
      .err_psn         (err_psn),
      .nak_settled     (nak_settled),
      .take_junk       (take_junk),
      .implied         (implied),
      .rd_err_taken    (rd_err_valid && rd_err_ready),
      .take_other      (take_other),
      .tmr_in_ready    (tmr_in_ready),
      .tmr_cmd_valid   (tmr_cmd_valid),
      .tmr_active      (tmr_active),
      .fire_valid      (tmr_fire_valid),
      .fire            (tmr_fire),
      .fire_ready      (tmr_fire_ready),
      .block_valid     (block_valid),
      .block_qpn       (block_qpn),
      .block_set       (block_set),
      .block_read      (block_read),
      .block_count     (block_count),
      .stat_ev         (stat_ev)
  );

  assign room = block_count == '0 && tmr_in_ready;

  // ===========================================================================
  // Activity
  // ===========================================================================

  assign active = state != ST_IDLE || c_valid || b_valid || fin_valid || queued || cmpl_valid
      || credit_ret_valid || walk_busy || hold_valid || stat_ev != '0 || hold_busy
      || tmr_cmd_valid || tmr_active || block_count != '0 || table_we || links_we;

  logic unused_inputs;
  assign unused_inputs = ^{cause_new.syndrome, cause_new.wqe_idx, cfg_head_valid, ack_head_valid,
      ack_head.bth_opcode, ack_next.bth_opcode, retire_entry.slots, retire_entry.first_psn,
      cmpl_in_ready, hold_held, head_entry.done, head_entry.last_psn, head_entry.head.first_psn,
      head_entry.head.slots, cfg_head.qpn, iss_head.qpn, c_iss.qpn, ack_head.qpn, err_head.qpn,
      fire_head, flush_q.slots, flush_q.qpn, row_q.max_rd, glb_cfg.enable, glb_cfg.src_mac,
      glb_cfg.ttl, source.qpn, source.bth_opcode};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh <= CNT_W'(ENTRIES) && free_len <= fresh)
  else $error("lyr_rtx: free list count out of range");

  a_entry_for_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pick_enable && room && iss_head_valid && !entry_avail && !take_cfg
          && (iss_head.kind == ISS_MESSAGE || iss_head.kind == ISS_READ
          || iss_head.kind == ISS_REPLAY && iss_head.wqe_op == 2'(WQE_READ))))
  else $error("lyr_rtx: no tracking entry for an issue record");

  a_append_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_rec.job == JOB_APPEND && c_known |-> c_iss.first_psn == row_rdata.nxt)
  else
    $error(
        "lyr_rtx: message of QP %0d starts at PSN %0h, expected %0h",
        c_rec.qpn,
        c_iss.first_psn,
        row_rdata.nxt
    );

  a_extend_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_extend |-> c_known && row_rdata.tail_entry.op == 2'(WQE_READ)
          && row_rdata.tail_entry.wqe_idx == c_iss.wqe_idx && c_iss.first_psn == row_rdata.nxt)
  else $error("lyr_rtx: Read extension of QP %0d without an open Read", c_rec.qpn);

  a_known_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_rec.job == JOB_APPEND |-> c_known && row_rdata.state != QPS_ERROR)
  else $error("lyr_rtx: issue record for QP %0d, unconfigured or in error", c_rec.qpn);

  a_cmpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |-> cmpl_in_ready)
  else $error("lyr_rtx: completion queue overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_go |-> rel_una <= PSN_W'(CFG.psn_credits))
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
    else row_fresh <= row_re;
  end

  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> row_fresh)
  else $error("lyr_rtx: QP %0d row used without a read", c_rec.qpn);

  // one record per QP in the pipeline, so no row read misses a write
  a_row_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_row |-> (pick_match & (take_ack ? FLIGHT_ROW_READ : 4'b1111)) == '0)
  else $error("lyr_rtx: QP %0d picked with a record of it in the pipeline", pick_qpn);

  a_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cfg || take_rec || take_fire || take_flush |-> pipe_empty)
  else $error("lyr_rtx: record that runs alone picked with the pipeline busy");

  a_row_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {c_write, flush_write, fire_write, state == ST_TRUNC, finish_go}
  ))
  else $error("lyr_rtx: two QP table writes in one cycle");

  a_pool_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        take_append,
        c_extend,
        walk_read,
        search_read,
        state == ST_HEAD,
        state == ST_TRUNC && trunc_reopen
      }
  ))
  else $error("lyr_rtx: two pool accesses in one cycle");

  a_link_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pop_read, walk_read, search_read, state == ST_HEAD}
  ))
  else $error("lyr_rtx: two link reads in one cycle");

  a_link_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tail_link, state == ST_TRUNC && chain_any, finish_go && retired_any}
  ))
  else $error("lyr_rtx: two link writes in one cycle");

  a_free_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_append || take_extend) |-> !c_entry && !finish_go && !fin_valid)
  else $error("lyr_rtx: free-list pop meets another free-list update");

  a_walk_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n) first_read |-> !fin_valid || finish_go)
  else $error("lyr_rtx: walk started before the finish stage used the last result");

  a_bound_free :
  assert property (@(posedge clk) disable iff (!rst_n) c_bound |-> !b_valid || handoff)
  else $error("lyr_rtx: bound stage full when the row stage passed a record");

  a_cancel_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_cancel |-> !handoff && !(b_valid && b_rec.job != JOB_ACK)
          && !(c_bound && c_rec.job != JOB_ACK))
  else $error("lyr_rtx: cancel met a record that is not an acknowledgement");

  a_nak_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) nak_pass |-> !fin_valid)
  else $error("lyr_rtx: NAK of QP %0d passed with an older record in the finish stage", row_key);

  a_enter_kept :
  assert property (@(posedge clk) disable iff (!rst_n) enter_ack |-> !ack_cancel)
  else $error("lyr_rtx: ACK record of QP %0d cancelled as it entered the walk", b_rec.qpn);

  // records of one QP reach the walk in pick order, after the last one's finish
  a_qp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff |-> !(fin_valid && fin_key == b_rec.qpn)
          && !(state != ST_IDLE && row_key == b_rec.qpn))
  else $error("lyr_rtx: record of QP %0d passed its predecessor", b_rec.qpn);
`endif

endmodule
