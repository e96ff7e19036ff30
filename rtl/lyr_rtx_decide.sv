// =============================================================================
// lyr_rtx_decide.sv : retransmit walk stage, decision and recovery steps
// =============================================================================

module lyr_rtx_decide
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      rec_t       = logic,
    parameter  type      row_t       = logic,
    parameter  type      entry_t     = logic,
    parameter  type      head_t      = logic,
    parameter  type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter  type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter  type      wqe_flush_t = lyr_pkg::wqe_flush_t,
    parameter  int       CMPL_DEPTH  = 4,
    localparam int       PTR_W       = $clog2(CFG.track_entries),
    localparam int       CNT_W       = $clog2(CFG.track_entries + 1),
    localparam int       CMPL_CNT_W  = $clog2(CMPL_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // row stage
    input  logic             c_bound,
    input  rec_t             c_rec,
    input  logic             c_known,
    input  row_t             row_rdata,
    input  logic             c_extend,
    input  logic             ack_cancel,
    input  logic             take_entry,
    output logic             b_valid,
    output logic [QPN_W-1:0] b_qpn,
    output logic             b1_valid,
    output logic [QPN_W-1:0] b1_qpn,

    // finish stage
    input logic             fin_valid,
    input job_e             fin_job,
    input logic [QPN_W-1:0] fin_key,
    input logic             finish_go,
    input logic             fin_done,
    input row_t             row_q,
    input row_t             row_finish,
    input logic [      1:0] block_count,

    // record in the walk stage
    output state_e                 state,
    output job_e                   job,
    output logic      [ QPN_W-1:0] row_key,
    output logic                   walk_is_rsp,
    output rec_kind_e              rec_kind,
    output logic      [ PSN_W-1:0] rec_psn,
    output logic      [       7:0] rec_syndrome,
    output logic      [WIDX_W-1:0] rec_idx,
    output row_t                   row_w,
    output logic      [ PSN_W-1:0] rel_horizon,
    output logic                   w_stop,
    output logic                   walk_skip,
    output logic                   walk_drop,
    output logic                   state_drop,
    output logic                   rec_drop,
    output logic                   rec_is_nak,
    output logic                   decide_ack,
    output logic                   decide_rec,
    output logic                   decide_check,
    output logic                   decide_done,
    output logic                   nak_pass,
    output logic                   nak_settled,
    output logic                   nak_stale,
    output logic                   fire_write,

    // retirement walk
    input  entry_t                  pool_rdata,
    input  logic   [     PTR_W-1:0] link_rdata,
    input  logic   [CMPL_CNT_W-1:0] cmpl_count,
    output logic                    walk_busy,
    output logic                    walk_more,
    output logic                    walk_deciding,
    output logic                    walk_loading,
    output logic                    early_sent,
    output logic                    walk_read,
    output logic   [     PTR_W-1:0] walk_addr,
    output logic                    retire,
    output logic                    retire_done,
    output head_t                   retire_entry,
    output logic                    implied,
    output logic                    walk_implied,
    output logic                    bad_rsp,
    output logic   [     PSN_W-1:0] rel_una,
    output logic   [     PSN_W-1:0] una_abs,
    output logic                    retired_any,
    output logic   [     CNT_W-1:0] retired_cnt,
    output logic                    read_freed,
    output logic   [     PTR_W-1:0] chain_last,
    output logic   [     PTR_W-1:0] new_head,
    output logic                    new_empty,

    // recovery of the held QP
    input  logic                move_error,
    input  logic                move_reset,
    input  logic                replay_after,
    input  logic   [ PSN_W-1:0] horizon_new,
    input  logic                hold_held,
    input  logic   [ QPN_W-1:0] hold_qpn,
    output logic                search_read,
    output logic   [ PTR_W-1:0] search_addr,
    output logic   [ PSN_W-1:0] cause_psn,
    output row_t                row_rewound,
    output entry_t              head_entry,
    output logic                trunc_keep,
    output logic                trunc_reopen,
    output logic                chain_any,
    output logic   [ PTR_W-1:0] chain_start,
    output logic   [ CNT_W-1:0] chain_count,
    output logic   [CRED_W-1:0] discard,
    output logic   [ PSN_W-1:0] live_psn,
    output logic   [WIDX_W-1:0] oldest_idx,

    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    output logic       flush_valid,
    output wqe_flush_t flush,
    input  logic       flush_ready
);

  rec_t             b_rec;
  row_t             row_b;
  logic [PSN_W-1:0] b_rel_psn;
  logic [PSN_W-1:0] b_rel_psn_plus;
  logic [PSN_W-1:0] b_rel_live;
  logic [PSN_W-1:0] b_rel_live_less;
  logic [PSN_W-1:0] b_rel_horizon;
  logic [PSN_W-1:0] b_una_minus_one;
  logic             b_walk_in_window;
  logic             b_plus_in_window;
  logic             b_live_below_plus;
  logic             b_clamp;
  logic             b_past_read;
  logic             known_q;
  logic             handoff;
  logic             check_nak;
  logic [PSN_W-1:0] psn_plus;
  logic [PSN_W-1:0] rel_psn;
  logic [PSN_W-1:0] rel_psn_plus;
  logic [PSN_W-1:0] una_minus_one;
  logic             window_hit;
  logic             nak_window;
  logic             rsp_beyond;
  logic             past_read;
  logic             stale_drop;
  logic             clamped;
  logic [PSN_W-1:0] rel_psn_raw;
  logic [PSN_W-1:0] rel_plus_raw;
  logic [PSN_W-1:0] rel_live_less;
  logic [PSN_W-1:0] rel_live;
  logic             plus_zero_raw;
  logic             live_zero;
  logic             plus_zero;
  logic [PSN_W-1:0] horizon_q;
  logic [PSN_W-1:0] walk_psn_plus;
  logic             ack_void;
  logic             fire_live;
  logic             nak_skip;
  logic             w_accept;
  logic             b_wait;
  logic             enter_ack;
  logic             first_read;
  logic             early_read;
  logic             resume;
  logic             walk_can_resume;
  logic             walk_can_start;
  logic             walk_port_free;
  logic             stop;
  logic             ctx_rsp;
  logic             search_done;
  logic             apply_done;

  // ===========================================================================
  // Bound stage
  // ===========================================================================

  lyr_rtx_bound #(
      .rec_t(rec_t),
      .row_t(row_t)
  ) u_bound (
      .clk              (clk),
      .rst_n            (rst_n),
      .c_bound          (c_bound),
      .c_rec            (c_rec),
      .c_known          (c_known),
      .row_rdata        (row_rdata),
      .ack_cancel       (ack_cancel),
      .finish_go        (finish_go),
      .fin_done         (fin_done),
      .fin_key          (fin_key),
      .row_q            (row_q),
      .row_finish       (row_finish),
      .handoff          (handoff),
      .b_valid          (b_valid),
      .b_rec            (b_rec),
      .row_b            (row_b),
      .b_rel_psn        (b_rel_psn),
      .b_rel_psn_plus   (b_rel_psn_plus),
      .b_rel_live       (b_rel_live),
      .b_rel_live_less  (b_rel_live_less),
      .b_rel_horizon    (b_rel_horizon),
      .b_una_minus_one  (b_una_minus_one),
      .b_walk_in_window (b_walk_in_window),
      .b_plus_in_window (b_plus_in_window),
      .b_live_below_plus(b_live_below_plus),
      .b_clamp          (b_clamp),
      .b_past_read      (b_past_read),
      .b1_valid         (b1_valid),
      .b1_qpn           (b1_qpn)
  );

  assign b_qpn = b_rec.qpn;

  // ===========================================================================
  // Decision
  // ===========================================================================

  assign state_drop = !known_q || row_w.state != QPS_RTS;
  assign walk_drop = state_drop || !window_hit || rsp_beyond;
  assign ack_void = !walk_drop && (row_w.empty || plus_zero);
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
  assign nak_skip = plus_zero;

  // A NAK past the response of a Read that a rewind left unsent passes a
  // response that the repeated request will bring. The send state stands before
  // that response, so the NAK acknowledges the PSNs before the live PSN and is
  // not counted. With nothing to acknowledge it is dropped at once.
  assign nak_stale = rec_is_nak && past_read;
  assign stale_drop = nak_stale && nak_skip;

  always_comb begin
    unique case (rec_kind)
      REC_SEQ: begin
        rec_drop = state_drop || !nak_window || row_w.retry.rnr_wait
            || row_w.retry.nak_valid && row_w.retry.nak_psn == rec_psn;
      end
      REC_RNR, REC_FATAL: rec_drop = state_drop || !nak_window || row_w.retry.rnr_wait;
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
  assign nak_settled = decide_rec && !rec_drop && !nak_stale && rec_is_nak && nak_skip
      || finish_go && fin_job == JOB_REC && rec_is_nak && !walk_implied && !nak_stale;

  assign walk_skip = (job == JOB_REC) ? rec_drop || !rec_is_nak || nak_skip
      : job != JOB_ACK || check_nak || walk_drop || ack_void;

  // A NAK first passes through the ACK path, which reads its row and drops it
  // there when it cannot act. Only a NAK that can act asks for a hold.
  assign nak_pass = decide_check && !rec_drop && !stale_drop;
  assign decide_done = decide_ack && walk_skip || decide_check && (rec_drop || stale_drop);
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
          else if (job == JOB_REC && (rec_drop || stale_drop)) state <= ST_RELEASE;
          else if (job == JOB_REC && walk_skip) state <= ST_HEAD;
          else if (first_read || resume) state <= ST_WALK;
        end
        ST_WALK: begin
          if (stop && job == JOB_REC) state <= ST_FINISH;
          else if (stop) state <= handoff ? ST_DECIDE : ST_IDLE;
        end
        ST_FINISH: begin
          if (!finish_go) state <= ST_FINISH;
          else if (rec_is_nak && (walk_implied && row_finish.mode.run.ignore || nak_stale)) begin
            state <= ST_RELEASE;
          end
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
      past_read    <= 1'b0;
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
      rsp_beyond   <= row_b.state == QPS_RTS && b_live_below_plus && b_rec.is_rsp;
      past_read    <= b_past_read;
      clamped      <= b_clamp;
    end else if (finish_go && fin_job == JOB_REC && rec_is_nak && walk_implied) begin
      rec_kind <= REC_IMPLIED;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      row_w         <= row_b;
      rel_psn_raw   <= b_rel_psn;
      rel_plus_raw  <= b_rel_psn_plus;
      rel_live_less <= b_rel_live_less;
      rel_live      <= b_rel_live;
      plus_zero_raw <= b_rec.psn_plus == row_b.una;
      live_zero     <= row_b.mode.run.live == row_b.una;
      rel_horizon   <= b_rel_horizon;
      una_minus_one <= b_una_minus_one;
    end
  end

  // The clamp at the live PSN is applied in DECIDE, a cycle before the walk
  // first compares, to keep the mux off the window checks of the bound stage.
  assign plus_zero = clamped ? live_zero : plus_zero_raw;

  always_ff @(posedge clk) begin
    if (state == ST_DECIDE) begin
      rel_psn      <= clamped ? rel_live_less : rel_psn_raw;
      rel_psn_plus <= clamped ? rel_live : rel_plus_raw;
    end
  end

  // implied sequence error seen by the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_implied <= 1'b0;
    else if (first_read || resume) walk_implied <= 1'b0;
    else if (implied) walk_implied <= 1'b1;
  end

  // ===========================================================================
  // Walk of the acknowledged entries
  // ===========================================================================

  // A walk starts only with a completion slot free for its first entry, and
  // not before the finish stage has used the previous walk's result.
  assign walk_port_free = !c_extend;
  assign first_read = state == ST_DECIDE && !walk_skip && walk_can_start && walk_port_free
      && (!fin_valid || finish_go);

  // The head entry of a record that may walk is read as the record enters the
  // stage, unless an issue record uses the ports in that cycle, so a record
  // that retires one entry leaves after three cycles.
  assign early_read = handoff && !b_rec.check_nak && (b_rec.job == JOB_ACK || b_rec.job == JOB_REC)
      && !row_b.empty && !take_entry && walk_port_free;
  assign resume = state == ST_DECIDE && !walk_skip && early_sent && walk_can_resume
      && (!fin_valid || finish_go);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) early_sent <= 1'b0;
    else early_sent <= early_read;
  end

  lyr_rtx_walk #(
      .CFG       (CFG),
      .entry_t   (entry_t),
      .head_t    (head_t),
      .CMPL_DEPTH(CMPL_DEPTH)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy         (walk_busy),
      .can_start    (walk_can_start),
      .start        (first_read),
      .can_resume   (walk_can_resume),
      .resume       (resume),
      .early        (early_read),
      .early_head   (row_b.head),
      .early_tail   (row_b.tail),
      .port_free    (walk_port_free),
      .more         (walk_more),
      .loading      (walk_loading),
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
  // Rewind, error and reset moves of the held QP
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (state == ST_TRUNC) horizon_q <= horizon_new;
  end

  lyr_rtx_recover #(
      .CFG        (CFG),
      .row_t      (row_t),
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

  logic unused_fields;
  assign unused_fields = ^{b_rec.walk_psn, row_finish};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_recovery_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_TRUNC || state == ST_APPLY |-> hold_held && hold_qpn == row_key)
  else $error("lyr_rtx_decide: recovery of QP %0d without its hold", row_key);

  a_walk_result_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_read || resume |-> !fin_valid || finish_go)
  else $error("lyr_rtx_decide: walk started before the finish stage used the last result");

  a_cancel_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_cancel |-> !handoff && !(b_valid && b_rec.job != JOB_ACK)
          && !(c_bound && c_rec.job != JOB_ACK))
  else $error("lyr_rtx_decide: cancel met a record that is not an acknowledgement");

  a_nak_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) nak_pass |-> !fin_valid)
  else
    $error(
        "lyr_rtx_decide: NAK of QP %0d passed with an older record in the finish stage", row_key
    );

  a_enter_kept :
  assert property (@(posedge clk) disable iff (!rst_n) enter_ack |-> !ack_cancel)
  else $error("lyr_rtx_decide: ACK record of QP %0d cancelled as it entered the walk", b_rec.qpn);

  // nothing at or past the live PSN is acknowledged, in a replay or not
  a_ack_below_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_DECIDE && job == JOB_ACK && !walk_drop && !clamped |-> rel_plus_raw <= rel_live)
  else $error("lyr_rtx_decide: record of QP %0d acknowledges past the live PSN", row_key);

  // records of one QP reach the walk in pick order, after the last one's finish
  a_qp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff |-> !(fin_valid && fin_key == b_rec.qpn)
          && !(state != ST_IDLE && row_key == b_rec.qpn))
  else $error("lyr_rtx_decide: record of QP %0d passed its predecessor", b_rec.qpn);

  // a NAK past an unsent Read is past the live PSN, and its walk finds no Read
  a_stale_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) decide_rec && nak_stale |-> clamped)
  else $error("lyr_rtx_decide: NAK of QP %0d past an unsent Read is not cut back", row_key);

  a_stale_no_implied :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_FINISH && finish_go && nak_stale |-> !walk_implied)
  else $error("lyr_rtx_decide: NAK of QP %0d past an unsent Read met a tracked one", row_key);
`endif

endmodule
