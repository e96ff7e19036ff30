// =============================================================================
// lyr_qpc_store.sv : QP context RAM with checkout buffer
// =============================================================================

module lyr_qpc_store
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG     = LYR_CFG,
    parameter int       CLIENTS = 4,
    parameter type      req_t   = lyr_pkg::qpc_req_t,
    parameter type      rsp_t   = lyr_pkg::qpc_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // 0 checkout and response reads, 1 check-in, 2 retransmit, 3 registers
    input  logic [CLIENTS-1:0] req_valid,
    input  req_t               req      [CLIENTS],
    output logic [CLIENTS-1:0] req_ready,
    output logic [CLIENTS-1:0] rsp_valid,
    output rsp_t               rsp      [CLIENTS],

    output logic ram_access
);

  localparam int ENTRIES = CFG.checkout;
  localparam int ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int SEND_W = $bits(send_state_t);
  localparam int STATIC_W = QPC_W - SEND_W;
  localparam int LANES = 2;
  localparam int LANE_W = QPC_W / LANES;

  if (CLIENTS < 2) begin : g_bad_clients
    $error("lyr_qpc_store: clients 0 and 1 are checkout and check-in");
  end

  if (SEND_W > LANE_W || QPC_W % LANES != 0) begin : g_bad_lanes
    $error("lyr_qpc_store: the send state does not fit the upper lane");
  end

  // ===========================================================================
  // State
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic [CLIENT_W-1:0] client;
    qpc_op_e             op;
    qpc_part_e           part;
    logic [QPN_W-1:0]    qpn;
  } stage1_t;

  typedef struct packed {
    logic                valid;     // a response is due
    logic [CLIENT_W-1:0] client;
    logic [QPN_W-1:0]    qpn;
    logic                from_ram;
    logic                fill;      // checkout miss, load the entry
    logic [ENTRY_W-1:0]  entry;
  } stage2_t;

  logic                   ready_en;

  stage1_t                s1;
  logic    [   QPC_W-1:0] s1_wdata;
  logic    [ ENTRIES-1:0] s1_match;
  stage2_t                s2;

  logic    [ ENTRIES-1:0] entry_valid;
  logic    [ ENTRIES-1:0] entry_filling;
  logic    [   QPN_W-1:0] entry_qpn     [ENTRIES];
  logic    [   QPC_W-1:0] entry_word    [ENTRIES];

  logic                   rsp_pulse     [CLIENTS];
  logic    [   QPN_W-1:0] rsp_qpn;
  logic    [   QPC_W-1:0] rsp_data;

  logic                   ram_ce;
  logic                   ram_we;
  logic    [   LANES-1:0] write_lanes;
  logic    [   LANES-1:0] ram_lanes;
  logic    [   QPC_W-1:0] ram_wdata;
  logic    [   QPC_W-1:0] ram_rdata;

  // ===========================================================================
  // Stage 0: arbitration
  // ===========================================================================

  // The retransmit unit and the registers keep one request in flight each and
  // come first. Checkout and check-in alternate when both wait, so neither can
  // starve and a checkout waits at most one cycle behind a check-in.

  logic    [ ENTRIES-1:0] entry_free;
  logic                   free_one;
  logic                   free_two;
  logic                   room;
  logic                   advance;
  logic                   stall;
  logic    [ CLIENTS-1:0] eligible;
  logic    [ CLIENTS-1:0] grant;
  logic    [CLIENT_W-1:0] grant_idx;
  logic                   seg_won_last;
  logic                   seg_first;

  assign entry_free = ~entry_valid;
  assign free_one   = |entry_free;
  assign free_two   = |(entry_free & (entry_free - 1'b1));

  // a checkout waiting in stage 1 may take one of the free entries
  assign room       = (s1.valid && s1.op == QPC_CHECKOUT) ? free_two : free_one;

  assign advance    = ready_en && !stall;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      eligible[c] = req_valid[c] && (req[c].op != QPC_CHECKOUT || room);
    end
  end

  assign seg_first = !seg_won_last || !eligible[1];

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    if (eligible[0] && seg_first) begin
      grant     = CLIENTS'(1);
      grant_idx = '0;
    end else if (eligible[1]) begin
      grant     = CLIENTS'(2);
      grant_idx = CLIENT_W'(1);
    end
    for (int c = CLIENTS - 1; c >= 2; c--) begin
      if (eligible[c]) begin
        grant     = CLIENTS'(1) << c;
        grant_idx = CLIENT_W'(c);
      end
    end
  end

  assign req_ready = advance ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en     <= 1'b0;
      seg_won_last <= 1'b0;
    end else begin
      ready_en <= 1'b1;
      if (advance && grant[0]) seg_won_last <= 1'b1;
      else if (advance && grant[1]) seg_won_last <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
    end else if (advance) begin
      s1.valid  <= |grant;
      s1.client <= grant_idx;
      s1.op     <= req[grant_idx].op;
      s1.part   <= req[grant_idx].part;
      s1.qpn    <= req[grant_idx].qpn;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && |grant) s1_wdata <= req[grant_idx].wdata;
  end

  // ===========================================================================
  // Stage 1: checkout buffer and RAM access
  // ===========================================================================

  logic [ ENTRIES-1:0] hit_vec;
  logic                hit;
  logic [ ENTRY_W-1:0] hit_idx;
  logic [ ENTRY_W-1:0] alloc_idx;
  logic                serve;
  logic                is_read;
  logic                is_write;
  logic                is_checkout;
  logic                is_checkin;
  logic [STATIC_W-1:0] hit_static;

  assign hit_vec = s1_match;

  always_comb begin
    hit_idx    = '0;
    alloc_idx  = '0;
    hit_static = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (hit_vec[e]) hit_idx = ENTRY_W'(e);
      hit_static |= entry_word[e][STATIC_W-1:0] & {STATIC_W{hit_vec[e]}};
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (entry_free[e]) alloc_idx = ENTRY_W'(e);
    end
  end

  assign hit         = |hit_vec;

  // An entry still waiting for its RAM data is never read or merged. The
  // request waits one cycle, until the fill in stage 2 has landed.
  assign stall       = s1.valid && |(hit_vec & entry_filling);

  assign serve       = s1.valid && !stall;
  assign is_read     = s1.op == QPC_READ;
  assign is_write    = s1.op == QPC_WRITE;
  assign is_checkout = s1.op == QPC_CHECKOUT;
  assign is_checkin  = s1.op == QPC_CHECKIN;

  // Early lookup
  //
  // Each client's QP is searched for a cycle ahead, against the entries as they
  // were before this cycle's stage 1 update. An entry that stage 1 frees is
  // masked out, and one that it allocates matches when the two QPs are equal.
  // A stall allocates and frees nothing, so a stalled request keeps its vector.

  logic [ENTRIES-1:0] req_match  [CLIENTS];
  logic [CLIENTS-1:0] req_same;
  logic [ENTRIES-1:0] alloc_take;
  logic [ENTRIES-1:0] free_take;
  logic [ENTRIES-1:0] match_next;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        req_match[c][e] = entry_valid[e] && entry_qpn[e] == req[c].qpn;
      end
      req_same[c] = req[c].qpn == s1.qpn;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      alloc_take[e] = serve && is_checkout && !hit && alloc_idx == ENTRY_W'(e);
      free_take[e]  = serve && is_checkin && hit_vec[e];
    end
    match_next = (req_match[grant_idx] & ~free_take) | (alloc_take & {ENTRIES{req_same[grant_idx]}});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_match <= '0;
    end else if (advance) begin
      s1_match <= match_next;
    end
  end

  // lanes of a write, upper lane for the send half
  always_comb begin
    unique case (s1.part)
      QPC_PART_SEND:  write_lanes = 2'b10;
      QPC_PART_STATE: write_lanes = 2'b01;
      default:        write_lanes = 2'b11;
    endcase
  end

  // A check-in that misses has no word to merge into, so it is dropped. The
  // write data does not wait for the stall decision.
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_wdata = is_checkin ? {s1_wdata[QPC_W-1:STATIC_W], hit_static} : s1_wdata;
    if (serve) begin
      unique case (s1.op)
        QPC_READ, QPC_CHECKOUT: ram_ce = !hit;
        QPC_WRITE: begin
          ram_ce = 1'b1;
          ram_we = 1'b1;
        end
        QPC_CHECKIN: begin
          ram_ce = hit;
          ram_we = 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign ram_lanes = !ram_we ? '0 : is_write ? write_lanes : '1;

  lyr_ram_1p #(
      .DEPTH(CFG.num_qp),
      .WIDTH(QPC_W),
      .LANES(LANES)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_lanes),
      .addr (s1.qpn),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
    end else begin
      s2.valid    <= serve && (is_read || is_checkout);
      s2.client   <= s1.client;
      s2.qpn      <= s1.qpn;
      s2.from_ram <= !hit;
      s2.fill     <= serve && is_checkout && !hit;
      s2.entry    <= hit ? hit_idx : alloc_idx;
    end
  end

  // ===========================================================================
  // Checkout entries
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= '0;
      entry_filling <= '0;
      for (int e = 0; e < ENTRIES; e++) entry_qpn[e] <= '0;
    end else begin
      if (s2.fill) entry_filling[s2.entry] <= 1'b0;
      if (serve && is_checkout && !hit) begin
        entry_valid[alloc_idx]   <= 1'b1;
        entry_filling[alloc_idx] <= 1'b1;
        entry_qpn[alloc_idx]     <= s1.qpn;
      end
      if (serve && is_checkin && hit) entry_valid[hit_idx] <= 1'b0;
    end
  end

  // A fill and a write in the same cycle never meet on one entry. A write
  // replaces only its own lanes of the entry, as in the RAM.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (s2.fill && s2.entry == ENTRY_W'(e)) begin
        entry_word[e] <= ram_rdata;
      end else if (serve && is_write && hit_vec[e]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (write_lanes[lane]) begin
            entry_word[e][lane*LANE_W+:LANE_W] <= s1_wdata[lane*LANE_W+:LANE_W];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: responses
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CLIENTS; c++) rsp_pulse[c] <= 1'b0;
      rsp_qpn    <= '0;
      ram_access <= 1'b0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        rsp_pulse[c] <= s2.valid && s2.client == CLIENT_W'(c);
      end
      if (s2.valid) rsp_qpn <= s2.qpn;
      ram_access <= ram_ce;
    end
  end

  always_ff @(posedge clk) begin
    if (s2.valid) rsp_data <= s2.from_ram ? ram_rdata : entry_word[s2.entry];
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      rsp_valid[c] = rsp_pulse[c];
      rsp[c]       = '0;
      rsp[c].qpn   = rsp_qpn;
      rsp[c].rdata = rsp_data;
    end
  end

  logic rsp_any;

  always_comb begin
    rsp_any = 1'b0;
    for (int c = 0; c < CLIENTS; c++) rsp_any |= rsp_pulse[c];
  end

  assign active = s1.valid || s2.valid || s2.fill || rsp_any || ram_access;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar i = 0; i < ENTRIES; i++) begin : g_unique
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_one_entry_per_qp :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_valid[i] && entry_valid[j] && entry_qpn[i] == entry_qpn[j]))
      else $error("lyr_qpc_store: two checkout entries for QP %0d", entry_qpn[i]);
    end
  end

  logic [ENTRIES-1:0] search_vec;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) search_vec[e] = entry_valid[e] && entry_qpn[e] == s1.qpn;
  end

  a_early_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) s1.valid |-> s1_match == search_vec)
  else $error("lyr_qpc_store: early lookup of QP %0d disagrees with the buffer", s1.qpn);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_valid & req_ready))
  else $error("lyr_qpc_store: more than one request accepted");

  a_access_processed :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ce |-> serve)
  else $error("lyr_qpc_store: RAM enabled without a request");

  a_checkin_hits :
  assert property (@(posedge clk) disable iff (!rst_n) serve && is_checkin |-> hit)
  else $error("lyr_qpc_store: check-in of QP %0d that is not checked out", s1.qpn);

  a_checkout_room :
  assert property (@(posedge clk) disable iff (!rst_n) serve && is_checkout && !hit |-> free_one)
  else $error("lyr_qpc_store: checkout without a free entry");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_part
    a_write_part_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[c] && req[c].op == QPC_WRITE
        |-> req[c].part inside {QPC_PART_ALL, QPC_PART_SEND, QPC_PART_STATE})
    else $error("lyr_qpc_store: client %0d write with unknown part %0d", c, req[c].part);
  end

  // lanes that a write to a checked-out QP leaves
  logic               kept_check;
  logic [ENTRY_W-1:0] kept_entry;
  logic [  LANES-1:0] kept_lanes;
  logic [  QPC_W-1:0] kept_word;
  logic               kept_changed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_check <= 1'b0;
    end else begin
      kept_check <= serve && is_write && hit;
      kept_entry <= hit_idx;
      kept_lanes <= write_lanes;
      kept_word  <= entry_word[hit_idx];
    end
  end

  always_comb begin
    kept_changed = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!kept_lanes[lane]) begin
        kept_changed |= entry_word[kept_entry][lane*LANE_W+:LANE_W] != kept_word[lane*LANE_W+:LANE_W];
      end
    end
  end

  a_write_keeps_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) kept_check |-> !kept_changed)
  else $error("lyr_qpc_store: write changed an unnamed lane of entry %0d", kept_entry);

  a_checkin_whole :
  assert property (@(posedge clk) disable iff (!rst_n) serve && is_checkin |-> ram_lanes == '1)
  else $error("lyr_qpc_store: check-in of QP %0d writes part of the word", s1.qpn);

  a_fill_filling :
  assert property (@(posedge clk) disable iff (!rst_n) s2.fill |-> entry_filling[s2.entry])
  else $error("lyr_qpc_store: fill of an entry that is not waiting");

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic [QPN_W-1:0] pending_qpn [$];
    logic             expect_any;
    logic [QPN_W-1:0] expect_qpn;
    req_t             req_seen;
    req_t             req_last;
    logic             was_waiting;

    assign req_seen = req[c];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        was_waiting <= 1'b0;
      end else begin
        was_waiting <= req_valid[c] && !req_ready[c];
        req_last    <= req_seen;
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_qpn.delete();
      end else begin
        if (rsp_valid[c] && pending_qpn.size() != 0) void'(pending_qpn.pop_front());
        if (req_valid[c] && req_ready[c] && (req[c].op == QPC_READ || req[c].op == QPC_CHECKOUT)) begin
          pending_qpn.push_back(req[c].qpn);
        end
      end
    end

    always_comb begin
      expect_any = pending_qpn.size() != 0;
      expect_qpn = expect_any ? pending_qpn[0] : '0;
    end

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_waiting |-> req_valid[c] && req_seen == req_last)
    else $error("lyr_qpc_store: client %0d request changed while waiting", c);

    a_rsp_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[c] |-> expect_any && rsp[c].qpn == expect_qpn)
    else $error("lyr_qpc_store: client %0d response does not match a request", c);
  end
`endif

endmodule
