// =============================================================================
// lyr_cmpl_order.sv : completion write order and loss checks
// =============================================================================

module lyr_cmpl_order
  import lyr_pkg::*;
#(
    parameter int LOG_SIZE = 4,
    parameter int SEQ_W    = 7
) (
    input logic clk,
    input logic rst_n,

    input logic              new_valid,
    input logic              new_cq,
    input logic [WIDX_W-1:0] new_wqe,
    input logic [       1:0] consume,
    input logic              aw_ready,
    input logic              w_ready,
    input logic              b_go,
    input logic [ SEQ_W-1:0] pick
);

  localparam int CQS = 2;
  localparam int SIZE = 1 << LOG_SIZE;
  localparam int CQE_BYTES = 32;
  localparam int B_W = 9;

  // CQ 1 sits just below 4 GB, so its slot addresses exercise the carry into
  // the upper address half.
  localparam logic [63:0] BASE[CQS] = '{64'h0000_0001_0000_0000, 64'h0000_0000_FFFF_FF00};

  // ===========================================================================
  // Completion source
  // ===========================================================================

  logic  cmpl_valid;
  cmpl_t cmpl;
  cmpl_t cmpl_new;
  logic  cmpl_ready;
  logic  accept;

  assign accept = cmpl_valid && cmpl_ready;

  always_comb begin
    cmpl_new         = '0;
    cmpl_new.cqn     = CQN_W'(new_cq);
    cmpl_new.wqe_idx = new_wqe;
    cmpl_new.qpn     = QPN_W'(new_wqe);
  end

  lyr_formal_hold #(
      .T(cmpl_t)
  ) u_source (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(new_valid),
      .new_data (cmpl_new),
      .valid    (cmpl_valid),
      .data     (cmpl),
      .ready    (cmpl_ready)
  );

  // ===========================================================================
  // CQ table and host
  // ===========================================================================

  // The table advances as the registers do. Software consumes entries in any
  // cycle, never past the producer index.
  logic      [ CQN_W-1:0] cq_sel;
  cq_state_t              cq_state;
  logic                   cq_adv_valid;
  logic      [ CQN_W-1:0] cq_adv_cqn;
  logic                   cq_stall;
  logic      [WIDX_W-1:0] cq_pi        [CQS];
  logic      [WIDX_W-1:0] cq_ci        [CQS];
  logic      [   CQS-1:0] cq_phase;
  logic                   active;

  logic                   aw_valid;
  axi_aw_t                aw;
  logic                   w_valid;
  axi_w_t                 w;
  logic                   b_valid;
  logic                   b_ready;
  logic      [   B_W-1:0] b_owed;

  always_comb begin
    cq_state          = '0;
    cq_state.base     = BASE[cq_sel[0]];
    cq_state.log_size = 5'(LOG_SIZE);
    cq_state.pi       = cq_pi[cq_sel[0]];
    cq_state.ci       = cq_ci[cq_sel[0]];
    cq_state.phase    = cq_phase[cq_sel[0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_phase <= '1;
      for (int cq = 0; cq < CQS; cq++) begin
        cq_pi[cq] <= '0;
        cq_ci[cq] <= '0;
      end
    end else begin
      for (int cq = 0; cq < CQS; cq++) begin
        if (cq_adv_valid && cq_adv_cqn == CQN_W'(cq)) begin
          cq_pi[cq] <= cq_pi[cq] + 1'b1;
          if (cq_pi[cq][LOG_SIZE-1:0] == '1) cq_phase[cq] <= !cq_phase[cq];
        end
        if (consume[cq] && cq_ci[cq] != cq_pi[cq]) cq_ci[cq] <= cq_ci[cq] + 1'b1;
      end
    end
  end

  assign b_valid = b_go && b_owed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_owed <= '0;
    else b_owed <= b_owed + B_W'(aw_valid && aw_ready) - B_W'(b_valid);
  end

  lyr_cmpl_writer u_writer (
      .clk         (clk),
      .rst_n       (rst_n),
      .active      (active),
      .cmpl_valid  (cmpl_valid),
      .cmpl        (cmpl),
      .cmpl_ready  (cmpl_ready),
      .cq_sel      (cq_sel),
      .cq_state    (cq_state),
      .cq_adv_valid(cq_adv_valid),
      .cq_adv_cqn  (cq_adv_cqn),
      .cq_stall    (cq_stall),
      .aw_valid    (aw_valid),
      .aw          (aw),
      .aw_ready    (aw_ready),
      .w_valid     (w_valid),
      .w           (w),
      .w_ready     (w_ready),
      .b_valid     (b_valid),
      .b_resp      (2'b00),
      .b_ready     (b_ready)
  );

  // ===========================================================================
  // Scoreboard by sequence number
  // ===========================================================================

  // Completions are numbered on entry, and again as their AW, W and CQ advance
  // leave. The watched one must leave with its own data and advance its own CQ.
  logic              aw_done;
  logic              w_done;
  logic [ SEQ_W-1:0] taken;
  logic [ SEQ_W-1:0] addressed;
  logic [ SEQ_W-1:0] written;
  logic [ SEQ_W-1:0] advanced;
  logic              armed;
  logic [ SEQ_W-1:0] watch;
  logic [ SEQ_W-1:0] watch_now;
  logic              seen;
  logic              watch_cq;
  logic [WIDX_W-1:0] watch_wqe;
  logic              w_matched;
  logic              adv_matched;
  cqe_t              entry;

  assign aw_done = aw_valid && aw_ready;
  assign w_done  = w_valid && w_ready;
  assign entry   = cqe_t'(w.data);

  lyr_formal_watch #(
      .SEQ_W(SEQ_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .armed    (armed),
      .watch    (watch),
      .watch_now(watch_now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken       <= '0;
      addressed   <= '0;
      written     <= '0;
      advanced    <= '0;
      seen        <= 1'b0;
      watch_cq    <= 1'b0;
      watch_wqe   <= '0;
      w_matched   <= 1'b0;
      adv_matched <= 1'b0;
    end else begin
      if (accept) taken <= taken + 1'b1;
      if (aw_done) addressed <= addressed + 1'b1;
      if (w_done) written <= written + 1'b1;
      if (cq_adv_valid) advanced <= advanced + 1'b1;
      if (accept && taken == watch_now && !seen) begin
        seen      <= 1'b1;
        watch_cq  <= cmpl.cqn[0];
        watch_wqe <= cmpl.wqe_idx;
      end
      if (seen && w_done && written == watch) w_matched <= 1'b1;
      if (seen && cq_adv_valid && advanced == watch) adv_matched <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A write goes to the slot that its CQ's producer index names, with the
  // phase of that pass, and the index then steps once. Together with the order
  // checks this puts the n-th completion of a CQ in slot n mod the ring size.
  // Sequence numbers wrap far above the pipeline depth, so the watched
  // completion is matched only while it is still inside.
  localparam int DEPTH = 8;

  logic [SEQ_W-1:0] aw_inside;
  logic [SEQ_W-1:0] w_inside;
  logic [SEQ_W-1:0] adv_inside;
  logic             adv_cq;
  logic [     63:0] slot_addr;
  logic             slot_ok;
  logic             data_ok;
  logic             cq_ok;
  logic             bound_ok;
  logic             invent_ok;

  assign aw_inside = taken - addressed;
  assign w_inside = taken - written;
  assign adv_inside = taken - advanced;
  assign adv_cq = cq_adv_cqn[0];
  assign slot_addr = BASE[adv_cq] + 64'(cq_pi[adv_cq][LOG_SIZE-1:0]) * CQE_BYTES;

  assign slot_ok = !cq_adv_valid ||
      (cq_adv_cqn < CQN_W'(CQS) && aw.addr == slot_addr && entry.phase == cq_phase[adv_cq]);
  assign data_ok = !(seen && !w_matched && w_done && written == watch) ||
      (entry.wqe_idx == watch_wqe && entry.qpn == 16'(QPN_W'(watch_wqe)));
  assign cq_ok = !(seen && !adv_matched && cq_adv_valid && advanced == watch) || adv_cq == watch_cq;
  assign bound_ok = aw_inside <= SEQ_W'(DEPTH) && w_inside <= SEQ_W'(DEPTH) &&
      adv_inside <= SEQ_W'(DEPTH);
  assign invent_ok = !(aw_done && aw_inside == '0) && !(w_done && w_inside == '0) &&
      !(cq_adv_valid && adv_inside == '0);

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The proof needs the state of every stage tied to the table and to the
  // sequence numbers, and each such tie is checked in the same run. A stage
  // holds the producer index of its completion, which is the table's index
  // plus the completions of the same CQ further down. The phase of an index is
  // the inverse of its bit LOG_SIZE, as the table starts at index 0, phase 1.
  localparam logic [WIDX_W-1:0] MASK = WIDX_W'(SIZE - 1);

  logic              main_valid;
  logic              skid_valid;
  cmpl_t             main_cmpl;
  logic              adv_same_iss;
  logic              adv_same_slot;
  logic              iss_same_slot;
  logic              adv_same_cap;
  logic              iss_same_cap;
  logic              slot_same_cap;
  logic  [SEQ_W-1:0] seq_iss;
  logic  [SEQ_W-1:0] seq_slot;
  logic  [SEQ_W-1:0] seq_cap;
  logic  [SEQ_W-1:0] seq_main;
  logic  [SEQ_W-1:0] seq_skid;
  logic  [SEQ_W-1:0] issued;
  logic              table_ok;
  logic              stage_ok;
  logic              count_ok;
  logic              track_ok;

  assign main_valid    = u_writer.u_in_skid.main_valid;
  assign skid_valid    = u_writer.u_in_skid.skid_valid;
  assign main_cmpl     = u_writer.u_in_skid.main_data;

  assign adv_same_iss  = cq_adv_valid && cq_adv_cqn == u_writer.iss_cmpl.cqn;
  assign adv_same_slot = cq_adv_valid && cq_adv_cqn == u_writer.slot_cmpl.cqn;
  assign iss_same_slot = u_writer.iss_valid && u_writer.iss_cmpl.cqn == u_writer.slot_cmpl.cqn;
  assign adv_same_cap  = cq_adv_valid && cq_adv_cqn == u_writer.cap_cmpl.cqn;
  assign iss_same_cap  = u_writer.iss_valid && u_writer.iss_cmpl.cqn == u_writer.cap_cmpl.cqn;
  assign slot_same_cap = u_writer.slot_valid && u_writer.slot_cmpl.cqn == u_writer.cap_cmpl.cqn;

  assign issued        = advanced + SEQ_W'(cq_adv_valid);
  assign seq_iss       = issued;
  assign seq_slot      = seq_iss + SEQ_W'(u_writer.iss_valid);
  assign seq_cap       = seq_slot + SEQ_W'(u_writer.slot_valid);
  assign seq_main      = seq_cap + SEQ_W'(u_writer.cap_valid);
  assign seq_skid      = seq_main + SEQ_W'(main_valid);

  function automatic logic stage_matches(input logic [WIDX_W-1:0] pi, input logic phase,
                                         input logic [CQN_W-1:0] cqn,
                                         input logic [WIDX_W-1:0] ahead);
    return cqn < CQN_W'(CQS) && pi == cq_pi[cqn[0]] + ahead && phase == !pi[LOG_SIZE];
  endfunction

  function automatic logic watched_is(input logic [SEQ_W-1:0] seq, input cmpl_t item);
    return !(seen && seq == watch) ||
        (item.cqn == CQN_W'(watch_cq) && item.wqe_idx == watch_wqe && item.qpn == QPN_W'(watch_wqe));
  endfunction

  always_comb begin
    table_ok = 1'b1;
    for (int cq = 0; cq < CQS; cq++) table_ok &= cq_phase[cq] == !cq_pi[cq][LOG_SIZE];
  end

  always_comb begin
    stage_ok = 1'b1;
    if (u_writer.iss_valid) begin
      stage_ok &= stage_matches(
          u_writer.iss_pi, u_writer.iss_phase, u_writer.iss_cmpl.cqn, WIDX_W'(adv_same_iss)
      );
      stage_ok &= u_writer.iss_mask == MASK && !u_writer.iss_size_max;
      stage_ok &= {u_writer.iss_addr_hi, 32'd0} + 64'(u_writer.iss_addr_lo) ==
          BASE[u_writer.iss_cmpl.cqn[0]] + 64'(u_writer.iss_pi & MASK) * CQE_BYTES;
      stage_ok &= u_writer.iss_addr_hi_inc == u_writer.iss_addr_hi + 32'd1;
    end
    if (u_writer.slot_valid) begin
      stage_ok &= stage_matches(
          u_writer.slot_pi,
          u_writer.slot_phase,
          u_writer.slot_cmpl.cqn,
          WIDX_W'(adv_same_slot) + WIDX_W'(iss_same_slot)
      );
      stage_ok &= u_writer.slot_mask == MASK && !u_writer.slot_size_max;
      stage_ok &= u_writer.slot_base == BASE[u_writer.slot_cmpl.cqn[0]];
    end
    if (u_writer.cap_valid) begin
      stage_ok &= stage_matches(
          u_writer.cap_pi_next,
          !u_writer.cap_pi_next[LOG_SIZE],
          u_writer.cap_cmpl.cqn,
          WIDX_W'(adv_same_cap) + WIDX_W'(iss_same_cap) + WIDX_W'(slot_same_cap)
      );
      stage_ok &= u_writer.cap_phase == !u_writer.cap_pi[LOG_SIZE];
      stage_ok &= u_writer.cap_log_size == 5'(LOG_SIZE);
      stage_ok &= u_writer.cap_base == BASE[u_writer.cap_cmpl.cqn[0]];
    end
    stage_ok &= cmpl.cqn < CQN_W'(CQS) && cmpl.qpn == QPN_W'(cmpl.wqe_idx);
    if (main_valid) stage_ok &= main_cmpl.cqn < CQN_W'(CQS);
    if (skid_valid) stage_ok &= u_writer.u_in_skid.skid_data.cqn < CQN_W'(CQS);
  end

  // every completion inside is counted once, and nothing else
  assign count_ok = taken == seq_skid + SEQ_W'(skid_valid) &&
      addressed + SEQ_W'(aw_valid) == issued && written + SEQ_W'(w_valid) == issued &&
      b_owed == u_writer.pending_b;

  // The watched completion is wherever its sequence number says. Until it is
  // taken no counter has passed it, because all of them start at zero.
  assign track_ok = (armed || (taken == '0 && !seen)) &&
      (seen || (taken <= watch && advanced <= taken)) &&
      (!adv_matched || seen) && (!w_matched || adv_matched) &&
      (!seen || adv_matched || SEQ_W'(watch - advanced) < SEQ_W'(taken - advanced)) &&
      (!adv_matched || w_matched || (written == watch && w_valid)) &&
      (!cq_adv_valid || !seen || advanced != watch || adv_matched || adv_cq == watch_cq) &&
      (!u_writer.iss_valid || adv_matched || watched_is(
      seq_iss, u_writer.iss_cmpl
  )) && (!u_writer.slot_valid || adv_matched || watched_is(
      seq_slot, u_writer.slot_cmpl
  )) && (!u_writer.cap_valid || adv_matched || watched_is(
      seq_cap, u_writer.cap_cmpl
  )) && (!main_valid || adv_matched || watched_is(
      seq_main, main_cmpl
  )) && (!skid_valid || adv_matched || watched_is(
      seq_skid, u_writer.u_in_skid.skid_data
  )) && (!w_valid || !seen || written != watch || w_matched ||
         (entry.wqe_idx == watch_wqe && entry.qpn == 16'(QPN_W'(watch_wqe))));

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (slot_ok);
      assert (data_ok);
      assert (cq_ok);
      assert (bound_ok);
      assert (invent_ok);
      assert (table_ok);
      assert (stage_ok);
      assert (count_ok);
      assert (track_ok);
    end
  end
`else
  a_cmpl_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok)
  else $error("lyr_cmpl_order: CQ %0d written at %h, not at %h", adv_cq, aw.addr, slot_addr);
  a_cmpl_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_ok)
  else $error("lyr_cmpl_order: completion %0d written with the wrong data", watch);
  a_cmpl_cq :
  assert property (@(posedge clk) disable iff (!rst_n) cq_ok)
  else $error("lyr_cmpl_order: completion %0d advanced the wrong CQ", watch);
  a_cmpl_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("lyr_cmpl_order: more completions inside than the pipeline holds");
  a_cmpl_invented :
  assert property (@(posedge clk) disable iff (!rst_n) invent_ok)
  else $error("lyr_cmpl_order: completion written that never entered");
  a_cmpl_table :
  assert property (@(posedge clk) disable iff (!rst_n) table_ok)
  else $error("lyr_cmpl_order: CQ table phase out of step with its index");
  a_cmpl_stages :
  assert property (@(posedge clk) disable iff (!rst_n) stage_ok)
  else $error("lyr_cmpl_order: a stage holds a producer index the table does not give");
  a_cmpl_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("lyr_cmpl_order: completions inside do not add up");
  a_cmpl_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_cmpl_order: completion %0d is not where its number puts it", watch);
`endif

endmodule
