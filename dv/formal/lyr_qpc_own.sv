// =============================================================================
// lyr_qpc_own.sv : checkout buffer ownership and leak checks
// =============================================================================

module lyr_qpc_own
  import lyr_pkg::*;
#(
    parameter int ENTRIES = 2,
    parameter int QPS     = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] new_valid,
    input logic [3:0] new_write,
    input logic [1:0] new_qpn  [4]
);

  localparam int CLIENTS = 4;
  localparam int QP_W = $clog2(QPS);

  typedef struct packed {
    qpc_op_e         op;
    logic [QP_W-1:0] qp;
  } client_req_t;

  localparam lyr_cfg_t CFG = '{
      num_qp: LYR_CFG.num_qp,
      wqe_slots: LYR_CFG.wqe_slots,
      qp_slot_cap: LYR_CFG.qp_slot_cap,
      read_tags: LYR_CFG.read_tags,
      rob_regions: LYR_CFG.rob_regions,
      track_entries: LYR_CFG.track_entries,
      psn_credits: LYR_CFG.psn_credits,
      rsp_queue: LYR_CFG.rsp_queue,
      frame_fifo: LYR_CFG.frame_fifo,
      checkout: ENTRIES,
      num_cq: LYR_CFG.num_cq
  };

  // ===========================================================================
  // Clients
  // ===========================================================================

  // Client 0 checks out or reads, client 1 checks in, clients 2 and 3 read or
  // write. A request is held until accepted. A checkout names a QP that is not
  // checked out and a check-in one that is, as the scheduler's busy bit and the
  // segmenter guarantee.

  logic        [CLIENTS-1:0] req_valid;
  qpc_req_t                  req        [CLIENTS];
  logic        [CLIENTS-1:0] req_ready;
  logic        [CLIENTS-1:0] rsp_valid;
  qpc_rsp_t                  rsp        [CLIENTS];
  logic                      active;
  logic                      ram_access;

  logic        [    QPS-1:0] owned;
  logic        [    QPS-1:0] owned_next;
  logic        [CLIENTS-1:0] accept;
  qpc_op_e                   new_op     [CLIENTS];
  logic        [CLIENTS-1:0] new_legal;
  client_req_t               new_req    [CLIENTS];
  client_req_t               pending    [CLIENTS];

  assign accept = req_valid & req_ready;

  always_comb begin
    owned_next = owned;
    if (accept[0] && pending[0].op == QPC_CHECKOUT) owned_next[pending[0].qp] = 1'b1;
    if (accept[1]) owned_next[pending[1].qp] = 1'b0;
  end

  always_comb begin
    new_op[0] = new_write[0] ? QPC_READ : QPC_CHECKOUT;
    new_op[1] = QPC_CHECKIN;
    new_op[2] = new_write[2] ? QPC_WRITE : QPC_READ;
    new_op[3] = new_write[3] ? QPC_WRITE : QPC_READ;
    for (int c = 0; c < CLIENTS; c++) begin
      new_legal[c]  = new_valid[c];
      new_req[c].op = new_op[c];
      new_req[c].qp = QP_W'(new_qpn[c]);
    end
    if (new_op[0] == QPC_CHECKOUT && owned_next[new_qpn[0]]) new_legal[0] = 1'b0;
    if (!owned_next[new_qpn[1]]) new_legal[1] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owned <= '0;
    else owned <= owned_next;
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    lyr_formal_hold #(
        .T(client_req_t)
    ) u_hold (
        .clk      (clk),
        .rst_n    (rst_n),
        .new_valid(new_legal[c]),
        .new_data (new_req[c]),
        .valid    (req_valid[c]),
        .data     (pending[c]),
        .ready    (req_ready[c])
    );

    always_comb begin
      req[c]     = '0;
      req[c].op  = pending[c].op;
      req[c].qpn = QPN_W'(pending[c].qp);
    end
  end

  lyr_qpc_store #(
      .CFG    (CFG),
      .CLIENTS(CLIENTS)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .active    (active),
      .req_valid (req_valid),
      .req       (req),
      .req_ready (req_ready),
      .rsp_valid (rsp_valid),
      .rsp       (rsp),
      .ram_access(ram_access)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A QP has an entry exactly while it is checked out, except while its own
  // checkout or check-in waits in the RAM stage.
  logic [ENTRIES-1:0] entry_valid;
  logic               in_flight;
  logic [    QPS-1:0] held;
  logic [    QPS-1:0] moving;
  logic               unique_ok;
  logic               checkin_ok;
  logic               owner_ok;
  logic               range_ok;

  assign entry_valid = u_store.entry_valid;
  assign in_flight   = u_store.s1.valid &&
      (u_store.s1.op == QPC_CHECKOUT || u_store.s1.op == QPC_CHECKIN);

  always_comb begin
    held      = '0;
    moving    = '0;
    unique_ok = 1'b1;
    range_ok  = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e]) begin
        if (u_store.entry_qpn[e] < QPN_W'(QPS)) held[QP_W'(u_store.entry_qpn[e])] = 1'b1;
        else range_ok = 1'b0;
      end
      for (int other = e + 1; other < ENTRIES; other++) begin
        if (entry_valid[e] && entry_valid[other] && u_store.entry_qpn[e] == u_store.entry_qpn[other]) begin
          unique_ok = 1'b0;
        end
      end
    end
    if (in_flight) moving[QP_W'(u_store.s1.qpn)] = 1'b1;
  end

  assign checkin_ok = !(u_store.serve && u_store.is_checkin) || u_store.hit;
  assign owner_ok   = held == (owned ^ moving);

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (unique_ok);
      assert (checkin_ok);
      assert (owner_ok);
      assert (range_ok);
    end
  end
`else
  a_one_entry_per_qp :
  assert property (@(posedge clk) disable iff (!rst_n) unique_ok)
  else $error("lyr_qpc_own: two checkout entries for one QP");
  a_checkin_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n) checkin_ok)
  else $error("lyr_qpc_own: check-in of QP %0d found no entry", u_store.s1.qpn);
  a_entry_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owner_ok)
  else $error("lyr_qpc_own: entries %b disagree with checked-out QPs %b", held, owned);
  a_entry_known_qp :
  assert property (@(posedge clk) disable iff (!rst_n) range_ok)
  else $error("lyr_qpc_own: entry for a QP that was never checked out");
`endif

endmodule
