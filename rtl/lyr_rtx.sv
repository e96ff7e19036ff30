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
    parameter type      cmpl_t      = lyr_pkg::cmpl_t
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

    // QP context, read-modify-write of held QPs
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    // completions
    output logic  cmpl_valid,
    output cmpl_t cmpl,
    input  logic  cmpl_ready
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
  localparam int LIST_W = 2 * PSN_W + 2 * PTR_W + 1;
  localparam int SPARE_W = ROW_W - CFG_FIELDS_W - LIST_W - $bits(entry_head_t);

  // The tail entry's fixed fields sit in the row, so extending a Read writes
  // the pool without reading it first.
  typedef struct packed {
    logic [SPARE_W-1:0] spare;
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
  // Input queues
  // ===========================================================================

  logic                                 ready_en;

  logic                                 iss_push;
  logic                                 iss_in_ready;
  logic                                 iss_head_valid;
  issue_rec_t                           iss_head;
  logic                                 iss_pop;

  logic                                 ack_push;
  logic                                 ack_in_ready;
  logic                                 ack_head_valid;
  ack_rec_t                             ack_head;
  logic                                 ack_pop;

  logic                                 cfg_push;
  logic                                 cfg_in_ready;
  logic                                 cfg_head_valid;
  rtx_cfg_t                             cfg_head;
  logic                                 cfg_pop;

  logic       [$clog2(ISS_DEPTH+1)-1:0] iss_count_unused;
  logic       [$clog2(ACK_DEPTH+1)-1:0] ack_count_unused;
  logic       [$clog2(CFG_DEPTH+1)-1:0] cfg_count_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_en <= 1'b0;
    else ready_en <= 1'b1;
  end

  assign iss_ready     = iss_in_ready && ready_en;
  assign ack_ready     = ack_in_ready && ready_en;
  assign rtx_cfg_ready = cfg_in_ready && ready_en;
  assign iss_push      = iss_valid && iss_ready;
  assign ack_push      = ack_valid && ack_ready;
  assign cfg_push      = rtx_cfg_valid && rtx_cfg_ready;
  assign rd_err_ready  = ready_en;

  lyr_fifo #(
      .T    (issue_rec_t),
      .DEPTH(ISS_DEPTH)
  ) u_iss_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (iss_push),
      .in_data  (iss),
      .in_ready (iss_in_ready),
      .out_valid(iss_head_valid),
      .out_data (iss_head),
      .out_ready(iss_pop),
      .count    (iss_count_unused)
  );

  lyr_fifo #(
      .T    (ack_rec_t),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_push),
      .in_data  (ack),
      .in_ready (ack_in_ready),
      .out_valid(ack_head_valid),
      .out_data (ack_head),
      .out_ready(ack_pop),
      .count    (ack_count_unused)
  );

  lyr_fifo #(
      .T    (rtx_cfg_t),
      .DEPTH(CFG_DEPTH)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cfg_push),
      .in_data  (rtx_cfg),
      .in_ready (cfg_in_ready),
      .out_valid(cfg_head_valid),
      .out_data (cfg_head),
      .out_ready(cfg_pop),
      .count    (cfg_count_unused)
  );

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

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WRITE,
    ST_CHECK,
    ST_DECIDE,
    ST_WALK,
    ST_FINISH
  } state_e;

  typedef enum logic [1:0] {
    JOB_APPEND,
    JOB_EXTEND,
    JOB_CONFIG,
    JOB_ACK
  } job_e;

  state_e                state;
  job_e                  job;
  logic    [  QPN_W-1:0] row_key;
  qp_row_t               row_update;
  qp_row_t               row_finish;
  logic                  list_was_empty;
  logic                  walk_drop;
  logic                  window_hit;
  logic    [ NUM_QP-1:0] known;
  logic                  known_q;
  qp_row_t               row_q;
  logic    [  PSN_W-1:0] psn_plus;  // newest PSN of the record plus one

  // free list, threaded through the link RAM
  logic    [  PTR_W-1:0] free_head;
  logic    [  CNT_W-1:0] free_len;
  logic    [  CNT_W-1:0] fresh;  // entries never handed out yet
  logic    [  PTR_W-1:0] alloc_next;
  logic    [  PTR_W-1:0] alloc_ptr;
  logic                  alloc_popped;
  logic                  entry_avail;

  // acknowledgement window, relative to the oldest unacknowledged PSN
  logic    [  PSN_W-1:0] rel_psn;
  logic    [  PSN_W-1:0] rel_psn_plus;
  logic    [  PSN_W-1:0] rel_span;
  logic    [  PSN_W-1:0] una_minus_one;

  // events, counted until the recovery step gives them actions
  logic    [EVENT_W-1:0] cnt_drop;
  logic    [EVENT_W-1:0] cnt_nak;
  logic    [EVENT_W-1:0] cnt_implied;
  logic    [EVENT_W-1:0] cnt_rd_err;
  logic    [EVENT_W-1:0] cnt_hold_ack;

  // ===========================================================================
  // Record selection
  // ===========================================================================

  // Configuration goes first, so a QP is set up before its first issue record.
  // Issue records come next, so every issue record already queued is applied
  // before the next acknowledgement. The one exception is an append with no
  // free entry, which lets acknowledgements free some.

  logic                  is_nak;
  logic                  pick;
  logic                  iss_blocked;
  logic                  take_iss;
  logic                  take_append;
  logic                  take_extend;
  logic                  take_other;
  logic                  take_cfg;
  logic                  take_ack;
  logic                  take_nak;
  job_e                  pick_job;
  logic    [  QPN_W-1:0] pick_qpn;

  assign is_nak      = !ack_head.is_rd_rsp && ack_head.syndrome[7:5] != 3'd0;
  assign entry_avail = free_len != '0 || fresh != CNT_W'(ENTRIES);
  assign iss_blocked = iss_head.kind == ISS_MESSAGE && !entry_avail;

  // hold acknowledgements have no action until recovery holds QPs itself
  assign pick        = state == ST_IDLE;
  assign take_cfg    = pick && cfg_head_valid;
  assign take_iss    = pick && !take_cfg && iss_head_valid && !iss_blocked;
  assign take_append = take_iss && iss_head.kind == ISS_MESSAGE;
  assign take_extend = take_iss && iss_head.kind == ISS_READ;
  assign take_other  = take_iss && !take_append && !take_extend;
  assign take_ack    = pick && !take_cfg && !take_iss && ack_head_valid && !is_nak;
  assign take_nak    = pick && !take_cfg && !take_iss && ack_head_valid && is_nak;

  always_comb begin
    pick_job = JOB_ACK;
    if (take_cfg) pick_job = JOB_CONFIG;
    else if (take_append) pick_job = JOB_APPEND;
    else if (take_extend) pick_job = JOB_EXTEND;
  end

  always_comb begin
    pick_qpn = ack_head.qpn;
    if (take_cfg) pick_qpn = cfg_head.qpn;
    else if (take_iss) pick_qpn = iss_head.qpn;
  end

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
  assign first_read = state == ST_DECIDE && !walk_drop && walk_can_start;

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
    if (take_append || take_extend || take_cfg || take_ack) row_ce = 1'b1;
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
    end
  end

  // ===========================================================================
  // Engine sequencing
  // ===========================================================================

  assign walk_drop  = !known_q || row_q.state != QPS_RTS || row_q.empty || !window_hit;
  assign window_hit = rel_psn < rel_span;

  assign iss_pop    = take_other || (state == ST_WRITE && (job == JOB_APPEND || job == JOB_EXTEND));
  assign cfg_pop    = state == ST_WRITE && job == JOB_CONFIG;
  assign ack_pop    = take_nak || (state == ST_DECIDE && walk_drop) || state == ST_FINISH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      job     <= JOB_APPEND;
      row_key <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (take_ack) state <= ST_CHECK;
          else if (take_append || take_extend || take_cfg) state <= ST_WRITE;
        end
        ST_WRITE:  state <= ST_IDLE;
        ST_CHECK:  state <= ST_DECIDE;
        ST_DECIDE: begin
          if (walk_drop) state <= ST_IDLE;
          else if (first_read) state <= ST_WALK;
        end
        ST_WALK:   if (stop) state <= ST_FINISH;
        ST_FINISH: state <= ST_IDLE;
        default:   state <= ST_IDLE;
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
      alloc_ptr    <= '0;
      alloc_popped <= 1'b0;
    end else if (pick) begin
      known_q      <= known[pick_qpn];
      psn_plus     <= (take_iss ? iss_head.last_psn : ack_head.psn) + 1'b1;
      alloc_ptr    <= alloc_next;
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
    if (state == ST_CHECK) begin
      row_q         <= row_rdata;
      rel_psn       <= ack_head.psn - row_rdata.una;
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
      credit_ret_valid <= state == ST_FINISH && rel_una != '0;
      credit_ret       <= CRED_W'(rel_una);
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
      if (state == ST_DECIDE && walk_drop || bad_rsp) cnt_drop <= cnt_drop + 1'b1;
      if (take_nak) cnt_nak <= cnt_nak + 1'b1;
      if (implied) cnt_implied <= cnt_implied + 1'b1;
      if (rd_err_valid && rd_err_ready) cnt_rd_err <= cnt_rd_err + 1'b1;
      if (take_other) cnt_hold_ack <= cnt_hold_ack + 1'b1;
    end
  end

  // ===========================================================================
  // Recovery ports, idle in this step
  // ===========================================================================

  assign hold_valid    = 1'b0;
  assign hold          = '0;
  assign block_valid   = 1'b0;
  assign block_qpn     = '0;
  assign block_set     = 1'b0;
  assign qpc_req_valid = 1'b0;
  assign qpc_req       = '0;

  logic unused_inputs;
  assign unused_inputs = ^{glb_cfg, rd_err, qpc_req_ready, qpc_rsp_valid, qpc_rsp, cmpl_in_ready,
      ack_head.bth_opcode, retire_entry.slots, retire_entry.first_psn};

  assign active = state != ST_IDLE || iss_head_valid || ack_head_valid || cfg_head_valid
      || cmpl_valid || credit_ret_valid || walk_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh <= CNT_W'(ENTRIES) && free_len <= fresh)
  else $error("lyr_rtx: free list count out of range");

  a_entry_for_append :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick && iss_head_valid && iss_blocked))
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

  a_iss_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && !iss_ready |=> iss_valid)
  else $error("lyr_rtx: issue record withdrawn");
`endif

endmodule
