// =============================================================================
// lyr_rtx_recover.sv : rewind of a held QP's send state
// =============================================================================

module lyr_rtx_recover
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      row_t       = logic,
    parameter  type      entry_t     = logic,
    parameter  type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter  type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter  type      wqe_flush_t = lyr_pkg::wqe_flush_t,
    localparam int       PTR_W       = $clog2(CFG.track_entries),
    localparam int       CNT_W       = $clog2(CFG.track_entries + 1)
) (
    input logic clk,
    input logic rst_n,

    // engine steps
    input  logic             step_head,
    input  logic             step_ctx,
    input  logic             step_rewind,
    input  logic             step_apply,
    input  logic [QPN_W-1:0] row_key,
    input  row_t             row_q,
    output logic             ctx_rsp,
    output logic             apply_done,

    // head entry read
    input entry_t             pool_rdata,
    input logic   [PTR_W-1:0] link_rdata,

    // list truncation
    output row_t                row_rewound,
    output entry_t              head_entry,
    output logic                keep,
    output logic                reopen,
    output logic                chain_any,
    output logic   [ PTR_W-1:0] chain_start,
    output logic   [ CNT_W-1:0] chain_count,
    output logic   [CRED_W-1:0] discard,

    // QP context, read-modify-write of held QPs
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    // prefetch, slot flush and refetch
    output logic       flush_valid,
    output wqe_flush_t flush,
    input  logic       flush_ready
);

  // After the retirement walk the list head holds the rewind PSN, which is the
  // oldest unacknowledged one. The head stays if the rewind lands inside its
  // message, and everything behind it goes back to the free list at once.
  typedef struct packed {
    logic              keep;
    logic              reopen;       // a kept Read takes its further requests again
    logic              chain_any;
    logic [PTR_W-1:0]  chain_start;
    logic [CNT_W-1:0]  chain_count;
    logic [CRED_W-1:0] discard;
    logic [LEN_W-1:0]  msg_ofs;
  } rewind_t;

  logic    [PTR_W-1:0] head_next;
  logic                head_load;
  logic    [PSN_W-1:0] head_ofs;
  logic    [PSN_W-1:0] head_last_plus;
  logic                head_ofs_ok;
  logic                ctx_sent;
  qpc_t                rsp_word;
  qpc_t                ctx_word;
  qpc_t                ctx_rewound;
  rewind_t             rewind;
  rewind_t             rewind_next;
  logic                apply_qpc_done;
  logic                apply_flush_done;

  // ===========================================================================
  // Head entry and context read
  // ===========================================================================

  assign ctx_rsp = step_ctx && ctx_sent && qpc_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_load   <= 1'b0;
      head_ofs_ok <= 1'b0;
      ctx_sent    <= 1'b0;
    end else begin
      head_load   <= step_head;
      head_ofs_ok <= head_load;
      if (!step_ctx) ctx_sent <= 1'b0;
      else if (qpc_req_valid && qpc_req_ready) ctx_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_entry <= pool_rdata;
      head_next  <= link_rdata;
    end
    if (head_ofs_ok) begin
      head_ofs       <= row_q.una - head_entry.head.first_psn;
      head_last_plus <= head_entry.last_psn + 1'b1;
    end
    if (ctx_rsp) begin
      ctx_word <= rsp_word;
      rewind   <= rewind_next;
    end
  end

  assign rsp_word = qpc_rsp.rdata;

  // ===========================================================================
  // Rewind
  // ===========================================================================

  always_comb begin
    rewind_next             = '0;
    rewind_next.keep        = head_ofs != '0;
    rewind_next.reopen      = rewind_next.keep && head_entry.head.op == 2'(WQE_READ);
    rewind_next.chain_any   = !rewind_next.keep || row_q.head != row_q.tail;
    rewind_next.chain_start = rewind_next.keep ? head_next : row_q.head;
    rewind_next.chain_count = rewind_next.keep ? row_q.count - 1'b1 : row_q.count;
    rewind_next.discard     = CRED_W'(rsp_word.send.psn - row_q.una);
    rewind_next.msg_ofs     = LEN_W'(head_ofs) << mtu_shift(row_q.pmtu);
  end

  assign keep        = rewind.keep;
  assign reopen      = rewind.reopen;
  assign chain_any   = rewind.chain_any;
  assign chain_start = rewind.chain_start;
  assign chain_count = rewind.chain_count;
  assign discard     = rewind.discard;

  always_comb begin
    row_rewound       = row_q;
    row_rewound.nxt   = row_q.una;
    row_rewound.empty = 1'b1;
    row_rewound.count = '0;
    if (rewind.keep) begin
      row_rewound.tail       = row_q.head;
      row_rewound.tail_entry = head_entry.head;
      row_rewound.empty      = 1'b0;
      row_rewound.count      = CNT_W'(1);
      if (!rewind.reopen) row_rewound.nxt = head_last_plus;
    end
  end

  always_comb begin
    ctx_rewound              = ctx_word;
    ctx_rewound.send.psn     = row_q.una;
    ctx_rewound.send.wqe_idx = head_entry.head.wqe_idx;
    ctx_rewound.send.msg_ofs = rewind.msg_ofs;
    ctx_rewound.send.sge_idx = '0;
    ctx_rewound.send.sge_ofs = rewind.msg_ofs;
  end

  // ===========================================================================
  // Context write and prefetch flush, in either order
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_qpc_done   <= 1'b0;
      apply_flush_done <= 1'b0;
    end else if (!step_apply) begin
      apply_qpc_done   <= 1'b0;
      apply_flush_done <= 1'b0;
    end else begin
      if (qpc_req_valid && qpc_req_ready) apply_qpc_done <= 1'b1;
      if (flush_valid && flush_ready) apply_flush_done <= 1'b1;
    end
  end

  assign apply_done = (apply_qpc_done || (qpc_req_valid && qpc_req_ready))
      && (apply_flush_done || (flush_valid && flush_ready));

  always_comb begin
    qpc_req_valid = 1'b0;
    qpc_req       = '0;
    qpc_req.qpn   = row_key;
    if (step_ctx && !ctx_sent) begin
      qpc_req_valid = 1'b1;
      qpc_req.op    = QPC_READ;
    end
    if (step_apply && !apply_qpc_done) begin
      qpc_req_valid = 1'b1;
      qpc_req.op    = QPC_WRITE;
      qpc_req.wdata = ctx_rewound;
    end
  end

  assign flush_valid = step_apply && !apply_flush_done;
  assign flush.qpn   = row_key;
  assign flush.idx   = head_entry.head.wqe_idx;
  assign flush.mode  = FLUSH_REWIND;

  logic unused_inputs;
  assign unused_inputs = ^{ctx_word.send, qpc_rsp.qpn, head_entry.done};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctx_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp |-> !head_load && !head_ofs_ok)
  else $error("lyr_rtx_recover: QP context returned before the head entry was ready");

  a_rewind_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_rewind |-> rewind.discard <= CRED_W'(CFG.psn_credits))
  else $error("lyr_rtx_recover: rewind discards %0d PSNs", rewind.discard);

  a_rewind_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_rewind |-> row_q.count != '0 && !row_q.empty)
  else $error("lyr_rtx_recover: rewind of an empty list");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_rsp_valid |-> step_ctx && ctx_sent)
  else $error("lyr_rtx_recover: QP context response with no read outstanding");

  a_qpc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qpc_req_valid && !qpc_req_ready |=> qpc_req_valid && $stable(
      qpc_req
  ))
  else $error("lyr_rtx_recover: QP context request changed while waiting");

  a_flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid && !flush_ready |=> flush_valid && $stable(
      flush
  ))
  else $error("lyr_rtx_recover: flush request changed while waiting");
`endif

endmodule
