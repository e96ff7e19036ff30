// =============================================================================
// lyr_wqe_prefetch_slots.sv : WQE slot table, QP views and allocator
// =============================================================================

module lyr_wqe_prefetch_slots
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG     = LYR_CFG,
    localparam int       SLOTS   = CFG.wqe_slots,
    localparam int       SL_W    = $clog2(SLOTS),
    localparam int       POS     = CFG.qp_slot_cap,
    localparam int       POS_W   = $clog2(POS),
    localparam int       FREE_W  = $clog2(SLOTS + 1),
    localparam int       WQE_MAX = 4,
    localparam int       FID_W   = 2,
    localparam int       READY   = 8,
    localparam int       READY_W = $clog2(READY + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // view of one QP, answered the cycle after the query
    input  logic             query_valid,
    input  logic [QPN_W-1:0] query_qpn,
    output logic             view_head_found,
    output logic [ SL_W-1:0] view_head_slot,
    output logic [POS_W-1:0] view_head_pos,
    output logic [      2:0] view_head_cnt,
    output logic             view_head_valid,
    output logic             view_head_announced,
    output logic [  POS-1:0] view_alloc,
    output logic [  POS-1:0] view_valid,
    output logic [      2:0] view_cnt           [POS],

    // allocator
    output logic [ FREE_W-1:0] free_count,
    output logic [READY_W-1:0] ready_count,
    output logic [   SL_W-1:0] ready_slot [WQE_MAX],

    // allocate slots for a fetch
    input logic               alloc_en,
    input logic [        2:0] alloc_n,
    input logic [WQE_MAX-1:0] alloc_take,
    input logic [  QPN_W-1:0] alloc_qpn,
    input logic [ WIDX_W-1:0] alloc_idx  [WQE_MAX],
    input logic               alloc_head,
    input logic               alloc_drain,
    input logic [  FID_W-1:0] alloc_fid,

    // head WQE waits for reserve slots
    input logic            starve_en,
    input logic [SL_W-1:0] starve_slot,
    input logic [     1:0] starve_need,

    // free slots of one QP by ring position, release and drop
    input logic             pos_en,
    input logic [QPN_W-1:0] pos_qpn,
    input logic [  POS-1:0] pos_free,
    input logic [  POS_W:0] pos_freed,
    input logic             pos_stale_rest,
    input logic             pos_head_en,
    input logic [POS_W-1:0] pos_head,
    input logic             pos_head_announce,

    // free the stale slots of a returned fetch
    input logic               stale_en,
    input logic [  FID_W-1:0] stale_fid,
    input logic [   SL_W-1:0] stale_slot[WQE_MAX],
    input logic [WQE_MAX-1:0] stale_mask,

    // head WQE reported complete
    input logic            announce_en,
    input logic [SL_W-1:0] announce_slot,

    // data arrival
    input logic            cnt_we,
    input logic [SL_W-1:0] cnt_slot,
    input logic [     2:0] cnt_value,
    input logic [     1:0] op_value,
    input logic            valid_we,
    input logic [SL_W-1:0] valid_slot,

    // reserve waiter to wake
    output logic             wake_valid,
    output logic [QPN_W-1:0] wake_qpn,
    input  logic             wake_ready,

    // slot state for the head streamer
    output logic [ SLOTS-1:0] slot_live,
    output logic [ SLOTS-1:0] slot_head,
    output logic [ QPN_W-1:0] slot_qpn      [SLOTS],
    output logic [WIDX_W-1:0] slot_idx      [SLOTS],
    output logic [       2:0] slot_cnt      [SLOTS],
    output logic [ SLOTS-1:0] slot_valid,
    output logic [ SLOTS-1:0] slot_announced,
    output logic [ SLOTS-1:0] slot_drain,
    output logic [       1:0] slot_op       [SLOTS]
);

  localparam int RD_PTR_W = $clog2(READY);

  localparam int GROUP = 16;
  localparam int GROUPS = (SLOTS + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP);

  // ===========================================================================
  // Slot search
  // ===========================================================================

  // The searches over all slots go by groups of 16 first, so synthesis sees two short priority
  // chains rather than one 128 long.
  function automatic logic [SL_W-1:0] lowest_set(input logic [SLOTS-1:0] bits);
    logic [ GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group_pick[GROUPS];
    lowest_set = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]  = 1'b0;
      group_pick[g] = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (g * GROUP + b < SLOTS && bits[g*GROUP+b]) begin
          group_any[g]  = 1'b1;
          group_pick[g] = GROUP_W'(b);
        end
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) lowest_set = SL_W'(g * GROUP) | SL_W'(group_pick[g]);
    end
  endfunction

  function automatic logic [SL_W-1:0] highest_set(input logic [SLOTS-1:0] bits);
    logic [ GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group_pick[GROUPS];
    highest_set = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]  = 1'b0;
      group_pick[g] = '0;
      for (int b = 0; b < GROUP; b++) begin
        if (g * GROUP + b < SLOTS && bits[g*GROUP+b]) begin
          group_any[g]  = 1'b1;
          group_pick[g] = GROUP_W'(b);
        end
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      if (group_any[g]) highest_set = SL_W'(g * GROUP) | SL_W'(group_pick[g]);
    end
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [ SLOTS-1:0] used;
  logic [ SLOTS-1:0] stale;
  logic [ SLOTS-1:0] valid;
  logic [ SLOTS-1:0] head;
  logic [ SLOTS-1:0] announced;
  logic [ SLOTS-1:0] starved;
  logic [ SLOTS-1:0] reserved;
  logic [ SLOTS-1:0] drain;
  logic [ QPN_W-1:0] qpn       [SLOTS];
  logic [WIDX_W-1:0] idx       [SLOTS];
  logic [       2:0] cnt       [SLOTS];
  logic [       1:0] op        [SLOTS];
  logic [       1:0] need      [SLOTS];
  logic [ FID_W-1:0] fid       [SLOTS];

  assign slot_live = used & ~stale;
  assign slot_head = head;
  assign slot_qpn = qpn;
  assign slot_idx = idx;
  assign slot_cnt = cnt;
  assign slot_valid = valid;
  assign slot_announced = announced;
  assign slot_drain = drain;
  assign slot_op = op;

  // ===========================================================================
  // QP view
  // ===========================================================================

  logic [SLOTS-1:0] query_match;
  logic             next_found;
  logic [ SL_W-1:0] next_slot;
  logic [POS_W-1:0] next_pos;
  logic [      2:0] next_head_cnt;
  logic             next_head_valid;
  logic             next_announced;
  logic [  POS-1:0] next_alloc;
  logic [  POS-1:0] next_valid;
  logic [      2:0] next_cnt        [POS];

  // slots are placed by ring index modulo the cap, which is unique per QP
  always_comb begin
    next_found      = 1'b0;
    next_slot       = '0;
    next_pos        = '0;
    next_head_cnt   = '0;
    next_head_valid = 1'b0;
    next_announced  = 1'b0;
    next_alloc      = '0;
    next_valid      = '0;
    for (int p = 0; p < POS; p++) next_cnt[p] = '0;
    for (int i = 0; i < SLOTS; i++) begin
      query_match[i] = used[i] & ~stale[i] & (qpn[i] == query_qpn);
      if (query_match[i] && head[i]) begin
        next_found      = 1'b1;
        next_slot       = next_slot | SL_W'(i);
        next_pos        = next_pos | idx[i][POS_W-1:0];
        next_head_valid = next_head_valid | valid[i];
        if (valid[i]) next_head_cnt = next_head_cnt | cnt[i];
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
      view_head_cnt       <= '0;
      view_head_valid     <= 1'b0;
      view_head_announced <= 1'b0;
      view_alloc          <= '0;
      view_valid          <= '0;
      for (int p = 0; p < POS; p++) view_cnt[p] <= '0;
    end else if (query_valid) begin
      view_head_found     <= next_found;
      view_head_slot      <= next_slot;
      view_head_pos       <= next_pos;
      view_head_cnt       <= next_head_cnt;
      view_head_valid     <= next_head_valid;
      view_head_announced <= next_announced;
      view_alloc          <= next_alloc;
      view_valid          <= next_valid;
      view_cnt            <= next_cnt;
    end
  end

  // ===========================================================================
  // Ready queue of free slots
  // ===========================================================================

  logic [    SL_W-1:0] ready_mem [READY];
  logic [RD_PTR_W-1:0] ready_rd;
  logic [RD_PTR_W-1:0] ready_wr;
  logic [   SLOTS-1:0] avail;
  logic [   SLOTS-1:0] offered;
  logic                fill_any;
  logic                fill_two;
  logic [    SL_W-1:0] fill_low;
  logic [    SL_W-1:0] fill_high;
  logic [         1:0] push_n;
  logic [         2:0] pop_n;

  // Two refills a cycle, from the bottom and from the top. The free slots are found a cycle
  // ahead of their push, so the search does not feed the ready count. The slots on offer now
  // are left out of the next search whether they are pushed or not, and only a push takes a
  // slot out of the free set.
  always_comb begin
    offered = '0;
    if (fill_any) begin
      offered[fill_low]  = 1'b1;
      offered[fill_high] = 1'b1;
    end
  end

  assign avail = ~used & ~reserved & ~offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_any  <= 1'b0;
      fill_two  <= 1'b0;
      fill_low  <= '0;
      fill_high <= '0;
    end else begin
      fill_any  <= |avail;
      fill_two  <= lowest_set(avail) != highest_set(avail);
      fill_low  <= lowest_set(avail);
      fill_high <= highest_set(avail);
    end
  end

  always_comb begin
    push_n = 2'd0;
    if (fill_any && ready_count <= READY_W'(READY - 2)) begin
      push_n = fill_two ? 2'd2 : 2'd1;
    end else if (fill_any && ready_count < READY_W'(READY)) begin
      push_n = 2'd1;
    end
  end

  // The allocation size and take mask are zero in a cycle without a fetch, so they stand in for
  // alloc_en, which is decoded late from the operation kind. The slot updates use the mask, to
  // avoid decoding the size at every slot.
  assign pop_n = alloc_n;

  // The head entries are kept in their own registers, so the slot flags decode a flop and not
  // a read of the queue. Their next value is picked from the queue as it stands after this
  // cycle's pushes, with the pop count last. The refill candidates are placed past the last
  // entry whether they are pushed or not, because entries past the count are never used.
  logic [SL_W-1:0] ready_next[READY];

  always_comb begin
    for (int k = 0; k < READY; k++) begin
      ready_next[k] = ready_mem[ready_rd+RD_PTR_W'(k)];
      if (READY_W'(k) == ready_count) ready_next[k] = fill_low;
      if (READY_W'(k) == ready_count + READY_W'(1)) ready_next[k] = fill_high;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < WQE_MAX; j++) ready_slot[j] <= ready_next[RD_PTR_W'(j)+RD_PTR_W'(pop_n)];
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
    if (push_n != 2'd0) ready_mem[ready_wr] <= fill_low;
    if (push_n == 2'd2) ready_mem[ready_wr+RD_PTR_W'(1)] <= fill_high;
  end

  // ===========================================================================
  // Free count
  // ===========================================================================

  // A returned stale fetch frees its slots a cycle after its commit, and its count a cycle after
  // that, so the commit registers only feed flops here. Nothing else touches a stale slot in the
  // meantime, and a low count only delays a fetch.
  logic               stale_q;
  logic [  FID_W-1:0] stale_fid_q;
  logic [   SL_W-1:0] stale_slot_q  [WQE_MAX];
  logic [WQE_MAX-1:0] stale_mask_q;
  logic [  SLOTS-1:0] stale_clear;
  logic [WQE_MAX-1:0] stale_hit;
  logic [        2:0] stale_freed;
  logic [        2:0] stale_freed_q;
  logic               stale_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_q <= 1'b0;
    else stale_q <= stale_en;
  end

  always_ff @(posedge clk) begin
    if (stale_en) begin
      stale_fid_q  <= stale_fid;
      stale_slot_q <= stale_slot;
      stale_mask_q <= stale_mask;
    end
  end

  // every slot still stale with this fetch ID, which are the fetch's own
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      stale_clear[i] = stale_q & used[i] & stale[i] & (fid[i] == stale_fid_q);
    end
  end

  always_comb begin
    stale_freed = '0;
    for (int j = 0; j < WQE_MAX; j++) begin
      stale_hit[j] = stale_q & stale_mask_q[j] & used[stale_slot_q[j]]
          & stale[stale_slot_q[j]] & (fid[stale_slot_q[j]] == stale_fid_q);
      stale_freed = stale_freed + 3'(stale_hit[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count    <= FREE_W'(SLOTS);
      stale_freed_q <= '0;
      stale_late_q  <= 1'b0;
    end else begin
      stale_freed_q <= stale_freed;
      stale_late_q  <= stale_freed_q != '0;
      free_count    <= free_count + FREE_W'(pos_freed) + FREE_W'(stale_freed_q) - FREE_W'(pop_n);
    end
  end

  // ===========================================================================
  // Slot updates
  // ===========================================================================

  logic [SLOTS-1:0] pos_match;
  logic [SLOTS-1:0] pos_hit;
  logic [SLOTS-1:0] pos_head_hit;

  // Without a release or a drop the free positions are zero and the stale and head enables are
  // low, so pos_en is left out of the matches. It is decoded late from the operation kind and
  // would otherwise reach every slot.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      pos_match[i]    = used[i] & ~stale[i] & (qpn[i] == pos_qpn);
      pos_hit[i]      = pos_match[i] & pos_free[idx[i][POS_W-1:0]];
      pos_head_hit[i] = pos_match[i] & pos_head_en & (idx[i][POS_W-1:0] == pos_head);
    end
  end

  // Reserve waiters that the free count covers are found a cycle before the pick, which keeps
  // the compares against the count apart from the search. A waiter woken on a count that has
  // since dropped only asks for a fetch that Decide turns down again.
  logic [SLOTS-1:0] wake_ok;
  logic [SLOTS-1:0] wake_cand;
  logic             pick_valid;
  logic [ SL_W-1:0] pick_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_ok <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        wake_ok[i] <= used[i] & starved[i] & (FREE_W'(need[i]) <= free_count);
      end
    end
  end

  assign wake_cand  = wake_ok & used & starved;
  assign pick_valid = |wake_cand;
  assign pick_slot  = lowest_set(wake_cand);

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
      drain     <= '0;
    end else begin
      // refill reservations
      if (push_n != 2'd0) reserved[fill_low] <= 1'b1;
      if (push_n == 2'd2) reserved[fill_high] <= 1'b1;

      // data arrival
      if (valid_we) valid[valid_slot] <= 1'b1;

      if (pick_take) starved[pick_slot] <= 1'b0;

      // allocation
      for (int j = 0; j < WQE_MAX; j++) begin
        if (alloc_take[j]) begin
          used[ready_slot[j]]      <= 1'b1;
          stale[ready_slot[j]]     <= 1'b0;
          valid[ready_slot[j]]     <= 1'b0;
          head[ready_slot[j]]      <= alloc_head && j == 0;
          announced[ready_slot[j]] <= 1'b0;
          starved[ready_slot[j]]   <= 1'b0;
          reserved[ready_slot[j]]  <= 1'b0;
          drain[ready_slot[j]]     <= alloc_drain;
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
      for (int i = 0; i < SLOTS; i++) begin
        if (stale_clear[i]) begin
          used[i]  <= 1'b0;
          stale[i] <= 1'b0;
        end
      end
    end
  end

  // The WQE count of a slot is written a cycle after its first beat. It is read only once the
  // second beat has set valid, which is never earlier than the write.
  logic            cnt_we_q;
  logic [SL_W-1:0] cnt_slot_q;
  logic [     2:0] cnt_value_q;
  logic [     1:0] op_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cnt_we_q <= 1'b0;
    else cnt_we_q <= cnt_we;
  end

  always_ff @(posedge clk) begin
    cnt_slot_q  <= cnt_slot;
    cnt_value_q <= cnt_value;
    op_value_q  <= op_value;
  end

  // data fields
  always_ff @(posedge clk) begin
    for (int j = 0; j < WQE_MAX; j++) begin
      if (alloc_take[j]) begin
        qpn[ready_slot[j]] <= alloc_qpn;
        idx[ready_slot[j]] <= alloc_idx[j];
        fid[ready_slot[j]] <= alloc_fid;
      end
    end
    if (cnt_we_q) begin
      cnt[cnt_slot_q] <= cnt_value_q;
      op[cnt_slot_q]  <= op_value_q;
    end
    if (starve_en) need[starve_slot] <= starve_need;
  end

  logic push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_q <= 1'b0;
    else push_q <= push_n != 2'd0;
  end

  // Refills, wakes and late stale frees keep the clock until the searches have seen their
  // result. A commit gives one more clock at the unit level.
  assign active = pick_q | wake_valid | push_q | (push_n != 2'd0) | (wake_ok != '0) | stale_q
      | (stale_freed_q != '0) | stale_late_q | cnt_we_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic ready_copy_ok;

  always_comb begin
    ready_copy_ok = 1'b1;
    for (int j = 0; j < WQE_MAX; j++) begin
      if (READY_W'(j) < ready_count && ready_slot[j] != ready_mem[ready_rd+RD_PTR_W'(j)]) begin
        ready_copy_ok = 1'b0;
      end
    end
  end

  a_ready_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ready_copy_ok)
  else $error("lyr_wqe_prefetch_slots: head registers differ from the ready queue");
  a_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= FREE_W'(SLOTS))
  else $error("lyr_wqe_prefetch_slots: free count above slot count");
  a_alloc_size :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en == (alloc_n != 3'd0))
  else $error("lyr_wqe_prefetch_slots: allocation size without an allocation");
  a_alloc_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_take == WQE_MAX'((5'(1) << alloc_n) - 5'(1)))
  else $error("lyr_wqe_prefetch_slots: take mask differs from the allocation size");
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
  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) push_n != 2'd0 |->
      !used[fill_low] && !reserved[fill_low]
      && (push_n != 2'd2 || (!used[fill_high] && !reserved[fill_high] && fill_high != fill_low)))
  else $error("lyr_wqe_prefetch_slots: refill of a slot that is not free");
  a_freed_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pos_en |-> pos_freed == '0 && pos_free == '0 && !pos_stale_rest && !pos_head_en)
  else $error("lyr_wqe_prefetch_slots: slots freed with no release or drop");
  a_stale_list :
  assert property (@(posedge clk) disable iff (!rst_n) stale_q |-> $countones(
      stale_clear
  ) == int'(stale_freed))
  else $error("lyr_wqe_prefetch_slots: stale slots differ from the fetch's slot list");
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
