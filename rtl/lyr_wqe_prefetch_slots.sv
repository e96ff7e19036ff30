// =============================================================================
// lyr_wqe_prefetch_slots.sv : WQE slot table, QP views and allocator
// =============================================================================

module lyr_wqe_prefetch_slots
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG       = LYR_CFG,
    localparam int      SLOTS     = CFG.wqe_slots,
    localparam int      SL_W      = $clog2(SLOTS),
    localparam int      POS       = CFG.qp_slot_cap,
    localparam int      POS_W     = $clog2(POS),
    localparam int      FREE_W    = $clog2(SLOTS + 1),
    localparam int      WQE_MAX   = 4,
    localparam int      FID_W     = 2,
    localparam int      READY     = 8,
    localparam int      READY_W   = $clog2(READY + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    active,

    // view of one QP, answered the cycle after the query
    input  logic                    query_valid,
    input  logic [QPN_W-1:0]        query_qpn,
    output logic                    view_head_found,
    output logic [SL_W-1:0]         view_head_slot,
    output logic [POS_W-1:0]        view_head_pos,
    output logic                    view_head_announced,
    output logic [POS-1:0]          view_alloc,
    output logic [POS-1:0]          view_valid,
    output logic [2:0]              view_cnt            [POS],

    // allocator
    output logic [FREE_W-1:0]       free_count,
    output logic [READY_W-1:0]      ready_count,
    output logic [SL_W-1:0]         ready_slot          [WQE_MAX],

    // allocate slots for a fetch
    input  logic                    alloc_en,
    input  logic [2:0]              alloc_n,
    input  logic [QPN_W-1:0]        alloc_qpn,
    input  logic [WIDX_W-1:0]       alloc_idx           [WQE_MAX],
    input  logic                    alloc_head,
    input  logic [FID_W-1:0]        alloc_fid,

    // head WQE waits for reserve slots
    input  logic                    starve_en,
    input  logic [SL_W-1:0]         starve_slot,
    input  logic [1:0]              starve_need,

    // free slots of one QP by ring position, release and drop
    input  logic                    pos_en,
    input  logic [QPN_W-1:0]        pos_qpn,
    input  logic [POS-1:0]          pos_free,
    input  logic [POS_W:0]          pos_freed,
    input  logic                    pos_stale_rest,
    input  logic                    pos_head_en,
    input  logic [POS_W-1:0]        pos_head,
    input  logic                    pos_head_announce,

    // free the stale slots of a returned fetch
    input  logic                    stale_en,
    input  logic [FID_W-1:0]        stale_fid,
    input  logic [SL_W-1:0]         stale_slot          [WQE_MAX],
    input  logic [WQE_MAX-1:0]      stale_mask,

    // head WQE reported complete
    input  logic                    announce_en,
    input  logic [SL_W-1:0]         announce_slot,

    // data arrival
    input  logic                    cnt_we,
    input  logic [SL_W-1:0]         cnt_slot,
    input  logic [2:0]              cnt_value,
    input  logic                    valid_we,
    input  logic [SL_W-1:0]         valid_slot,

    // reserve waiter to wake
    output logic                    wake_valid,
    output logic [QPN_W-1:0]        wake_qpn,
    input  logic                    wake_ready,

    // slot state for the head streamer
    output logic [SLOTS-1:0]        slot_live,
    output logic [SLOTS-1:0]        slot_head,
    output logic [QPN_W-1:0]        slot_qpn            [SLOTS],
    output logic [WIDX_W-1:0]       slot_idx            [SLOTS],
    output logic [2:0]              slot_cnt            [SLOTS],
    output logic [SLOTS-1:0]        slot_valid
);

  localparam int RD_PTR_W = $clog2(READY);

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [SLOTS-1:0] used;
  logic [SLOTS-1:0] stale;
  logic [SLOTS-1:0] valid;
  logic [SLOTS-1:0] head;
  logic [SLOTS-1:0] announced;
  logic [SLOTS-1:0] starved;
  logic [SLOTS-1:0] reserved;
  logic [QPN_W-1:0] qpn        [SLOTS];
  logic [WIDX_W-1:0] idx       [SLOTS];
  logic [2:0]       cnt        [SLOTS];
  logic [1:0]       need       [SLOTS];
  logic [FID_W-1:0] fid        [SLOTS];

  assign slot_live  = used & ~stale;
  assign slot_head  = head;
  assign slot_qpn   = qpn;
  assign slot_idx   = idx;
  assign slot_cnt   = cnt;
  assign slot_valid = valid;

  // ===========================================================================
  // QP view
  // ===========================================================================

  logic [SLOTS-1:0] query_match;
  logic             next_found;
  logic [SL_W-1:0]  next_slot;
  logic [POS_W-1:0] next_pos;
  logic             next_announced;
  logic [POS-1:0]   next_alloc;
  logic [POS-1:0]   next_valid;
  logic [2:0]       next_cnt   [POS];

  // slots are placed by ring index modulo the cap, which is unique per QP
  always_comb begin
    next_found     = 1'b0;
    next_slot      = '0;
    next_pos       = '0;
    next_announced = 1'b0;
    next_alloc     = '0;
    next_valid     = '0;
    for (int p = 0; p < POS; p++) next_cnt[p] = '0;
    for (int i = 0; i < SLOTS; i++) begin
      query_match[i] = used[i] & ~stale[i] & (qpn[i] == query_qpn);
      if (query_match[i] && head[i]) begin
        next_found     = 1'b1;
        next_slot      = next_slot | SL_W'(i);
        next_pos       = next_pos | idx[i][POS_W-1:0];
        next_announced = next_announced | announced[i];
      end
      for (int p = 0; p < POS; p++) begin
        if (query_match[i] && idx[i][POS_W-1:0] == POS_W'(p)) begin
          next_alloc[p] = 1'b1;
          if (valid[i]) begin
            next_valid[p] = 1'b1;
            next_cnt[p]   = next_cnt[p] | cnt[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_head_found     <= 1'b0;
      view_head_slot      <= '0;
      view_head_pos       <= '0;
      view_head_announced <= 1'b0;
      view_alloc          <= '0;
      view_valid          <= '0;
      for (int p = 0; p < POS; p++) view_cnt[p] <= '0;
    end else if (query_valid) begin
      view_head_found     <= next_found;
      view_head_slot      <= next_slot;
      view_head_pos       <= next_pos;
      view_head_announced <= next_announced;
      view_alloc          <= next_alloc;
      view_valid          <= next_valid;
      view_cnt            <= next_cnt;
    end
  end

  // ===========================================================================
  // Ready queue of free slots
  // ===========================================================================

  logic [SL_W-1:0]     ready_mem [READY];
  logic [RD_PTR_W-1:0] ready_rd;
  logic [RD_PTR_W-1:0] ready_wr;
  logic [SLOTS-1:0]    avail;
  logic                avail_any;
  logic [SL_W-1:0]     avail_low;
  logic [SL_W-1:0]     avail_high;
  logic [1:0]          push_n;
  logic [2:0]          pop_n;

  assign avail = ~used & ~reserved;

  // two refills a cycle, from the bottom and from the top
  always_comb begin
    avail_any  = 1'b0;
    avail_low  = '0;
    avail_high = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (avail[i]) avail_low = SL_W'(i);
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (avail[i]) begin
        avail_any  = 1'b1;
        avail_high = SL_W'(i);
      end
    end
  end

  always_comb begin
    push_n = 2'd0;
    if (avail_any && ready_count <= READY_W'(READY - 2)) begin
      push_n = (avail_low != avail_high) ? 2'd2 : 2'd1;
    end else if (avail_any && ready_count < READY_W'(READY)) begin
      push_n = 2'd1;
    end
  end

  assign pop_n = alloc_en ? alloc_n : 3'd0;

  for (genvar j = 0; j < WQE_MAX; j++) begin : g_ready_out
    assign ready_slot[j] = ready_mem[ready_rd+RD_PTR_W'(j)];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_rd    <= '0;
      ready_wr    <= '0;
      ready_count <= '0;
    end else begin
      ready_rd    <= ready_rd + RD_PTR_W'(pop_n);
      ready_wr    <= ready_wr + RD_PTR_W'(push_n);
      ready_count <= ready_count + READY_W'(push_n) - READY_W'(pop_n);
    end
  end

  always_ff @(posedge clk) begin
    if (push_n != 2'd0) ready_mem[ready_wr] <= avail_low;
    if (push_n == 2'd2) ready_mem[ready_wr+RD_PTR_W'(1)] <= avail_high;
  end

  // ===========================================================================
  // Free count
  // ===========================================================================

  logic [WQE_MAX-1:0] stale_hit;
  logic [2:0]         stale_freed;

  always_comb begin
    stale_freed = '0;
    for (int j = 0; j < WQE_MAX; j++) begin
      stale_hit[j] = stale_en & stale_mask[j] & used[stale_slot[j]] & stale[stale_slot[j]]
          & (fid[stale_slot[j]] == stale_fid);
      stale_freed  = stale_freed + 3'(stale_hit[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= FREE_W'(SLOTS);
    end else begin
      free_count <= free_count + (pos_en ? FREE_W'(pos_freed) : '0) + FREE_W'(stale_freed)
          - FREE_W'(pop_n);
    end
  end

  // ===========================================================================
  // Slot updates
  // ===========================================================================

  logic [SLOTS-1:0] pos_match;
  logic [SLOTS-1:0] pos_hit;
  logic [SLOTS-1:0] pos_head_hit;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pos_match[i]    = pos_en & used[i] & ~stale[i] & (qpn[i] == pos_qpn);
      pos_hit[i]      = pos_match[i] & pos_free[idx[i][POS_W-1:0]];
      pos_head_hit[i] = pos_match[i] & pos_head_en & (idx[i][POS_W-1:0] == pos_head);
    end
  end

  // reserve waiter picked for a wake
  logic             pick_valid;
  logic [SL_W-1:0]  pick_slot;

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (used[i] && starved[i] && FREE_W'(need[i]) <= free_count) begin
        pick_valid = 1'b1;
        pick_slot  = SL_W'(i);
      end
    end
  end

  // The pick is registered before its QP number is read, which keeps the compare against the free
  // count in a cycle of its own.
  logic            pick_q;
  logic [SL_W-1:0] pick_slot_q;
  logic            pick_take;
  logic            pick_move;

  assign pick_move = pick_q & (~wake_valid | wake_ready);
  assign pick_take = pick_valid & (~pick_q | pick_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q      <= 1'b0;
      pick_slot_q <= '0;
      wake_valid  <= 1'b0;
      wake_qpn    <= '0;
    end else begin
      if (pick_take) pick_slot_q <= pick_slot;
      if (!pick_q || pick_move) pick_q <= pick_valid;
      if (!wake_valid || wake_ready) wake_valid <= pick_q;
      if (pick_move) wake_qpn <= qpn[pick_slot_q];
    end
  end

  // control flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used      <= '0;
      stale     <= '0;
      valid     <= '0;
      head      <= '0;
      announced <= '0;
      starved   <= '0;
      reserved  <= '0;
    end else begin
      // refill reservations
      if (push_n != 2'd0) reserved[avail_low] <= 1'b1;
      if (push_n == 2'd2) reserved[avail_high] <= 1'b1;

      // data arrival
      if (valid_we) valid[valid_slot] <= 1'b1;

      if (pick_take) starved[pick_slot] <= 1'b0;

      // allocation
      for (int j = 0; j < WQE_MAX; j++) begin
        if (alloc_en && 3'(j) < alloc_n) begin
          used[ready_slot[j]]      <= 1'b1;
          stale[ready_slot[j]]     <= 1'b0;
          valid[ready_slot[j]]     <= 1'b0;
          head[ready_slot[j]]      <= alloc_head && j == 0;
          announced[ready_slot[j]] <= 1'b0;
          starved[ready_slot[j]]   <= 1'b0;
          reserved[ready_slot[j]]  <= 1'b0;
        end
      end

      if (starve_en) starved[starve_slot] <= 1'b1;

      if (announce_en) announced[announce_slot] <= 1'b1;

      // release and drop by ring position
      for (int i = 0; i < SLOTS; i++) begin
        if (pos_hit[i]) begin
          used[i]    <= 1'b0;
          head[i]    <= 1'b0;
          starved[i] <= 1'b0;
        end else if (pos_match[i] && pos_stale_rest) begin
          stale[i]   <= 1'b1;
          head[i]    <= 1'b0;
          starved[i] <= 1'b0;
        end
        if (pos_head_hit[i]) begin
          head[i]      <= 1'b1;
          announced[i] <= pos_head_announce;
        end
      end

      // stale fetch returned
      for (int j = 0; j < WQE_MAX; j++) begin
        if (stale_hit[j]) begin
          used[stale_slot[j]]  <= 1'b0;
          stale[stale_slot[j]] <= 1'b0;
        end
      end
    end
  end

  // data fields
  always_ff @(posedge clk) begin
    for (int j = 0; j < WQE_MAX; j++) begin
      if (alloc_en && 3'(j) < alloc_n) begin
        qpn[ready_slot[j]] <= alloc_qpn;
        idx[ready_slot[j]] <= alloc_idx[j];
        fid[ready_slot[j]] <= alloc_fid;
      end
    end
    if (cnt_we) cnt[cnt_slot] <= cnt_value;
    if (starve_en) need[starve_slot] <= starve_need;
  end

  // refills continue while the last one found a slot, and a commit always gives one more clock
  logic push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_q <= 1'b0;
    else push_q <= push_n != 2'd0;
  end

  assign active = pick_q | wake_valid | push_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= FREE_W'(SLOTS))
  else $error("lyr_wqe_prefetch_slots: free count above slot count");
  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_en |-> READY_W'(alloc_n) <= ready_count)
  else $error("lyr_wqe_prefetch_slots: allocation beyond the ready queue");
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_en |-> alloc_n != 3'd0 && alloc_n <= 3'(WQE_MAX))
  else $error("lyr_wqe_prefetch_slots: allocation size");
  a_ready_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_en |-> !used[ready_slot[0]] && reserved[ready_slot[0]])
  else $error("lyr_wqe_prefetch_slots: ready slot already in use");
  a_valid_used :
  assert property (@(posedge clk) disable iff (!rst_n) valid_we |-> used[valid_slot])
  else $error("lyr_wqe_prefetch_slots: data for a free slot");
  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> $onehot0(query_match & head))
  else $error("lyr_wqe_prefetch_slots: more than one head slot for a QP");
  a_wake_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid && !wake_ready |=> wake_valid && $stable(
      wake_qpn
  ))
  else $error("lyr_wqe_prefetch_slots: wake request dropped");
`endif

endmodule
