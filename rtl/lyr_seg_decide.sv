// =============================================================================
// lyr_seg_decide.sv : per-packet decision and next send state
// =============================================================================

module lyr_seg_decide
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // PSN bits that must all be ones for AckReq inside a message
    input logic [ACKREQ_W-1:0] ackreq_mask,

    // tokens, context words and head WQEs, all in grant order
    input  logic                        tok_valid,
    input  token_t                      tok,
    output logic                        tok_ready,
    input  logic                        ctx_valid,
    input  ctx_t                        ctx,
    output logic                        ctx_pop,
    input  logic                        info_valid,
    input  wqe_info_t                   info,
    input  logic      [SEG_ENTRY_W-1:0] info_entry,
    output logic                        info_pop,

    // MTU of a multi-packet Read response, back to the front end
    output logic       mtu_valid,
    output logic [2:0] mtu_pmtu,

    // extra Read credits
    output logic      cred_req_valid,
    output cred_req_t cred_req,
    input  logic      cred_rsp_valid,
    input  cred_rsp_t cred_rsp,

    // packet to the walk and to retire
    output logic       wd_valid,
    output walk_desc_t wd,
    input  logic       wd_ready,
    output logic       sd_valid,
    output side_t      sd,
    input  logic       sd_ready,

    // check-in that needs nothing from the walk
    output logic     ci_valid,
    output checkin_t ci,
    input  logic     ci_ready,

    // Read limit gate
    output logic             gate_valid,
    output logic [QPN_W-1:0] gate_qpn
);

  // ===========================================================================
  // Stage A: take the next token and do the wide arithmetic
  // ===========================================================================

  typedef struct packed {
    token_t                 tok;
    ctx_t                   ctx;
    wqe_info_t              info;
    logic [SEG_ENTRY_W-1:0] entry;
    logic [3:0]             shift;
    logic [PAY_OFS_W-1:0]   mtu;
    logic [LEN_W:0]         rem;         // length minus offset, bit 32 set if negative
    logic [LEN_W-1:0]       rem_m1;
    logic [LEN_W-1:0]       ofs;
    logic [LEN_W-1:0]       ofs_mtu;
    logic [PSN_W-1:0]       psn_inc;
    logic [PSN_W-1:0]       span;        // packets of the message minus one, 0 if empty
    logic [LEN_W:0]         addr_lo;     // with carry
    logic [31:0]            addr_hi;
    logic                   first;
    logic                   psn_ackreq;
    logic [WIDX_W-1:0]      wqe_next;
    logic [PSN_W-1:0]       gap;         // horizon minus PSN
    logic [PSN_W-1:0]       gap_less;    // horizon minus PSN minus one
  } stage_a_t;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_WANT,
    RD_WAIT,
    RD_LIMIT,
    RD_FINAL
  } read_state_e;

  logic                    a_valid;
  stage_a_t                a;
  stage_a_t                a_next;
  logic                    a_take;
  logic                    a_leave;
  logic                    tok_ok;
  logic                    is_read_pkt;

  logic                    is_rsp_in;
  logic        [LEN_W-1:0] len_in;
  logic        [LEN_W-1:0] ofs_in;
  logic        [     31:0] base_hi_in;
  logic        [      2:0] pmtu_in;
  logic        [LEN_W-1:0] len_m1_in;
  logic        [LEN_W-1:0] len_m1_rsp;
  logic        [LEN_W-1:0] len_m1_req;
  logic        [LEN_W-1:0] ofs_mtu_rsp;
  logic        [LEN_W-1:0] ofs_mtu_req;
  logic        [  LEN_W:0] addr_rsp;
  logic        [  LEN_W:0] addr_req;
  logic        [PSN_W-1:0] gap_in;
  logic        [PSN_W-1:0] gap_less_in;

  read_state_e             rd_state;

  assign is_rsp_in   = tok.kind == TK_RESPONSE;
  assign len_in      = is_rsp_in ? tok.cmd.length : info.length;
  assign ofs_in      = is_rsp_in ? tok.rsp_ofs : ctx.send.msg_ofs;
  assign base_hi_in  = is_rsp_in ? tok.cmd.addr[63:32] : info.remote_addr[63:32];
  assign pmtu_in     = pmtu_legal(ctx.pmtu);

  // The length decrement and the offset and address sums are formed for both token kinds and
  // picked after, because the kind select reaches every bit of the operands and would otherwise
  // sit in front of the carry chain.
  assign len_m1_rsp  = LEN_W'(add_prefix(tok.cmd.length, '1, 1'b0));
  assign len_m1_req  = LEN_W'(add_prefix(info.length, '1, 1'b0));
  assign len_m1_in   = is_rsp_in ? len_m1_rsp : len_m1_req;
  assign ofs_mtu_rsp = LEN_W'(add_prefix(tok.rsp_ofs, LEN_W'(mtu_bytes(pmtu_in)), 1'b0));
  assign ofs_mtu_req = LEN_W'(add_prefix(ctx.send.msg_ofs, LEN_W'(mtu_bytes(pmtu_in)), 1'b0));
  assign addr_rsp    = add_prefix(tok.cmd.addr[31:0], tok.rsp_ofs, 1'b0);
  assign addr_req    = add_prefix(info.remote_addr[31:0], ctx.send.msg_ofs, 1'b0);

  // distance to the replay horizon
  assign gap_in      = PSN_W'(add_prefix(LEN_W'(ctx.send.horizon), ~LEN_W'(ctx.send.psn), 1'b1));
  assign gap_less_in = PSN_W'(add_prefix(LEN_W'(ctx.send.horizon), ~LEN_W'(ctx.send.psn), 1'b0));

  always_comb begin
    a_next            = '0;
    a_next.tok        = tok;
    a_next.ctx        = ctx;
    a_next.info       = info;
    a_next.entry      = info_entry;
    a_next.shift      = mtu_shift(pmtu_in);
    a_next.mtu        = mtu_bytes(pmtu_in);
    a_next.rem        = sub_prefix(len_in, ofs_in);
    a_next.rem_m1     = LEN_W'(add_prefix(len_in, ~ofs_in, 1'b0));  // minus one, one adder
    a_next.ofs        = ofs_in;
    a_next.ofs_mtu    = is_rsp_in ? ofs_mtu_rsp : ofs_mtu_req;
    a_next.psn_inc    = ctx.send.psn + 1'b1;
    a_next.span       = (len_in == '0) ? '0 : PSN_W'(len_m1_in >> mtu_shift(pmtu_in));
    a_next.addr_lo    = is_rsp_in ? addr_rsp : addr_req;
    a_next.addr_hi    = base_hi_in;
    a_next.first      = ofs_in == '0;
    a_next.psn_ackreq = (ctx.send.psn[ACKREQ_W-1:0] & ackreq_mask) == ackreq_mask;
    a_next.wqe_next   = info.wqe_idx + WIDX_W'(info.slots);

    a_next.gap        = gap_in;
    a_next.gap_less   = gap_less_in;
  end

  always_comb begin
    unique case (tok.kind)
      TK_HOLD_ACK: tok_ok = 1'b1;
      TK_RESPONSE: tok_ok = ctx_valid;
      default:     tok_ok = ctx_valid && info_valid;
    endcase
  end

  assign a_take    = tok_valid && tok_ok && (!a_valid || a_leave);
  assign tok_ready = a_take;
  assign ctx_pop   = a_take && (tok.kind != TK_HOLD_ACK);
  assign info_pop  = a_take && (tok.kind == TK_PACKET);
  // a_take with the WQE side left out, which a response never waits for
  assign mtu_valid = tok_valid && ctx_valid && (!a_valid || a_leave) && is_rsp_in && tok.rsp_wait;
  assign mtu_pmtu  = pmtu_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (a_take) a_valid <= 1'b1;
    else if (a_leave) a_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (a_take) a <= a_next;
  end

  // ===========================================================================
  // Stage B: packet fields
  // ===========================================================================

  logic                     is_pkt;
  logic                     is_hold;
  logic                     is_rsp;
  logic                     is_write;
  logic                     is_ack;
  logic     [    LEN_W-1:0] rem;
  logic                     rem_empty;
  logic                     rem_fits;
  logic                     last;
  logic                     first;
  logic     [PAY_OFS_W-1:0] pay;
  logic     [          1:0] pad;
  logic     [         31:0] addr_hi;
  logic     [         63:0] addr_ofs;
  pkt_pos_e                 pos;
  logic     [    PSN_W-1:0] psn;
  logic     [    PSN_W-1:0] last_psn_msg;
  logic                     out_ok;
  logic                     early_ci;

  assign is_pkt       = a.tok.kind == TK_PACKET;
  assign is_hold      = a.tok.kind == TK_HOLD_ACK;
  assign is_rsp       = a.tok.kind == TK_RESPONSE;
  assign is_write     = a.info.op == 2'(WQE_WRITE);
  assign is_ack       = is_rsp && !a.tok.cmd.is_read;

  assign is_read_pkt  = is_pkt && (a.info.op == 2'(WQE_READ));

  // The sign of the length left reaches every bit of the clamp, so the end tests take the sign
  // directly and only the payload length waits for the clamp.
  assign rem          = a.rem[LEN_W] ? '0 : a.rem[LEN_W-1:0];
  assign rem_empty    = a.rem[LEN_W] || (a.rem[LEN_W-1:0] == '0);
  assign rem_fits     = (a.rem[LEN_W-1:PAY_OFS_W] == '0) && (a.rem[PAY_OFS_W-1:0] <= a.mtu);
  assign last         = a.rem[LEN_W] || rem_fits;
  assign first        = a.first;
  assign pay          = last ? rem[PAY_OFS_W-1:0] : a.mtu;
  assign pad          = 2'd0 - pay[1:0];

  assign addr_hi      = LEN_W'(add_prefix(a.addr_hi, '0, a.addr_lo[LEN_W]));
  assign addr_ofs     = {addr_hi, a.addr_lo[LEN_W-1:0]};

  assign psn          = is_rsp ? a.tok.rsp_psn : a.ctx.send.psn;
  assign last_psn_msg = PSN_W'(add_prefix(LEN_W'(a.ctx.send.psn), LEN_W'(a.span), 1'b0));

  always_comb begin
    unique case ({
      first, last
    })
      2'b11:   pos = POS_ONLY;
      2'b10:   pos = POS_FIRST;
      2'b01:   pos = POS_LAST;
      default: pos = POS_MIDDLE;
    endcase
  end

  // ===========================================================================
  // Replay
  // ===========================================================================

  // The horizon distances come from stage A registers, so only a zero test and a sign are
  // left here. A Read takes its next distance from the credit sequence.
  function automatic logic before_horizon(input logic [PSN_W-1:0] gap);
    return (gap != '0) && !gap[PSN_W-1];
  endfunction

  logic             replaying;
  logic             replay_next;
  logic [PSN_W-1:0] rd_gap_next;
  logic [PSN_W-1:0] gap_next;

  assign replaying   = a.ctx.send.replay && before_horizon(a.gap);
  assign gap_next    = is_read_pkt ? rd_gap_next : a.gap_less;
  assign replay_next = a.ctx.send.replay && before_horizon(gap_next);

  // ===========================================================================
  // Read request credits
  // ===========================================================================

  logic [PSN_W-1:0] rd_quot;
  logic [      7:0] rd_capped;
  logic [      7:0] rd_want;
  logic [      8:0] rd_got;
  logic [     20:0] rd_limit;
  logic [     20:0] rd_limit_next;
  logic [PSN_W-1:0] rd_psn_next;
  logic [PSN_W-1:0] rd_last_psn;
  logic             rd_done;
  logic [LEN_W-1:0] rd_chunk;
  logic [LEN_W-1:0] rd_ofs_next;

  // A replayed request asks for one response, the one credited at grant.
  assign rd_quot       = PSN_W'(a.rem_m1 >> a.shift);
  assign rd_capped     = (rd_quot[PSN_W-1:8] != '0) ? 8'hFF : rd_quot[7:0];
  assign rd_want       = (rem_empty || replaying) ? 8'd0 : rd_capped;

  assign rd_limit_next = 21'(({12'd0, rd_got} + 21'd1) << a.shift);
  assign rd_chunk      = rd_done ? rem : LEN_W'(rd_limit);
  assign rd_ofs_next   = LEN_W'(add_prefix(a.ofs, LEN_W'(rd_limit), 1'b0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state       <= RD_IDLE;
      rd_got         <= '0;
      rd_limit       <= '0;
      rd_done        <= 1'b0;
      rd_psn_next    <= '0;
      rd_last_psn    <= '0;
      rd_gap_next    <= '0;
      cred_req_valid <= 1'b0;
      cred_req       <= '0;
    end else begin
      cred_req_valid <= 1'b0;
      unique case (rd_state)
        RD_WANT: begin
          rd_got <= '0;
          if (rd_want != '0) begin
            cred_req_valid <= 1'b1;
            cred_req.want  <= {1'b0, rd_want};
            rd_state       <= RD_WAIT;
          end else begin
            rd_state <= RD_LIMIT;
          end
        end
        RD_WAIT: begin
          if (cred_rsp_valid) begin
            rd_got   <= cred_rsp.got;
            rd_state <= RD_LIMIT;
          end
        end
        RD_LIMIT: begin
          rd_limit    <= rd_limit_next;
          rd_done     <= !less_prefix(LEN_W'(rd_limit_next), rem);
          rd_psn_next <= PSN_W'(add_prefix(LEN_W'(a.ctx.send.psn), LEN_W'(rd_got), 1'b1));
          rd_last_psn <= PSN_W'(add_prefix(LEN_W'(a.ctx.send.psn), LEN_W'(rd_got), 1'b0));
          rd_gap_next <= PSN_W'(add_prefix(LEN_W'(a.gap_less), ~LEN_W'(rd_got), 1'b1));
          rd_state    <= RD_FINAL;
        end
        RD_FINAL: begin
          if (a_leave) rd_state <= RD_IDLE;
        end
        default: rd_state <= RD_IDLE;
      endcase

      // a Read taken as the previous packet leaves
      if (a_take && (a_next.tok.kind == TK_PACKET) && (a_next.info.op == 2'(WQE_READ)))
        rd_state <= RD_WANT;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every request packet waits for room in the early check-in queue, whether it checks in early
  // or not. Whether it does depends on the length left, which settles too late to steer the
  // stage.
  assign out_ok   = !is_read_pkt || (rd_state == RD_FINAL);
  assign a_leave  = a_valid && out_ok && wd_ready && sd_ready && (!is_pkt || ci_ready);

  // both queues take the packet in the same cycle, or neither does
  assign wd_valid = a_leave;
  assign sd_valid = a_leave;
  assign ci_valid = a_leave && early_ci;

  always_comb begin
    early_ci            = 1'b0;
    wd                  = '0;
    wd.mode             = WM_NONE;
    wd.entry            = a.entry;
    wd.qpn              = a.tok.qpn;
    wd.pay_len          = pay;
    wd.sge_idx          = a.ctx.send.sge_idx;
    wd.sge_ofs          = a.ctx.send.sge_ofs;
    wd.last_sge         = a.info.last_sge;

    sd                  = '0;
    sd.hdr.qpn          = a.tok.qpn;
    sd.hdr.psn          = psn;
    sd.hdr.dest_qpn     = a.ctx.hs.dest_qpn;
    sd.hdr.pkey         = a.ctx.hs.pkey;
    sd.hdr.dst_mac      = a.ctx.hs.dst_mac;
    sd.hdr.src_ip       = a.ctx.hs.src_ip;
    sd.hdr.dst_ip       = a.ctx.hs.dst_ip;
    sd.hdr.udp_sport    = a.ctx.hs.udp_sport;
    sd.hdr.tos          = a.ctx.hs.tos;
    sd.hdr.ip_csum_part = a.ctx.hs.ip_csum_part;

    sd.iss.qpn          = a.tok.qpn;
    sd.iss.wqe_idx      = a.info.wqe_idx;
    sd.iss.slots        = a.info.slots;
    sd.iss.wqe_op       = a.info.op;
    sd.iss.first_psn    = a.ctx.send.psn;

    sd.next.psn         = a.psn_inc;
    sd.next.wqe_idx     = a.info.wqe_idx;
    sd.next.msg_ofs     = a.ofs_mtu;
    sd.next.sge_idx     = a.ctx.send.sge_idx;
    sd.next.sge_ofs     = a.ctx.send.sge_ofs;
    sd.next.replay      = replay_next;
    sd.next.horizon     = a.ctx.send.horizon;

    if (is_hold) begin
      sd.emit_iss = 1'b1;
      sd.iss      = '0;
      sd.iss.kind = ISS_HOLD_ACK;
      sd.iss.qpn  = a.tok.qpn;
    end else if (is_rsp) begin
      sd.emit_hdr          = 1'b1;
      sd.hdr.aeth_syndrome = a.tok.cmd.syndrome;
      sd.hdr.aeth_msn      = a.tok.cmd.msn;
      wd.is_rsp            = 1'b1;
      wd.wqe_idx           = '0;
      wd.addr              = addr_ofs;
      wd.lkey              = a.tok.cmd.lkey;
      if (is_ack) begin
        sd.hdr.opcode   = OP_ACKNOWLEDGE;
        sd.hdr.has_aeth = 1'b1;
        wd.pay_len      = '0;
      end else begin
        unique case (pos)
          POS_ONLY:  sd.hdr.opcode = OP_READ_RSP_ONLY;
          POS_FIRST: sd.hdr.opcode = OP_READ_RSP_FIRST;
          POS_LAST:  sd.hdr.opcode = OP_READ_RSP_LAST;
          default:   sd.hdr.opcode = OP_READ_RSP_MIDDLE;
        endcase
        sd.hdr.has_aeth = pos != POS_MIDDLE;
        sd.hdr.pay_len  = pay;
        sd.hdr.pad      = pad;
        wd.mode         = rem_empty ? WM_NONE : WM_CONTIG;
        wd.lane         = 5'(sd.hdr.has_aeth ? HDR_LEN_AETH : HDR_LEN_BTH);
      end
    end else if (is_read_pkt) begin
      wd.frees_entry   = 1'b1;
      sd.emit_hdr      = 1'b1;
      sd.hdr.opcode    = OP_READ_REQUEST;
      sd.hdr.ackreq    = 1'b1;
      sd.hdr.has_reth  = 1'b1;
      sd.hdr.reth_va   = addr_ofs;
      sd.hdr.reth_rkey = a.info.rkey;
      sd.hdr.reth_len  = rd_chunk;
      wd.pay_len       = '0;
      sd.emit_iss      = 1'b1;
      if (first) sd.iss.kind = ISS_MESSAGE;
      else if (replaying) sd.iss.kind = ISS_REPLAY;
      else sd.iss.kind = ISS_READ;
      sd.iss.last_psn = rd_last_psn;
      sd.iss.done     = rd_done;
      early_ci        = 1'b1;
      sd.ended        = rd_done;
      sd.next.psn     = rd_psn_next;
      sd.next.msg_ofs = rd_ofs_next;
    end else begin
      wd.frees_entry = 1'b1;
      wd.wqe_idx     = a.info.wqe_idx;
      if (rem_empty) wd.mode = WM_NONE;
      else if (a.info.inline_data) wd.mode = WM_INLINE;
      else wd.mode = WM_SGL;
      sd.emit_hdr = 1'b1;
      if (is_write) begin
        unique case (pos)
          POS_ONLY:  sd.hdr.opcode = OP_WRITE_ONLY;
          POS_FIRST: sd.hdr.opcode = OP_WRITE_FIRST;
          POS_LAST:  sd.hdr.opcode = OP_WRITE_LAST;
          default:   sd.hdr.opcode = OP_WRITE_MIDDLE;
        endcase
      end else begin
        unique case (pos)
          POS_ONLY:  sd.hdr.opcode = OP_SEND_ONLY;
          POS_FIRST: sd.hdr.opcode = OP_SEND_FIRST;
          POS_LAST:  sd.hdr.opcode = OP_SEND_LAST;
          default:   sd.hdr.opcode = OP_SEND_MIDDLE;
        endcase
      end
      sd.hdr.has_reth  = is_write && first;
      sd.hdr.reth_va   = a.info.remote_addr;
      sd.hdr.reth_rkey = a.info.rkey;
      sd.hdr.reth_len  = a.info.length;
      sd.hdr.se        = !is_write && last && a.info.solicited;
      sd.hdr.ackreq    = last || a.psn_ackreq;
      sd.hdr.pay_len   = pay;
      sd.hdr.pad       = pad;
      wd.lane          = 5'(sd.hdr.has_reth ? HDR_LEN_RETH : HDR_LEN_BTH);
      sd.emit_iss      = 1'b1;
      sd.iss.kind      = first ? ISS_MESSAGE : ISS_REPLAY;
      sd.iss.last_psn  = first ? last_psn_msg : psn;
      sd.iss.done      = first || last;
      sd.checkin       = !last;
      early_ci         = last;
      sd.ended         = last;
      sd.walk_pos      = !last;
    end

    // a finished WQE hands the QP to the next one
    if (sd.ended) begin
      sd.next.wqe_idx = a.wqe_next;
      sd.next.msg_ofs = '0;
      sd.next.sge_idx = '0;
      sd.next.sge_ofs = '0;
    end

    ci       = '0;
    ci.qpn   = a.tok.qpn;
    ci.ended = sd.ended;
    ci.state = sd.next;
  end

  // ===========================================================================
  // Read limit gate
  // ===========================================================================

  // The pulse leaves a cycle after the request, ahead of its check-in and its issue record,
  // which both pass one more queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid <= 1'b0;
      gate_qpn   <= '0;
    end else begin
      gate_valid <= a_leave && is_read_pkt;
      if (a_leave && is_read_pkt) gate_qpn <= a.tok.qpn;
    end
  end

  assign busy = a_valid || gate_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_wqe_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && is_pkt |->
      a.info.wqe_idx == a.ctx.send.wqe_idx)
  else $error("lyr_seg_decide: head WQE index differs from the send state");
  a_cred_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cred_rsp_valid |-> rd_state == RD_WAIT)
  else $error("lyr_seg_decide: credit answer with no request");
  a_cred_got :
  assert property (@(posedge clk) disable iff (!rst_n) cred_rsp_valid |->
      cred_rsp.got <= cred_req.want)
  else $error("lyr_seg_decide: more credits granted than asked for");
  a_rd_done :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && (rd_state == RD_FINAL) |->
      rd_done == ({11'd0, rd_limit} >= rem))
  else $error("lyr_seg_decide: Read request end misjudged");
  a_rsp_first :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && is_rsp |->
      a.tok.rsp_first == a.first)
  else $error("lyr_seg_decide: response packet offset out of step");
  a_replay_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && is_read_pkt && replaying
      && (rd_state == RD_FINAL) |-> (rd_got == '0) && (rd_last_psn == a.ctx.send.psn))
  else $error("lyr_seg_decide: replayed Read request asks for more than one response");
  a_horizon_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid |->
      (a.gap == a.ctx.send.horizon - a.ctx.send.psn) && (a.gap_less == a.gap - 1'b1))
  else $error("lyr_seg_decide: horizon distance differs from the send state");
  a_gate_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) gate_valid |-> $past(a_leave & is_read_pkt))
  else $error("lyr_seg_decide: Read gate without a Read request");
  a_packet_record :
  assert property (@(posedge clk) disable iff (!rst_n) a_leave && is_pkt |-> sd.emit_iss)
  else $error("lyr_seg_decide: request packet without an issue record");
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) wd_valid |-> wd_ready && sd_ready
      && (!ci_valid || ci_ready))
  else $error("lyr_seg_decide: packet pushed with no room");
`endif

endmodule
