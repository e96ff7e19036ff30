// =============================================================================
// lyr_seg_front.sv : grant intake, response queue and context requests
// =============================================================================

module lyr_seg_front
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
#(
    parameter lyr_cfg_t CFG = LYR_CFG
) (
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output logic busy,

    // grants
    input  logic   grant_valid,
    input  grant_t grant,
    output logic   grant_ready,

    // QP context, checkout and response reads
    output logic     qpc_co_valid,
    output qpc_req_t qpc_co,
    input  logic     qpc_co_ready,

    // head WQE
    output logic      head_req_valid,
    output head_req_t head_req,
    input  logic      head_req_ready,

    // build commands
    input  logic             build_valid,
    input  build_cmd_t       build,
    output logic             build_ready,
    output logic       [6:0] rsp_free,

    // tokens to Decide
    output logic   tok_valid,
    output token_t tok,
    input  logic   tok_ready,

    // returns from later stages
    input logic       ctx_taken,
    input logic       entry_freed,
    input logic       mtu_valid,
    input logic [2:0] mtu_pmtu
);

  localparam int RQ_DEPTH = CFG.rsp_queue;
  localparam int RQ_AW = $clog2(RQ_DEPTH);
  localparam int CMD_W = $bits(build_cmd_t);
  localparam int CTX_CNT_W = $clog2(SEG_CTX + 1);
  localparam int ENT_CNT_W = $clog2(SEG_ENTRIES + 1);

  // ===========================================================================
  // Response queue
  // ===========================================================================

  logic                   rq_we;
  logic                   rq_re;
  logic       [RQ_AW-1:0] rq_wr_ptr;
  logic       [RQ_AW-1:0] rq_rd_ptr;
  logic       [  RQ_AW:0] rq_count;
  logic       [  RQ_AW:0] rq_count_kept;
  logic       [  RQ_AW:0] rq_count_taken;
  logic       [CMD_W-1:0] rq_rdata;
  build_cmd_t             rq_cmd;

  assign build_ready    = run && (rq_count != (RQ_AW + 1)'(RQ_DEPTH));
  assign rq_we          = build_valid && build_ready;
  assign rsp_free       = 7'(RQ_DEPTH) - 7'(rq_count);
  assign rq_cmd         = build_cmd_t'(rq_rdata);

  // The read is decided late, after the grant, so it only picks one of two counts formed ahead.
  assign rq_count_kept  = rq_count + (RQ_AW + 1)'(rq_we);
  assign rq_count_taken = rq_count_kept - 1'b1;

  lyr_ram_1r1w #(
      .DEPTH(RQ_DEPTH),
      .WIDTH(CMD_W)
  ) u_rsp_queue (
      .clk  (clk),
      .re   (rq_re),
      .raddr(rq_rd_ptr),
      .rdata(rq_rdata),
      .we   (rq_we),
      .waddr(rq_wr_ptr),
      .wdata(build)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_ptr <= '0;
      rq_rd_ptr <= '0;
      rq_count  <= '0;
    end else begin
      if (rq_we) rq_wr_ptr <= rq_wr_ptr + 1'b1;
      if (rq_re) rq_rd_ptr <= rq_rd_ptr + 1'b1;
      rq_count <= rq_re ? rq_count_taken : rq_count_kept;
    end
  end

  // ===========================================================================
  // Command being issued
  // ===========================================================================

  logic                       rc_valid;
  build_cmd_t                 rc_cmd;
  logic                       rc_first;
  logic                       rc_wait_mtu;
  logic       [PAY_OFS_W-1:0] rc_mtu;
  logic       [      LEN_W:0] rc_ofs;
  logic       [    LEN_W+1:0] rc_rest;
  logic       [    PSN_W-1:0] rc_psn;
  logic                       rc_load;
  logic       [      LEN_W:0] rc_mtu_rest;

  logic                       rc_more;
  logic                       rc_single;
  logic                       rc_exhausted;
  logic                       rc_closing;
  logic                       rsp_go;

  // The length left past the offset is kept as a signed register, so the test for more packets is
  // a sign and a zero check and no compare chain reaches the queue count.
  assign rc_more      = rc_first || (!rc_rest[LEN_W+1] && (rc_rest != '0));
  assign rc_single    = !rc_cmd.is_read || (rc_cmd.length <= LEN_W'(MIN_MTU));
  assign rc_exhausted = rc_valid && !rc_wait_mtu && !rc_more;
  assign rc_closing   = rc_exhausted || (rsp_go && rc_first && rc_single);

  assign rq_re        = (rq_count != '0) && !rc_load && (!rc_valid || rc_closing);

  // The MTU arrives late from the context word, so the length left after the first packet is
  // formed by the prefix subtract and not left to a ripple chain.
  assign rc_mtu_rest  = sub_prefix(rc_cmd.length, LEN_W'(mtu_bytes(pmtu_legal(mtu_pmtu))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid    <= 1'b0;
      rc_first    <= 1'b0;
      rc_wait_mtu <= 1'b0;
      rc_load     <= 1'b0;
      rc_cmd      <= '0;
      rc_mtu      <= '0;
      rc_ofs      <= '0;
      rc_rest     <= '0;
      rc_psn      <= '0;
    end else begin
      rc_load <= rq_re;

      if (rc_load) begin
        rc_valid    <= 1'b1;
        rc_cmd      <= rq_cmd;
        rc_first    <= 1'b1;
        rc_wait_mtu <= 1'b0;
        rc_ofs      <= '0;
        rc_rest     <= (LEN_W + 2)'(rq_cmd.length);
        rc_psn      <= rq_cmd.psn;
      end else if (rc_closing) begin
        rc_valid <= 1'b0;
      end else if (rsp_go) begin
        rc_psn <= rc_psn + 1'b1;
        if (rc_first) begin
          rc_first    <= 1'b0;
          rc_wait_mtu <= 1'b1;
        end else begin
          rc_ofs  <= rc_ofs + (LEN_W + 1)'(rc_mtu);
          rc_rest <= rc_rest - (LEN_W + 2)'(rc_mtu);
        end
      end

      // A Read response longer than the smallest MTU learns its packet size from the
      // context word of its first packet, so its second packet waits for that word.
      if (mtu_valid && rc_wait_mtu) begin
        rc_wait_mtu <= 1'b0;
        rc_mtu      <= mtu_bytes(pmtu_legal(mtu_pmtu));
        rc_ofs      <= (LEN_W + 1)'(mtu_bytes(pmtu_legal(mtu_pmtu)));
        rc_rest     <= {rc_mtu_rest[LEN_W], rc_mtu_rest};
      end
    end
  end

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  typedef struct packed {
    qpc_op_e          op;
    logic [QPN_W-1:0] qpn;
  } co_req_t;

  logic                    co_in_valid;
  co_req_t                 co_in;
  logic                    co_in_ready;

  logic                    hr_pend;
  logic                    co_free;
  logic                    hr_free;
  logic                    tok_in_ready;
  logic    [CTX_CNT_W-1:0] ctx_used;
  logic    [ENT_CNT_W-1:0] ent_used;
  logic                    ctx_room;
  logic                    ent_room;
  logic                    gnt_hold;
  logic                    gnt_can;
  logic                    rsp_can;
  logic                    rsp_turn;
  logic                    gnt_go;
  logic                    gnt_packet;
  token_t                  tok_in;

  // Context words and WQE beats are taken as they come, so a grant goes out only with room
  // for both. A stalled WQE stream could hold up the prefetch unit's release path.
  assign co_free     = co_in_ready;
  assign hr_free     = !hr_pend || head_req_ready;
  assign ctx_room    = ctx_used != CTX_CNT_W'(SEG_CTX);
  assign ent_room    = ent_used != ENT_CNT_W'(SEG_ENTRIES);
  assign gnt_hold    = grant.kind == GNT_HOLD_ACK;

  assign gnt_can     = tok_in_ready && (gnt_hold || (co_free && hr_free && ctx_room && ent_room));
  assign rsp_can     = rc_valid && !rc_wait_mtu && rc_more && co_free && tok_in_ready && ctx_room;

  // a waiting response takes every other slot
  assign grant_ready = run && gnt_can && !(rsp_can && rsp_turn);
  assign gnt_go      = grant_valid && grant_ready;
  assign gnt_packet  = gnt_go && !gnt_hold;
  assign rsp_go      = run && rsp_can && !gnt_go && !(grant_valid && gnt_can && !rsp_turn);

  always_comb begin
    tok_in = '0;
    if (rsp_go) begin
      tok_in.kind      = TK_RESPONSE;
      tok_in.qpn       = rc_cmd.qpn;
      tok_in.rsp_first = rc_first;
      tok_in.rsp_wait  = rc_first && !rc_single;
      tok_in.rsp_ofs   = rc_ofs[LEN_W-1:0];
      tok_in.rsp_psn   = rc_psn;
      tok_in.cmd       = rc_cmd;
    end else begin
      tok_in.kind = gnt_hold ? TK_HOLD_ACK : TK_PACKET;
      tok_in.qpn  = grant.qpn;
    end
  end

  logic   [$clog2(SEG_TOKENS + 1)-1:0] token_count_unused;
  logic                                tok_queued_valid;
  token_t                              tok_queued;
  logic                                tok_queued_ready;

  lyr_fifo #(
      .T    (token_t),
      .DEPTH(SEG_TOKENS)
  ) u_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gnt_go || rsp_go),
      .in_data  (tok_in),
      .in_ready (tok_in_ready),
      .out_valid(tok_queued_valid),
      .out_data (tok_queued),
      .out_ready(tok_queued_ready),
      .count    (token_count_unused)
  );

  // Decide starts its arithmetic from the token, so the token is handed over from flops. The
  // extra cycle is hidden behind the context read that every token waits for.
  lyr_skid #(
      .T(token_t)
  ) u_tok_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tok_queued_valid),
      .in_data  (tok_queued),
      .in_ready (tok_queued_ready),
      .out_valid(tok_valid),
      .out_data (tok),
      .out_ready(tok_ready)
  );

  // ===========================================================================
  // Context and head WQE requests
  // ===========================================================================

  assign co_in_valid = gnt_packet || rsp_go;
  assign co_in.op    = gnt_packet ? QPC_CHECKOUT : QPC_READ;
  assign co_in.qpn   = gnt_packet ? grant.qpn : rc_cmd.qpn;

  // The store's ready settles late in the cycle, so it reaches only two flops. Requests go to
  // two queues in turn and are offered in the same turn. A queue whose head was taken is popped
  // in the next cycle, while the other queue is offered.
  localparam int CO_QUEUES = 2;

  logic    [CO_QUEUES-1:0] co_queue_ready;
  logic    [CO_QUEUES-1:0] co_queue_valid;
  co_req_t                 co_queue_head  [CO_QUEUES];
  logic                    co_wr_sel;
  logic                    co_rd_sel;
  logic                    co_taken;
  logic                    co_taken_q;

  for (genvar q = 0; q < CO_QUEUES; q++) begin : g_co_queue
    logic [1:0] count_unused;

    lyr_fifo #(
        .T    (co_req_t),
        .DEPTH(2)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (co_in_valid && (co_wr_sel == 1'(q))),
        .in_data  (co_in),
        .in_ready (co_queue_ready[q]),
        .out_valid(co_queue_valid[q]),
        .out_data (co_queue_head[q]),
        .out_ready(co_taken_q && (co_rd_sel != 1'(q))),
        .count    (count_unused)
    );
  end

  assign co_in_ready  = co_queue_ready[co_wr_sel];
  assign qpc_co_valid = co_queue_valid[co_rd_sel];
  assign co_taken     = qpc_co_valid && qpc_co_ready;

  always_comb begin
    qpc_co     = '0;
    qpc_co.op  = co_queue_head[co_rd_sel].op;
    qpc_co.qpn = co_queue_head[co_rd_sel].qpn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      co_wr_sel  <= 1'b0;
      co_rd_sel  <= 1'b0;
      co_taken_q <= 1'b0;
    end else begin
      co_taken_q <= co_taken;
      if (co_taken) co_rd_sel <= !co_rd_sel;
      if (co_in_valid && co_in_ready) co_wr_sel <= !co_wr_sel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hr_pend  <= 1'b0;
      head_req <= '0;
      rsp_turn <= 1'b0;
      ctx_used <= '0;
      ent_used <= '0;
    end else begin
      if (gnt_packet) begin
        hr_pend      <= 1'b1;
        head_req.qpn <= grant.qpn;
      end else if (head_req_ready) begin
        hr_pend <= 1'b0;
      end

      if (gnt_go) rsp_turn <= 1'b1;
      else if (rsp_go) rsp_turn <= 1'b0;

      ctx_used <= ctx_used + CTX_CNT_W'(gnt_packet || rsp_go) - CTX_CNT_W'(ctx_taken);
      ent_used <= ent_used + ENT_CNT_W'(gnt_packet) - ENT_CNT_W'(entry_freed);
    end
  end

  assign head_req_valid = hr_pend;

  assign busy = (co_queue_valid != '0) || hr_pend || tok_queued_valid || tok_valid || rc_valid
      || rc_load || (rq_count != '0) || (ctx_used != '0) || (ent_used != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rc_rest :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |->
      rc_rest == (LEN_W + 2)'(rc_cmd.length) - (LEN_W + 2)'(rc_ofs))
  else $error("lyr_seg_front: response length left out of step with the offset");
  a_co_hold :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_co_valid && !qpc_co_ready |=>
      qpc_co_valid && $stable(
      qpc_co
  ))
  else $error("lyr_seg_front: context request changed before it was taken");
  a_hr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) head_req_valid && !head_req_ready |=>
      head_req_valid && $stable(
      head_req
  ))
  else $error("lyr_seg_front: head request changed before it was taken");
  a_co_order :
  assert property (@(posedge clk) disable iff (!rst_n) co_taken_q |-> co_queue_valid[!co_rd_sel])
  else $error("lyr_seg_front: context request queue popped while empty");
  a_grant_kind :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |->
      grant.kind inside {GNT_PACKET, GNT_HOLD_ACK})
  else $error("lyr_seg_front: unknown grant kind");
  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) !(gnt_go && rsp_go))
  else $error("lyr_seg_front: two tokens in one cycle");
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count <= (RQ_AW + 1)'(RQ_DEPTH))
  else $error("lyr_seg_front: response queue count out of range");
  a_ctx_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_taken |-> ctx_used != '0)
  else $error("lyr_seg_front: context taken that was never requested");
  a_entry_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) entry_freed |-> ent_used != '0)
  else $error("lyr_seg_front: WQE entry freed that was never reserved");
  a_no_input_in_reset :
  assert property (@(posedge clk) !run |-> !grant_ready && !build_ready)
  else $error("lyr_seg_front: input accepted before the unit is running");

  // turns between responses and grants
  logic both_can;
  logic last_rsp;

  assign both_can = run && rsp_can && grant_valid && gnt_can;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_rsp <= 1'b1;
    else if (rsp_go) last_rsp <= 1'b1;
    else if (gnt_go) last_rsp <= 1'b0;
  end

  a_grant_turn :
  assert property (@(posedge clk) disable iff (!rst_n) both_can && last_rsp |-> gnt_go)
  else $error("lyr_seg_front: response issued twice in a row while a grant could go");
  a_response_turn :
  assert property (@(posedge clk) disable iff (!rst_n) both_can && !last_rsp |-> rsp_go)
  else $error("lyr_seg_front: grant taken twice in a row while a response could go");

  // Build commands in the order accepted. The oldest is copied as it is read, because its
  // entry can be written again before its first packet goes.
  build_cmd_t             order      [RQ_DEPTH];
  build_cmd_t             order_head;
  logic       [RQ_AW-1:0] order_in;
  logic       [RQ_AW-1:0] order_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_in   <= '0;
      order_head <= '0;
      order_out  <= '0;
    end else begin
      if (rq_we) begin
        order[order_in] <= build;
        order_in        <= order_in + 1'b1;
      end
      if (rq_re) begin
        order_head <= order[order_out];
        order_out  <= order_out + 1'b1;
      end
    end
  end

  a_command_order :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_go && rc_first |-> rc_cmd == order_head)
  else $error("lyr_seg_front: build command issued out of order");
  a_command_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rc_load |-> !rc_valid || rc_closing)
  else $error("lyr_seg_front: build command loaded before the previous one ended");
`endif

endmodule
