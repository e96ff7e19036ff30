// =============================================================================
// lyr_rtx_select.sv : retransmit input queues, record choice and hold
// =============================================================================

module lyr_rtx_select
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG    = LYR_CFG,
    parameter type rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type rd_err_t    = lyr_pkg::rd_err_t,
    parameter type tmr_fire_t  = lyr_pkg::tmr_fire_t,
    parameter type hold_req_t  = lyr_pkg::hold_req_t,
    parameter int  ISS_DEPTH   = 8,
    parameter int  ACK_DEPTH   = 8,
    parameter int  CFG_DEPTH   = 2,
    parameter int  FIRE_DEPTH  = 2,
    parameter int  TURN_PICKS  = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic ready_en,
    output logic queued,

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

    input  logic    rd_err_valid,
    input  rd_err_t rd_err,
    output logic    rd_err_ready,

    input  logic      fire_valid,
    input  tmr_fire_t fire,
    output logic      fire_ready,

    // queue heads, popped by the engine
    output logic             cfg_head_valid,
    output rtx_cfg_t         cfg_head,
    input  logic             cfg_pop,
    output logic             iss_head_valid,
    output issue_rec_t       iss_head,
    output logic             ack_head_valid,
    output ack_rec_t         ack_head,
    output ack_rec_t         ack_next,
    input  logic       [1:0] ack_pops,
    input  logic             ack_cancel,
    output rd_err_t          err_head,
    input  logic             err_pop,
    output tmr_fire_t        fire_head,
    input  logic             fire_pop,

    // choice, one record per cycle
    input logic pick,
    input logic pipe_empty,
    input logic iss_free,
    input logic ack_free_lane,
    input logic entry_avail,
    input logic room,
    input logic cmpl_room,
    input logic ack_stall,
    input logic flush_rec_valid,
    input logic [QPN_W-1:0] flush_rec_qpn,
    output logic take_cfg,
    output logic take_append,
    output logic take_extend,
    output logic take_live,
    output logic take_other,
    output logic take_rec,
    output logic take_fire,
    output logic take_flush,
    output logic take_ack,
    output logic take_junk,
    output logic [QPN_W-1:0] pick_qpn,
    // an acknowledgement that passed a missing Read response
    input logic implied_set,
    output logic ack_implied,
    input logic nak_pass,

    // source of the recovery under way
    output logic rec_cfg,
    output logic rec_err,
    output logic rec_fire,
    output logic rec_nak,

    // hold of the QP under recovery
    input  logic                  release_hold,
    output logic                  hold_valid,
    output hold_req_t             hold,
    output logic                  hold_busy,
    output logic                  hold_held,
    output logic      [QPN_W-1:0] hold_qpn
);

  typedef enum logic [1:0] {
    HOLD_NONE,
    HOLD_WAIT,
    HOLD_HELD
  } hold_state_e;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  localparam int ISS_PTR_W = $clog2(ISS_DEPTH);
  localparam int ISS_CNT_W = $clog2(ISS_DEPTH + 1);
  localparam int ACK_PTR_W = $clog2(ACK_DEPTH);
  localparam int ACK_CNT_W = $clog2(ACK_DEPTH + 1);

  logic                            cfg_in_ready;
  logic                            err_queued;
  logic                            fire_in_ready;
  logic                            err_head_valid;
  logic                            fire_head_valid;
  logic [ $clog2(CFG_DEPTH+1)-1:0] cfg_count_unused;
  logic [$clog2(FIRE_DEPTH+1)-1:0] fire_count_unused;
  logic                            err_discard;
  logic                            err_locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_en <= 1'b0;
    else ready_en <= 1'b1;
  end

  assign queued = iss_head_valid || ack_head_valid || cfg_head_valid || err_queued
      || fire_head_valid;

  assign rtx_cfg_ready = cfg_in_ready && ready_en;
  assign fire_ready = fire_in_ready && ready_en;

  // the queue pointers wrap by overflow
  if ((ISS_DEPTH & (ISS_DEPTH - 1)) != 0 || (ACK_DEPTH & (ACK_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("lyr_rtx_select: issue and ACK queue depths must be powers of two");
  end

  // issue queue, searched by QP for the ACK record about to be picked
  issue_rec_t                 iss_mem     [ISS_DEPTH];
  logic       [ISS_PTR_W-1:0] iss_wr_ptr;
  logic       [ISS_PTR_W-1:0] iss_rd_ptr;
  logic       [ISS_CNT_W-1:0] iss_count;
  logic                       iss_push;
  logic                       iss_pop;
  logic       [ISS_DEPTH-1:0] iss_names;
  logic       [ISS_PTR_W-1:0] iss_rd_next;
  issue_rec_t                 iss_stay;
  issue_rec_t                 iss_next;
  issue_rec_t                 iss_head_q;

  assign iss_ready      = iss_count != ISS_CNT_W'(ISS_DEPTH) && ready_en;
  assign iss_push       = iss_valid && iss_ready;
  assign iss_head_valid = iss_count != '0;
  assign iss_head       = iss_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_wr_ptr <= '0;
      iss_rd_ptr <= '0;
      iss_count  <= '0;
    end else begin
      if (iss_push) iss_wr_ptr <= iss_wr_ptr + 1'b1;
      if (iss_pop) iss_rd_ptr <= iss_rd_ptr + 1'b1;
      iss_count <= iss_count + ISS_CNT_W'(iss_push) - ISS_CNT_W'(iss_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (iss_push) iss_mem[iss_wr_ptr] <= iss;
  end

  // The head is kept in a register of its own, so the pick's stage compares
  // start from a flop rather than the queue's read mux. Both candidates are
  // read ahead, and the pop only chooses between them.
  assign iss_rd_next = iss_rd_ptr + 1'b1;
  assign iss_stay    = (iss_push && iss_wr_ptr == iss_rd_ptr) ? iss : iss_mem[iss_rd_ptr];
  assign iss_next    = (iss_push && iss_wr_ptr == iss_rd_next) ? iss : iss_mem[iss_rd_next];

  always_ff @(posedge clk) begin
    iss_head_q <= iss_pop ? iss_next : iss_stay;
  end

  for (genvar i = 0; i < ISS_DEPTH; i++) begin : g_iss_names
    logic [ISS_PTR_W-1:0] offset;
    assign offset = ISS_PTR_W'(i) - iss_rd_ptr;
    assign iss_names[i] = ISS_CNT_W'(offset) < iss_count && iss_mem[i].qpn == ack_next.qpn;
  end

  // ACK queue. A record leaves at its completion, and the pick pointer runs
  // ahead of the head over the records already in the pipeline.
  ack_rec_t                 ack_mem        [ACK_DEPTH];
  logic     [ACK_PTR_W-1:0] ack_wr_ptr;
  logic     [ACK_PTR_W-1:0] ack_head_ptr;
  logic     [ACK_PTR_W-1:0] ack_pick_ptr;
  logic     [ACK_CNT_W-1:0] ack_count;
  logic     [ACK_CNT_W-1:0] ack_unpicked;
  logic                     ack_push;
  logic                     ack_next_valid;
  logic                     ack_picked;
  logic     [ACK_PTR_W-1:0] ack_head_after;

  assign ack_ready      = ack_count != ACK_CNT_W'(ACK_DEPTH) && ready_en;
  assign ack_push       = ack_valid && ack_ready;
  assign ack_head_valid = ack_count != '0;
  assign ack_next_valid = ack_unpicked != '0;
  assign ack_head       = ack_mem[ack_head_ptr];
  assign ack_next       = ack_mem[ack_pick_ptr];
  // the NAK or implied record of a recovery leaves at the release, unpicked
  assign ack_picked     = take_ack || take_junk || release_hold && rec_nak;
  assign ack_head_after = ack_head_ptr + ACK_PTR_W'(ack_pops);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wr_ptr   <= '0;
      ack_head_ptr <= '0;
      ack_pick_ptr <= '0;
      ack_count    <= '0;
      ack_unpicked <= '0;
    end else begin
      if (ack_push) ack_wr_ptr <= ack_wr_ptr + 1'b1;
      ack_head_ptr <= ack_head_after;
      ack_count    <= ack_count + ACK_CNT_W'(ack_push) - ACK_CNT_W'(ack_pops);
      if (ack_cancel) begin
        ack_pick_ptr <= ack_head_after;
        ack_unpicked <= ack_count + ACK_CNT_W'(ack_push) - ACK_CNT_W'(ack_pops);
      end else begin
        ack_pick_ptr <= ack_pick_ptr + ACK_PTR_W'(ack_picked);
        ack_unpicked <= ack_unpicked + ACK_CNT_W'(ack_push) - ACK_CNT_W'(ack_picked);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ack_push) ack_mem[ack_wr_ptr] <= ack;
  end

  lyr_fifo #(
      .T    (rtx_cfg_t),
      .DEPTH(CFG_DEPTH)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rtx_cfg_valid && rtx_cfg_ready),
      .in_data  (rtx_cfg),
      .in_ready (cfg_in_ready),
      .out_valid(cfg_head_valid),
      .out_data (cfg_head),
      .out_ready(cfg_pop),
      .count    (cfg_count_unused)
  );

  // A record leaves the queue only once the QP table has taken it or its move
  // has ended, so the pop tells the registers that the command has taken effect.
  assign rtx_cfg_applied = cfg_pop;

  lyr_rtx_errors #(
      .CFG     (CFG),
      .rd_err_t(rd_err_t)
  ) u_errors (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready_en      (ready_en),
      .rd_err_valid  (rd_err_valid),
      .rd_err        (rd_err),
      .rd_err_ready  (rd_err_ready),
      .discard_valid (err_discard),
      .discard_qpn   (rtx_cfg.qpn),
      .head_locked   (err_locked),
      .err_head_valid(err_head_valid),
      .err_head      (err_head),
      .err_pop       (err_pop),
      .err_queued    (err_queued)
  );

  lyr_fifo #(
      .T    (tmr_fire_t),
      .DEPTH(FIRE_DEPTH)
  ) u_fire_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_valid && fire_ready),
      .in_data  (fire),
      .in_ready (fire_in_ready),
      .out_valid(fire_head_valid),
      .out_data (fire_head),
      .out_ready(fire_pop),
      .count    (fire_count_unused)
  );

  // ===========================================================================
  // Recovery sources
  // ===========================================================================

  // A MODIFY to ERROR or RESET, a payload read error, an ACK timeout and every
  // NAK act on a held QP. An RNR fire only unblocks, so it needs no hold.

  hold_state_e             hold_state;
  logic                    cfg_move;
  logic                    nak_known;
  logic                    ack_is_nak;
  logic                    nak_passed;
  logic                    fire_ack;
  logic                    want_cfg;
  logic                    want_err;
  logic                    want_fire;
  logic                    want_nak;
  logic                    hold_start;
  logic                    hold_acked;
  logic        [QPN_W-1:0] start_qpn;

  assign cfg_move = cfg_head.modify && (cfg_head.state == QPS_ERROR || cfg_head.state == QPS_RESET);
  assign ack_is_nak = !ack_head.is_rd_rsp && ack_head.syndrome[7:5] != 3'd0;
  assign nak_known = ack_head.syndrome[7:5] == 3'b001
      || ack_head.syndrome[7:5] == 3'b011 && ack_head.syndrome[4:0] <= 5'd4;
  assign fire_ack = fire_head.kind == TMR_ACK;

  assign want_cfg = cfg_head_valid && cfg_move;
  assign want_err = err_head_valid;
  assign want_fire = fire_head_valid && fire_ack;
  assign want_nak = ack_head_valid && !ack_stall && (ack_is_nak && nak_known && nak_passed
      || ack_implied);

  always_comb begin
    start_qpn = ack_head.qpn;
    if (want_cfg) start_qpn = cfg_head.qpn;
    else if (want_err) start_qpn = err_head.qpn;
    else if (want_fire) start_qpn = fire_head.qpn;
  end

  assign hold_start = hold_state == HOLD_NONE && (want_cfg || want_err || want_fire || want_nak);

  // A context WRITE or a MODIFY to RESET drops the QP's pending read error as
  // it is queued, unless that error's move has taken the hold.
  assign err_discard = rtx_cfg_valid && rtx_cfg_ready
      && (!rtx_cfg.modify || rtx_cfg.state == QPS_RESET);
  assign err_locked = hold_state != HOLD_NONE && rec_err || hold_start && !want_cfg && want_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_cfg  <= 1'b0;
      rec_err  <= 1'b0;
      rec_fire <= 1'b0;
      rec_nak  <= 1'b0;
    end else if (hold_start) begin
      rec_cfg  <= want_cfg;
      rec_err  <= !want_cfg && want_err;
      rec_fire <= !want_cfg && !want_err && want_fire;
      rec_nak  <= !want_cfg && !want_err && !want_fire;
    end
  end

  // ===========================================================================
  // Record choice
  // ===========================================================================

  // Configuration goes first, so a QP is set up before its first issue record.
  // Configuration, recovery jobs, RNR expiries and flush records wait for an
  // empty pipeline and run alone, and no ACK record is picked while one of
  // them waits. Issue records come next. An ACK record is picked only while no
  // queued issue record names its QP, except when the head issue record waits
  // for a free tracking entry, which only acknowledgements can free. A recovery
  // source stays at the head of its queue until its QP is held. Nothing from
  // the ACK queue is picked while a completion waits on a full CQ.

  // A job that runs alone lets at most TURN_PICKS issue records pass it, then
  // takes its turn: issue records stop until the pipeline drains and the job
  // is taken. The drain needs nothing from the segmenter, so the issue queue
  // may back up meanwhile.

  logic take_iss;
  logic take_entry;
  logic iss_read;
  logic iss_blocked;
  logic rec_ready;
  logic ack_free;
  logic ack_parked;
  logic next_is_nak;
  logic next_known;
  logic cfg_wait;
  logic rec_wait;
  logic fire_wait;
  logic flush_wait;
  logic lone;
  logic ack_order_ok;
  logic iss_row;
  logic job_wait;
  logic turn;

  localparam int TURN_W = $clog2(TURN_PICKS + 1);

  logic [TURN_W-1:0] turn_picks;

  assign iss_read = iss_head.kind == ISS_READ
      || iss_head.kind == ISS_REPLAY && iss_head.wqe_op == 2'(WQE_READ);
  assign iss_blocked = (iss_head.kind == ISS_MESSAGE || iss_read) && !entry_avail;
  assign rec_ready = hold_state == HOLD_HELD;

  assign cfg_wait = cfg_head_valid && !cfg_move;
  assign rec_wait = rec_ready && !(rec_nak && ack_stall);
  assign fire_wait = fire_head_valid && !fire_ack;
  assign flush_wait = flush_rec_valid && cmpl_room;

  // turn of a waiting job
  assign job_wait = rec_wait || fire_wait || flush_wait;
  assign turn = job_wait && turn_picks == TURN_W'(TURN_PICKS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_picks <= '0;
    else if (take_rec || take_fire || take_flush) turn_picks <= '0;
    else if (job_wait && take_iss) turn_picks <= turn_picks + 1'b1;
  end

  assign take_cfg = pick && room && cfg_wait && pipe_empty;
  assign take_other = pick && room && !cfg_wait && !turn && iss_head_valid
      && iss_head.kind == ISS_HOLD_ACK;
  // an issue record that takes a row and a tracking entry
  assign iss_row = !cfg_wait && !turn && iss_head_valid && iss_head.kind != ISS_HOLD_ACK
      && !iss_blocked && iss_free;
  assign take_entry = pick && room && iss_row;
  assign take_append = take_entry && iss_head.kind == ISS_MESSAGE;
  assign take_extend = take_entry && iss_read;
  assign take_live = take_entry && iss_head.kind == ISS_REPLAY && !iss_read;
  assign take_iss = take_other || take_entry;

  assign lone = pick && room && !cfg_wait && !take_iss && pipe_empty;
  assign take_rec = lone && rec_wait;
  assign take_fire = lone && !rec_wait && fire_wait;
  assign take_flush = lone && !rec_wait && !fire_wait && flush_wait;

  assign next_is_nak = !ack_next.is_rd_rsp && ack_next.syndrome[7:5] != 3'd0;
  assign next_known = ack_next.syndrome[7:5] == 3'b001
      || ack_next.syndrome[7:5] == 3'b011 && ack_next.syndrome[4:0] <= 5'd4;
  // A MODIFY to ERROR or RESET parks the ACK queue from the cycle it reaches
  // the head of its queue, through the wait for its hold. ACK records that
  // arrive behind it would otherwise complete WQEs that the move must flush.
  assign ack_parked = ack_implied || nak_passed || want_cfg;
  assign ack_order_ok = iss_names == '0 || iss_head_valid && iss_head.kind != ISS_HOLD_ACK
      && iss_blocked;

  assign ack_free = pick && room && !cfg_wait && !rec_wait && !fire_wait && !flush_wait
      && !take_iss && ack_next_valid && !ack_stall && !ack_parked && ack_order_ok;
  assign take_ack = ack_free && ack_free_lane && (!next_is_nak || next_known);
  // an unknown NAK is dropped at once, so only with nothing ahead of it
  assign take_junk = ack_free && next_is_nak && !next_known && ack_pick_ptr == ack_head_ptr;

  // The record stays at the head, so that the QP is held before it acts again.
  // Records ahead of it may complete in the same cycle, so setting wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_implied <= 1'b0;
    else if (implied_set) ack_implied <= 1'b1;
    else if (ack_pops != '0) ack_implied <= 1'b0;
  end

  // a NAK whose window check passed, waiting for its hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) nak_passed <= 1'b0;
    else if (nak_pass) nak_passed <= 1'b1;
    else if (ack_pops != '0) nak_passed <= 1'b0;
  end
  assign iss_pop = take_iss;

  // The QP comes from the waiting sources rather than the picks, so that
  // only the issue record's port check is late on the QP table read address.
  // It can differ from the picked record's QP only in a cycle without a row.
  always_comb begin
    pick_qpn = ack_next.qpn;
    if (cfg_wait) pick_qpn = cfg_head.qpn;
    else if (iss_row) pick_qpn = iss_head.qpn;
    else if (rec_wait) pick_qpn = hold_qpn;
    else if (fire_wait) pick_qpn = fire_head.qpn;
    else if (flush_wait) pick_qpn = flush_rec_qpn;
  end

  // ===========================================================================
  // Hold
  // ===========================================================================

  assign hold_acked = hold_state == HOLD_WAIT && take_other && iss_head.kind == ISS_HOLD_ACK
      && iss_head.qpn == hold_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state <= HOLD_NONE;
      hold_qpn   <= '0;
      hold_valid <= 1'b0;
      hold       <= '0;
    end else begin
      hold_valid <= hold_start || release_hold;
      hold.qpn   <= hold_start ? start_qpn : hold_qpn;
      hold.set   <= hold_start;
      if (hold_start) begin
        hold_state <= HOLD_WAIT;
        hold_qpn   <= start_qpn;
      end else if (hold_acked) begin
        hold_state <= HOLD_HELD;
      end else if (release_hold) begin
        hold_state <= HOLD_NONE;
      end
    end
  end

  assign hold_busy = hold_state != HOLD_NONE;
  assign hold_held = rec_ready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hold_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_other && iss_head.kind == ISS_HOLD_ACK |-> hold_state == HOLD_WAIT && iss_head.qpn == hold_qpn)
  else $error("lyr_rtx_select: hold acknowledgement for QP %0d not asked for", iss_head.qpn);

  a_iss_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid && !iss_ready |=> iss_valid)
  else $error("lyr_rtx_select: issue record withdrawn");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_hold |-> hold_state == HOLD_HELD)
  else $error("lyr_rtx_select: release of a hold not acknowledged");

  a_source_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_state == HOLD_HELD && rec_nak |-> ack_head_valid && ack_head.qpn == hold_qpn)
  else $error("lyr_rtx_select: NAK of held QP %0d left its queue", hold_qpn);

  a_ack_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ACK_CNT_W'(ack_pops) <= ack_count - ack_unpicked + ACK_CNT_W'(ack_picked))
  else $error("lyr_rtx_select: ACK record completed before it was picked");

  a_ack_unpicked :
  assert property (@(posedge clk) disable iff (!rst_n) ack_unpicked <= ack_count)
  else $error("lyr_rtx_select: ACK pick pointer past the tail");

  a_issue_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_ack |-> iss_names == '0 || iss_head_valid && iss_blocked)
  else $error("lyr_rtx_select: ACK record of QP %0d passed a queued issue record", ack_next.qpn);

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_cfg, take_iss, take_rec, take_fire, take_flush, take_ack, take_junk}
  ))
  else $error("lyr_rtx_select: two records picked in one cycle");

  a_pick_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_cfg || take_entry || take_rec || take_fire || take_flush || take_ack) |-> pick_qpn == (
      take_cfg ? cfg_head.qpn : take_entry ? iss_head.qpn : take_rec ? hold_qpn
      : take_fire ? fire_head.qpn : take_flush ? flush_rec_qpn : ack_next.qpn))
  else $error("lyr_rtx_select: row read for QP %0d names another QP", pick_qpn);

  // Issue records picked while a job that runs alone waits for its turn,
  // counted since the last such job was taken.
  int unsigned passed_picks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed_picks <= 0;
    else if (take_rec || take_fire || take_flush) passed_picks <= 0;
    else if ((rec_wait || fire_wait || flush_wait) && (take_other || take_entry))
      passed_picks <= passed_picks + 1;
  end

  a_job_turn :
  assert property (@(posedge clk) disable iff (!rst_n) passed_picks <= TURN_PICKS)
  else $error("lyr_rtx_select: %0d issue records picked ahead of a waiting job", passed_picks);

  a_turn_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      turn |-> !take_other && !take_entry && !take_ack && !take_junk)
  else $error("lyr_rtx_select: record picked during a job's turn");

  a_move_parks_acks :
  assert property (@(posedge clk) disable iff (!rst_n) want_cfg |-> !take_ack && !take_junk)
  else $error("lyr_rtx_select: ACK record picked past a queued move of QP %0d", cfg_head.qpn);

  a_iss_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) iss_head_valid |-> iss_head_q == iss_mem[
      iss_rd_ptr
  ])
  else $error("lyr_rtx_select: issue queue head register differs from the queue");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) hold_busy |-> $onehot(
      {rec_cfg, rec_err, rec_fire, rec_nak}
  ))
  else $error("lyr_rtx_select: hold with no single source");
`endif

endmodule
