// =============================================================================
// lyr_rtx_recover.sv : rewind, error and reset moves of a held QP
// =============================================================================

module lyr_rtx_recover
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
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
    input  logic             step_search,
    input  logic             step_ctx,
    input  logic             step_trunc,
    input  logic             step_apply,
    input  logic             move_error,
    input  logic             move_reset,
    input  logic             replay_write,
    input  logic [PSN_W-1:0] horizon_write,
    input  logic [QPN_W-1:0] row_key,
    input  row_t             row_q,
    output logic             ctx_rsp,
    output logic             search_done,
    output logic             apply_done,

    // head entry and cause search reads
    input  entry_t              pool_rdata,
    input  logic   [ PTR_W-1:0] link_rdata,
    input  logic   [WIDX_W-1:0] cause_idx,
    output logic                search_read,
    output logic   [ PTR_W-1:0] search_addr,
    output logic   [ PSN_W-1:0] cause_psn,

    // list truncation
    output row_t                row_rewound,
    output entry_t              head_entry,
    output logic                keep,
    output logic                chain_any,
    output logic   [ PTR_W-1:0] chain_start,
    output logic   [ CNT_W-1:0] chain_count,
    output logic   [CRED_W-1:0] discard,
    output logic   [ PSN_W-1:0] live_psn,
    output logic   [WIDX_W-1:0] oldest_idx,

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
  // message, and everything behind it goes back to the free list at once. An
  // error or reset move gives the whole list back. An empty list has no head
  // entry, because the head step reads nothing for it.
  typedef struct packed {
    logic              keep;
    logic              chain_any;
    logic [PTR_W-1:0]  chain_start;
    logic [CNT_W-1:0]  chain_count;
    logic [CRED_W-1:0] discard;
    logic [LEN_W-1:0]  msg_ofs;
  } rewind_t;

  logic     [PTR_W-1:0] head_next;
  logic                 head_wait;
  logic                 head_load;
  logic     [PSN_W-1:0] head_ofs;
  logic     [PSN_W-1:0] head_last_plus;
  logic                 head_ofs_ok;
  logic                 ctx_sent;
  qpc_t                 rsp_word;
  qpc_t                 ctx_word;
  qpc_t                 ctx_rewound;
  qpc_t                 ctx_moved;
  rewind_t              rewind;
  rewind_t              rewind_next;
  logic                 is_move;
  logic                 apply_qpc_done;
  logic                 apply_flush_done;
  logic                 qpc_next_valid;
  qpc_req_t             qpc_next;

  assign is_move = move_error || move_reset;

  // ===========================================================================
  // Head entry and context read
  // ===========================================================================

  assign ctx_rsp = step_ctx && ctx_sent && qpc_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait   <= 1'b0;
      head_load   <= 1'b0;
      head_ofs_ok <= 1'b0;
      ctx_sent    <= 1'b0;
    end else begin
      head_wait   <= step_head;
      head_load   <= head_wait;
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
  // Cause search
  // ===========================================================================

  // A payload read error names its WQE, whose first PSN goes to the error log.
  // The list is followed from the head, one entry every three cycles.

  logic             search_wait;
  logic             search_check;
  logic [PTR_W-1:0] search_ptr;
  logic             search_hit;
  logic             search_end;

  assign search_read = step_search && !search_wait && !search_check && !row_q.empty;
  assign search_addr = search_ptr;
  assign search_hit  = search_check && pool_rdata.head.wqe_idx == cause_idx;
  assign search_end  = search_check && search_ptr == row_q.tail;
  assign search_done = step_search && (row_q.empty || search_hit || search_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_wait  <= 1'b0;
      search_check <= 1'b0;
      search_ptr   <= '0;
    end else if (step_head) begin
      search_wait  <= 1'b0;
      search_check <= 1'b0;
      search_ptr   <= row_q.head;
    end else begin
      search_wait  <= search_read;
      search_check <= search_wait;
      if (search_check) search_ptr <= link_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (search_done) cause_psn <= search_hit ? pool_rdata.head.first_psn : row_q.una;
  end

  // ===========================================================================
  // Rewind and moves
  // ===========================================================================

  always_comb begin
    rewind_next             = '0;
    rewind_next.keep        = !is_move && !row_q.empty && head_ofs != '0;
    rewind_next.chain_any   = !row_q.empty && (!rewind_next.keep || row_q.head != row_q.tail);
    rewind_next.chain_start = rewind_next.keep ? head_next : row_q.head;
    rewind_next.chain_count = rewind_next.keep ? row_q.count - 1'b1 : row_q.count;
    rewind_next.discard     = CRED_W'(rsp_word.send.psn - row_q.una);
    rewind_next.msg_ofs     = LEN_W'(head_ofs) << mtu_shift(row_q.pmtu);
  end

  assign keep        = rewind.keep;
  assign chain_any   = rewind.chain_any;
  assign chain_start = rewind.chain_start;
  assign chain_count = rewind.chain_count;
  assign discard     = rewind.discard;
  assign live_psn    = ctx_word.send.psn;
  assign oldest_idx  = row_q.empty ? ctx_word.send.wqe_idx : head_entry.head.wqe_idx;

  // A kept Read entry ends before the rewind PSN, so the repeated request
  // extends it again. Every Read at or past the rewind PSN is unsent until its
  // request goes out again, and a Read whose entry holds the rewind PSN owes
  // its next response there.
  always_comb begin
    row_rewound                    = row_q;
    row_rewound.nxt                = row_q.una;
    row_rewound.empty              = 1'b1;
    row_rewound.count              = '0;
    row_rewound.read_queue.tracked = '0;
    if (!row_q.empty && head_entry.head.op == 2'(WQE_READ)) begin
      row_rewound.read_queue.first[0] = row_q.una[READ_POS_W-1:0];
    end
    if (rewind.keep) begin
      row_rewound.tail       = row_q.head;
      row_rewound.tail_entry = head_entry.head;
      row_rewound.empty      = 1'b0;
      row_rewound.count      = CNT_W'(1);
      if (head_entry.head.op != 2'(WQE_READ)) row_rewound.nxt = head_last_plus;
    end
  end

  // With nothing tracked the rewind PSN is the live PSN, so the send state
  // stays at the live position.
  always_comb begin
    ctx_rewound = ctx_word;
    if (!row_q.empty) begin
      ctx_rewound.send.psn     = row_q.una;
      ctx_rewound.send.wqe_idx = head_entry.head.wqe_idx;
      ctx_rewound.send.msg_ofs = rewind.msg_ofs;
      ctx_rewound.send.sge_idx = '0;
      ctx_rewound.send.sge_ofs = rewind.msg_ofs;
    end
    if (replay_write) begin
      ctx_rewound.send.replay  = 1'b1;
      ctx_rewound.send.horizon = horizon_write;
    end
  end

  always_comb begin
    ctx_moved             = ctx_word;
    ctx_moved.state       = move_reset ? QPS_RESET : QPS_ERROR;
    ctx_moved.send.replay = 1'b0;
  end

  // ===========================================================================
  // Context write and prefetch flush, in either order
  // ===========================================================================

  // A move writes the QP state, which a MODIFY to ERROR or RESET leaves to it.
  // A rewind writes the send half alone, so a QP state written meanwhile by a
  // MODIFY to INIT, RTR or RTS is kept.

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

  // The request is offered from flops one cycle after it is formed, because the
  // write data built from the row register is too late for the port. Nothing
  // is formed while a request is offered, so an accepted one is not repeated.
  always_comb begin
    qpc_next_valid = 1'b0;
    qpc_next       = '0;
    qpc_next.qpn   = row_key;
    if (step_ctx && !ctx_sent && !head_wait && !head_load) begin
      qpc_next_valid = !qpc_req_valid;
      qpc_next.op    = QPC_READ;
    end
    if (step_apply && !apply_qpc_done) begin
      qpc_next_valid = !qpc_req_valid;
      qpc_next.op    = QPC_WRITE;
      qpc_next.part  = is_move ? QPC_PART_ALL : QPC_PART_SEND;
      qpc_next.wdata = is_move ? ctx_moved : ctx_rewound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpc_req_valid <= 1'b0;
      qpc_req       <= '0;
    end else begin
      if (qpc_next_valid) qpc_req <= qpc_next;
      qpc_req_valid <= qpc_req_valid ? !qpc_req_ready : qpc_next_valid;
    end
  end

  always_comb begin
    flush      = '0;
    flush.qpn  = row_key;
    flush.idx  = oldest_idx;
    flush.mode = FLUSH_REWIND;
    if (move_error) flush.mode = FLUSH_ERROR;
    if (move_reset) flush.mode = FLUSH_RESET;
  end

  assign flush_valid = step_apply && !apply_flush_done;

  logic unused_inputs;
  assign unused_inputs = ^{qpc_rsp.qpn, head_entry.done};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctx_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp |-> !head_load && !head_ofs_ok)
  else $error("lyr_rtx_recover: QP context returned before the head entry was ready");

  a_rewind_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_trunc |-> rewind.discard <= CRED_W'(CFG.psn_credits))
  else $error("lyr_rtx_recover: QP %0d gives back %0d PSNs", row_key, rewind.discard);

  a_rewind_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_trunc && !is_move |-> (row_q.count == '0) == row_q.empty)
  else $error("lyr_rtx_recover: rewind of a list whose count disagrees with its empty flag");

  a_empty_rewind_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_trunc && !is_move && row_q.empty |-> live_psn == row_q.una)
  else $error("lyr_rtx_recover: QP %0d rewinds an empty list off the live PSN", row_key);

  logic lower_kept;
  assign lower_kept = qpc_req.wdata[QPC_W/2-1:0] == ctx_word[QPC_W/2-1:0];

  a_send_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      qpc_req_valid && qpc_req.op == QPC_WRITE
          |-> qpc_req.part == QPC_PART_ALL || qpc_req.part == QPC_PART_SEND && lower_kept)
  else $error("lyr_rtx_recover: QP %0d send state write changes the lower half", row_key);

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

  a_one_move :
  assert property (@(posedge clk) disable iff (!rst_n) !(move_error && move_reset))
  else $error("lyr_rtx_recover: error and reset move at once");
`endif

endmodule
