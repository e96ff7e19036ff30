// =============================================================================
// lyr_sched.sv : doorbell coalescing and QP scheduler
// =============================================================================

module lyr_sched
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      sched_cfg_t = lyr_pkg::sched_cfg_t,
    parameter type      fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type      work_upd_t  = lyr_pkg::work_upd_t,
    parameter type      grant_t     = lyr_pkg::grant_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      cred_req_t  = lyr_pkg::cred_req_t,
    parameter type      cred_rsp_t  = lyr_pkg::cred_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input glb_cfg_t glb_cfg,

    // per-QP configuration
    input logic       sched_cfg_valid,
    input sched_cfg_t sched_cfg,

    // fetch needed, from prefetch
    input logic             fetch_need_valid,
    input logic [QPN_W-1:0] fetch_need_qpn,

    // fetch picker
    output logic       fetch_req_valid,
    output fetch_req_t fetch_req,
    input  logic       fetch_req_ready,

    // has-work updates, from prefetch
    input logic      work_upd_valid,
    input work_upd_t work_upd,

    // send picker
    output logic   grant_valid,
    output grant_t grant,
    input  logic   grant_ready,

    // check-in without release, from segmenter
    input logic             checkin_valid,
    input logic [QPN_W-1:0] checkin_qpn,

    // holds, one per owner
    input  logic      [HOLD_OWNERS-1:0] hold_valid,
    input  hold_req_t                   hold               [HOLD_OWNERS],
    output logic                        regs_hold_ack_valid,
    output logic      [      QPN_W-1:0] regs_hold_ack_qpn,

    // recovery blocking, from retransmit
    input logic             block_valid,
    input logic [QPN_W-1:0] block_qpn,
    input logic             block_set,
    input logic             block_read,

    // recovery blocks, to prefetch
    output logic [CFG.num_qp-1:0] rtx_blocked,

    // Read limit gate, from the segmenter
    input logic             read_gate_valid,
    input logic [QPN_W-1:0] read_gate_qpn,

    // PSN credits
    input  logic                   credit_ret_valid,
    input  logic      [CRED_W-1:0] credit_ret,
    input  logic                   cred_req_valid,
    input  cred_req_t              cred_req,
    output logic                   cred_rsp_valid,
    output cred_rsp_t              cred_rsp,
    output logic      [CRED_W-1:0] credit_free
);

  localparam int NUM_QP = CFG.num_qp;
  localparam int ROUND_W = 8;
  localparam int WEIGHT_W = 4;
  localparam int WANT_W = 9;
  localparam int GRANT_DEPTH = 2;
  localparam int GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int PICK_GROUP_W = 32;
  localparam int PICK_GROUPS = NUM_QP / PICK_GROUP_W;
  localparam int PICK_LOW_W = $clog2(PICK_GROUP_W);

  // weight and round credit of one QP
  typedef struct packed {
    logic [ROUND_W-1:0]  round;   // round of the last grant
    logic [WEIGHT_W-1:0] left;    // grants left in that round
    logic [WEIGHT_W-1:0] weight;  // weight minus one
  } wrr_entry_t;

  localparam int WRR_W = $bits(wrr_entry_t);

  // bit of a QP bitmap at a pick given in decoded form
  function automatic logic picked_bit(input logic [NUM_QP-1:0] bits,
                                      input logic [PICK_GROUPS-1:0] group_hot,
                                      input logic [PICK_GROUP_W-1:0] low_hot);
    logic [PICK_GROUPS-1:0] hit;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      hit[g] = group_hot[g] && |(bits[g*PICK_GROUP_W+:PICK_GROUP_W] & low_hot);
    end
    return |hit;
  endfunction

  // x - 1 flips the lowest set bit and every bit below it
  function automatic logic [CRED_W-1:0] decrement(input logic [CRED_W-1:0] value);
    logic [CRED_W-1:0] below;
    below = value << 1;
    for (int step = 1; step < CRED_W; step *= 2) below |= below << step;
    return value ^ ~below;
  endfunction

  // ===========================================================================
  // Per-QP bitmaps
  // ===========================================================================

  logic [NUM_QP-1:0] has_work;
  logic [NUM_QP-1:0] busy;
  logic [NUM_QP-1:0] held         [HOLD_OWNERS];
  logic [NUM_QP-1:0] ack_pending  [HOLD_OWNERS];
  logic [NUM_QP-1:0] blocked_regs;
  logic [NUM_QP-1:0] blocked_rtx;
  logic [NUM_QP-1:0] read_gated;
  logic [NUM_QP-1:0] spent;
  logic [NUM_QP-1:0] fetch_needed;

  logic [NUM_QP-1:0] held_any;
  logic [NUM_QP-1:0] ack_any;
  logic [NUM_QP-1:0] in_round;
  logic [NUM_QP-1:0] eligible;
  logic [NUM_QP-1:0] ack_request;
  logic              round_end;

  always_comb begin
    held_any = '0;
    ack_any  = '0;
    for (int owner = 0; owner < HOLD_OWNERS; owner++) begin
      held_any |= held[owner];
      ack_any |= ack_pending[owner];
    end
  end

  // Busy QPs stay in the round, so a heavy QP in the pipeline keeps it open.
  assign in_round    = has_work & ~held_any & ~blocked_regs & ~blocked_rtx & ~read_gated;
  assign eligible    = in_round & ~busy & ~spent;
  assign ack_request = ack_any & ~busy;
  assign round_end   = |spent && !(|(in_round & ~spent));

  // ===========================================================================
  // Send picker
  // ===========================================================================

  logic                    send_pick_valid;
  logic [       QPN_W-1:0] send_pick_qpn;
  logic [ PICK_GROUPS-1:0] send_pick_group_hot;
  logic [PICK_GROUP_W-1:0] send_pick_low_hot;
  logic                    send_pick_taken;
  logic [      NUM_QP-1:0] send_pick_hot;
  logic                    send_pick_eligible;
  logic                    send_pick_ok;
  logic                    grant_packet;

  lyr_sched_pick #(
      .WIDTH  (NUM_QP),
      .GROUP_W(PICK_GROUP_W)
  ) u_send_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (eligible),
      .pick_valid    (send_pick_valid),
      .pick_idx      (send_pick_qpn),
      .pick_group_hot(send_pick_group_hot),
      .pick_low_hot  (send_pick_low_hot),
      .pick_taken    (send_pick_taken)
  );

  // ===========================================================================
  // Hold acknowledgements
  // ===========================================================================

  logic                    ack_pick_valid;
  logic [       QPN_W-1:0] ack_qpn;
  logic [ PICK_GROUPS-1:0] ack_group_hot;
  logic [PICK_GROUP_W-1:0] ack_low_hot;
  logic                    ack_pick_taken;
  logic                    ack_idle;
  logic                    ack_rtx_due;
  logic                    ack_regs_due;
  logic                    ack_push;

  lyr_sched_pick #(
      .WIDTH  (NUM_QP),
      .GROUP_W(PICK_GROUP_W)
  ) u_ack_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (ack_request),
      .pick_valid    (ack_pick_valid),
      .pick_idx      (ack_qpn),
      .pick_group_hot(ack_group_hot),
      .pick_low_hot  (ack_low_hot),
      .pick_taken    (ack_pick_taken)
  );

  // A held QP is never granted, so once it is seen idle it stays idle.
  assign ack_idle = ack_pick_valid && !picked_bit(busy, ack_group_hot, ack_low_hot);
  assign ack_rtx_due = ack_idle && picked_bit(ack_pending[HOLD_RTX], ack_group_hot, ack_low_hot);
  assign ack_regs_due = ack_idle && picked_bit(ack_pending[HOLD_REGS], ack_group_hot, ack_low_hot);

  // ===========================================================================
  // Grant channel
  // ===========================================================================

  grant_t                   grant_in;
  logic                     grant_in_valid;
  logic                     grant_in_ready;
  logic   [GRANT_CNT_W-1:0] grant_count_unused;

  // a HOLD_ACK goes first, so that a stream of packet grants can't starve it
  assign ack_push = ack_rtx_due && grant_in_ready;
  assign ack_pick_taken = ack_pick_valid && (!ack_rtx_due || ack_push);

  always_comb begin
    grant_in      = '0;
    grant_in.qpn  = ack_push ? ack_qpn : send_pick_qpn;
    grant_in.kind = ack_push ? GNT_HOLD_ACK : GNT_PACKET;
  end

  assign grant_in_valid = ack_push || grant_packet;

  lyr_fifo #(
      .T    (grant_t),
      .DEPTH(GRANT_DEPTH)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_in_valid),
      .in_data  (grant_in),
      .in_ready (grant_in_ready),
      .out_valid(grant_valid),
      .out_data (grant),
      .out_ready(grant_ready),
      .count    (grant_count_unused)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_hold_ack_valid <= 1'b0;
      regs_hold_ack_qpn   <= '0;
    end else begin
      regs_hold_ack_valid <= ack_regs_due;
      if (ack_regs_due) regs_hold_ack_qpn <= ack_qpn;
    end
  end

  // ===========================================================================
  // PSN credits
  // ===========================================================================

  logic [CRED_W-1:0] free_count;
  logic              cred_pending;
  logic [WANT_W-1:0] cred_want;
  logic [WANT_W-1:0] cred_got;
  logic [CRED_W-1:0] credit_back;
  logic [CRED_W-1:0] free_returned;
  logic [CRED_W-1:0] free_after_grant;
  logic [CRED_W-1:0] free_after_answer;
  logic              cred_short;

  assign cred_short = {{(CRED_W - WANT_W) {1'b0}}, cred_want} > free_count;
  assign cred_got = cred_short ? free_count[WANT_W-1:0] : cred_want;

  assign credit_back = credit_ret_valid ? credit_ret : '0;
  assign credit_free = free_count;

  // The grant decision arrives late from the 1,024-bit pick lookup, so it
  // only selects between two finished counts. The grant's decrement is written
  // as logic, because synthesis merges two subtracts of one sum into a single
  // adder behind the select. A grant and a credit answer never share a cycle.
  // A short answer hands out every free credit and leaves only the returned
  // ones, so the compare selects a result and is kept off the subtract.
  assign free_returned = free_count + credit_back;
  assign free_after_grant = decrement(free_returned);
  assign free_after_answer = (cred_pending && cred_short) ? credit_back
      : free_returned - (cred_pending ? CRED_W'(cred_want) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count     <= CRED_W'(CFG.psn_credits);
      cred_pending   <= 1'b0;
      cred_want      <= '0;
      cred_rsp_valid <= 1'b0;
      cred_rsp       <= '0;
    end else begin
      free_count     <= grant_packet ? free_after_grant : free_after_answer;
      cred_pending   <= cred_req_valid;
      cred_rsp_valid <= cred_pending;
      if (cred_req_valid) cred_want <= cred_req.want;
      if (cred_pending) cred_rsp.got <= cred_got;
    end
  end

  // ===========================================================================
  // Grant decision
  // ===========================================================================

  logic cfg_pending;
  logic stop_now;

  // The pick is checked against the live bitmaps in the cycle that sets busy,
  // so a hold or block that arrived while it was in the picker cancels it.
  // Every check uses the decoded pick, which reaches each bitmap bit through
  // one AND gate instead of a 1,024-way mux on the index.
  always_comb begin
    for (int g = 0; g < PICK_GROUPS; g++) begin
      send_pick_hot[g*PICK_GROUP_W+:PICK_GROUP_W] = send_pick_low_hot
          & {PICK_GROUP_W{send_pick_group_hot[g]}};
    end
  end

  assign send_pick_eligible = |(eligible & send_pick_hot);

  function automatic logic is_send_pick(input logic [QPN_W-1:0] qpn);
    return send_pick_group_hot[qpn[QPN_W-1:PICK_LOW_W]] && send_pick_low_hot[qpn[PICK_LOW_W-1:0]];
  endfunction

  // a hold or block arriving in this very cycle is not in the bitmaps yet
  always_comb begin
    stop_now = block_valid && block_set && !block_read && is_send_pick(block_qpn);
    stop_now |= read_gate_valid && is_send_pick(read_gate_qpn);
    stop_now |= sched_cfg_valid && sched_cfg.blocked && is_send_pick(sched_cfg.qpn);
    for (int owner = 0; owner < HOLD_OWNERS; owner++) begin
      stop_now |= hold_valid[owner] && hold[owner].set && is_send_pick(hold[owner].qpn);
    end
  end

  assign send_pick_ok = send_pick_valid && send_pick_eligible && !stop_now;

  assign grant_packet = send_pick_ok && glb_cfg.enable && free_count != '0 && !cred_pending
      && !cfg_pending && grant_in_ready && !ack_push;

  assign send_pick_taken = grant_packet || (send_pick_valid && !send_pick_ok);

  // ===========================================================================
  // Weights and round credits
  // ===========================================================================

  logic       [ ROUND_W-1:0] round;
  logic                      lookup_valid;
  logic       [   QPN_W-1:0] lookup_qpn;
  logic                      wb_valid;
  logic       [   QPN_W-1:0] wb_qpn;
  wrr_entry_t                wb_entry;
  logic                      wb_fresh;
  logic       [WEIGHT_W-1:0] wb_left;
  logic                      wb_spent;
  logic       [   QPN_W-1:0] cfg_qpn;
  logic       [WEIGHT_W-1:0] cfg_weight;
  logic                      cfg_write;
  logic       [   WRR_W-1:0] wrr_rdata;
  logic                      wrr_we;
  logic       [   QPN_W-1:0] wrr_waddr;
  wrr_entry_t                wrr_wdata;

  // The entry is read in the cycle after the grant, from a flop, to keep the
  // RAM address pins off the pick index. Spent is then set two cycles after
  // the grant, still before the QP's next grant decision, which comes at
  // least three cycles after it.
  lyr_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(WRR_W)
  ) u_wrr_ram (
      .clk  (clk),
      .re   (lookup_valid),
      .raddr(lookup_qpn),
      .rdata(wrr_rdata),
      .we   (wrr_we),
      .waddr(wrr_waddr),
      .wdata(wrr_wdata)
  );

  // A stale round tag or an empty count reloads the weight. Tags wrap after
  // 256 rounds, and a QP idle for a multiple of that keeps its old count.
  assign wb_entry = wrr_entry_t'(wrr_rdata);
  assign wb_fresh = wb_entry.round != round || wb_entry.left == '0;
  assign wb_left  = wb_fresh ? wb_entry.weight : wb_entry.left - 1'b1;
  assign wb_spent = wb_valid && wb_left == '0;

  // a weight write waits for a cycle without a write-back
  assign cfg_write = cfg_pending && !wb_valid;
  assign wrr_we    = wb_valid || cfg_pending;
  assign wrr_waddr = wb_valid ? wb_qpn : cfg_qpn;

  always_comb begin
    wrr_wdata.round  = round;
    wrr_wdata.left   = wb_valid ? wb_left : '0;
    wrr_wdata.weight = wb_valid ? wb_entry.weight : cfg_weight;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round        <= '0;
      lookup_valid <= 1'b0;
      lookup_qpn   <= '0;
      wb_valid     <= 1'b0;
      wb_qpn       <= '0;
      cfg_pending  <= 1'b0;
      cfg_qpn      <= '0;
      cfg_weight   <= '0;
    end else begin
      if (round_end) round <= round + 1'b1;
      lookup_valid <= grant_packet;
      if (grant_packet) lookup_qpn <= send_pick_qpn;
      wb_valid <= lookup_valid;
      if (lookup_valid) wb_qpn <= lookup_qpn;
      if (sched_cfg_valid && sched_cfg.weight_wr) begin
        cfg_pending <= 1'b1;
        cfg_qpn     <= sched_cfg.qpn;
        cfg_weight  <= sched_cfg.weight;
      end else if (cfg_write) begin
        cfg_pending <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Fetch picker
  // ===========================================================================

  logic                    fetch_pick_valid;
  logic [       QPN_W-1:0] fetch_pick_qpn;
  logic                    fetch_fire;

  logic [ PICK_GROUPS-1:0] fetch_group_hot_unused;
  logic [PICK_GROUP_W-1:0] fetch_low_hot_unused;

  lyr_sched_pick #(
      .WIDTH  (NUM_QP),
      .GROUP_W(PICK_GROUP_W)
  ) u_fetch_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (fetch_needed),
      .pick_valid    (fetch_pick_valid),
      .pick_idx      (fetch_pick_qpn),
      .pick_group_hot(fetch_group_hot_unused),
      .pick_low_hot  (fetch_low_hot_unused),
      .pick_taken    (fetch_req_ready)
  );

  assign fetch_req_valid = fetch_pick_valid;
  assign fetch_fire      = fetch_req_valid && fetch_req_ready;

  always_comb begin
    fetch_req     = '0;
    fetch_req.qpn = fetch_pick_qpn;
  end

  // The prefetch unit fetches nothing for a QP blocked here outside flush mode,
  // so the fetch request of a QP in an RNR wait is used up without effect. The
  // block clear asks for a fetch again, and the QP then refetches from its
  // rewound ring index, doorbells rung during the wait included.
  assign rtx_blocked = blocked_rtx;

  // ===========================================================================
  // Bitmap updates
  // ===========================================================================

  // Later statements win where two updates meet on one bit. A weight write
  // clears has-work because the ring was just reset and its slots dropped. A
  // gate set wins over a clear in the same cycle, because the clear answers an
  // earlier Read and the new one has not been seen by the retransmit unit. A
  // clear of an open gate is allowed, since rewinds, errors and resets clear
  // the gate whatever its state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_work     <= '0;
      busy         <= '0;
      blocked_regs <= '0;
      blocked_rtx  <= '0;
      read_gated   <= '0;
      spent        <= '0;
      fetch_needed <= '0;
      for (int owner = 0; owner < HOLD_OWNERS; owner++) begin
        held[owner]        <= '0;
        ack_pending[owner] <= '0;
      end
    end else begin
      if (work_upd_valid) has_work[work_upd.qpn] <= work_upd.has_work;
      if (sched_cfg_valid && sched_cfg.weight_wr) has_work[sched_cfg.qpn] <= 1'b0;

      if (grant_packet) busy <= busy | send_pick_hot;
      if (checkin_valid) busy[checkin_qpn] <= 1'b0;
      if (work_upd_valid && work_upd.clear_busy) busy[work_upd.qpn] <= 1'b0;

      if (sched_cfg_valid) blocked_regs[sched_cfg.qpn] <= sched_cfg.blocked;
      if (block_valid && !block_read) blocked_rtx[block_qpn] <= block_set;
      if (block_valid && block_read && !block_set) read_gated[block_qpn] <= 1'b0;
      if (read_gate_valid) read_gated[read_gate_qpn] <= 1'b1;

      if (round_end) spent <= '0;
      else if (wb_spent) spent[wb_qpn] <= 1'b1;

      if (fetch_fire) fetch_needed[fetch_pick_qpn] <= 1'b0;
      if (fetch_need_valid) fetch_needed[fetch_need_qpn] <= 1'b1;
      if (block_valid && !block_read && !block_set) fetch_needed[block_qpn] <= 1'b1;

      if (ack_push) ack_pending[HOLD_RTX][ack_qpn] <= 1'b0;
      if (ack_regs_due) ack_pending[HOLD_REGS][ack_qpn] <= 1'b0;
      for (int owner = 0; owner < HOLD_OWNERS; owner++) begin
        if (hold_valid[owner]) begin
          held[owner][hold[owner].qpn]        <= hold[owner].set;
          ack_pending[owner][hold[owner].qpn] <= hold[owner].set;
        end
      end
    end
  end

  // ===========================================================================
  // Activity
  // ===========================================================================

  logic unused_glb_cfg;

  assign unused_glb_cfg = ^{glb_cfg.src_mac, glb_cfg.ttl, glb_cfg.prescale};

  logic enable_seen;

  // Enable has no wake input of its own. A change against the last value seen
  // keeps the clock running until the new value is captured.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_seen <= 1'b0;
    else enable_seen <= glb_cfg.enable;
  end

  assign active = ((|eligible || send_pick_valid) && free_count != '0 && glb_cfg.enable)
      || (glb_cfg.enable != enable_seen) || |fetch_needed
      || fetch_pick_valid || |ack_request || ack_pick_valid || round_end || lookup_valid || wb_valid
      || cfg_pending || cred_pending || cred_rsp_valid || regs_hold_ack_valid || grant_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WANT_W-1:0] credit_take;

  assign credit_take = grant_packet ? WANT_W'(1) : cred_pending ? cred_got : '0;

  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ))
  else $error("lyr_sched: grant changed while stalled");
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_req_valid && !fetch_req_ready |=> fetch_req_valid && $stable(
      fetch_req
  ))
  else $error("lyr_sched: fetch request changed while stalled");
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_packet |-> !busy[send_pick_qpn] && !held_any[send_pick_qpn]
                   && !blocked_regs[send_pick_qpn] && !blocked_rtx[send_pick_qpn]
                   && !read_gated[send_pick_qpn] && !spent[send_pick_qpn] && has_work[send_pick_qpn])
  else $error("lyr_sched: grant of a QP that is not eligible");
  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_packet |-> free_count != '0)
  else $error("lyr_sched: grant without a free credit");
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= CRED_W'(CFG.psn_credits))
  else $error("lyr_sched: more free credits than exist");
  a_credit_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (CRED_W + 1)'(free_count) + (CRED_W + 1)'(credit_back)
                   >= (CRED_W + 1)'(credit_take))
  else $error("lyr_sched: free credit count underflow");
  a_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (CRED_W + 1)'(free_count) + (CRED_W + 1)'(credit_back)
                   <= (CRED_W + 1)'(CFG.psn_credits) + (CRED_W + 1)'(credit_take))
  else $error("lyr_sched: credits returned beyond the total");
  a_cred_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) cred_pending |-> !cred_req_valid)
  else $error("lyr_sched: credit request while one is unanswered");
  a_cred_got :
  assert property (@(posedge clk) disable iff (!rst_n) cred_pending |-> cred_got <= cred_want)
  else $error("lyr_sched: credit answer above the request");
  a_checkin_busy :
  assert property (@(posedge clk) disable iff (!rst_n) checkin_valid |-> busy[checkin_qpn])
  else $error("lyr_sched: check-in of a QP that is not busy");
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   work_upd_valid && work_upd.clear_busy |-> busy[work_upd.qpn])
  else $error("lyr_sched: release of a QP that is not busy");
  a_busy_single_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   checkin_valid && work_upd_valid && work_upd.clear_busy
                   |-> checkin_qpn != work_upd.qpn)
  else $error("lyr_sched: check-in and release of one QP in one cycle");
  a_ack_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_push || ack_regs_due
                   |-> !busy[ack_qpn] && !(grant_packet && send_pick_qpn == ack_qpn))
  else $error("lyr_sched: hold acknowledged while the QP is busy or granted");
  a_ack_held_rtx :
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> held[HOLD_RTX][ack_qpn])
  else $error("lyr_sched: acknowledgement of a retransmit hold that is not set");
  a_ack_held_regs :
  assert property (@(posedge clk) disable iff (!rst_n) ack_regs_due |-> held[HOLD_REGS][ack_qpn])
  else $error("lyr_sched: acknowledgement of a register hold that is not set");
  a_cfg_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_cfg_valid && sched_cfg.weight_wr && cfg_pending |-> cfg_write)
  else $error("lyr_sched: weight write lost");
  a_wrr_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lookup_valid && wrr_we |-> lookup_qpn != wrr_waddr)
  else $error("lyr_sched: weight read and write of one QP in one cycle");
  a_unblock_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
                   block_valid && !block_read && !block_set |=> fetch_needed[$past(block_qpn)])
  else $error("lyr_sched: block clear without a fetch request");
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active |-> !grant_packet && !lookup_valid && !wrr_we)
  else $error("lyr_sched: RAM or grant activity while idle");
`endif

endmodule
