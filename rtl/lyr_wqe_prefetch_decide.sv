// =============================================================================
// lyr_wqe_prefetch_decide.sv : fetch size, release and drop decisions
// =============================================================================

module lyr_wqe_prefetch_decide
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG     = LYR_CFG,
    localparam int       SLOTS   = CFG.wqe_slots,
    localparam int       SL_W    = $clog2(SLOTS),
    localparam int       POS     = CFG.qp_slot_cap,
    localparam int       POS_W   = $clog2(POS),
    localparam int       FREE_W  = $clog2(SLOTS + 1),
    localparam int       READY_W = $clog2(8 + 1),
    localparam int       WQE_MAX = 4,
    localparam int       RING_W  = 128
) (
    input logic clk,
    input logic rst_n,

    // operation in stage 2
    input logic              s2_valid,
    input logic              s2_fetch,
    input logic              s2_blocked,
    input logic              s2_db,
    input logic              s2_cfg,
    input logic              s2_rel,
    input logic [WIDX_W-1:0] s2_idx,
    input logic [      55:0] s2_base,
    input logic [       3:0] s2_log_size,
    input logic [RING_W-1:0] s2_ring,

    // view of the QP
    input logic               view_head_found,
    input logic [   SL_W-1:0] view_head_slot,
    input logic [  POS_W-1:0] view_head_pos,
    input logic [        2:0] view_head_cnt,
    input logic               view_head_valid,
    input logic               view_head_announced,
    input logic [    POS-1:0] view_alloc,
    input logic [    POS-1:0] view_valid,
    input logic [        2:0] view_cnt           [POS],
    input logic [ FREE_W-1:0] free_count,
    input logic [READY_W-1:0] ready_count,

    // stage 3
    output logic               s3_ram_write,
    output logic [ RING_W-1:0] s3_ring,
    output logic [        2:0] s3_n,
    output logic [WQE_MAX-1:0] s3_take,
    output logic [ ADDR_W-1:0] s3_addr,
    output logic               s3_more,
    output logic               s3_wait_cap,
    output logic               s3_wait_free,
    output logic               s3_starve,
    output logic [        1:0] s3_need,
    output logic [   SL_W-1:0] s3_head_slot,
    output logic               s3_alloc_head,
    output logic [ WIDX_W-1:0] s3_idx       [WQE_MAX],
    output logic               s3_db_need,
    output logic [    POS-1:0] s3_pos_free,
    output logic [    POS_W:0] s3_pos_freed,
    output logic               s3_head_en,
    output logic [  POS_W-1:0] s3_head_pos,
    output logic               s3_has_work,
    output logic               s3_announce,
    output logic               s3_drain
);

  localparam int RESERVE = 4;
  localparam int BASE_W = 56;
  localparam int LO_W = 24;

  typedef struct packed {
    logic [RING_W-BASE_W-6-2*WIDX_W-1:0] rsvd;
    logic                                stop;
    logic                                drain;
    logic [WIDX_W-1:0]                   fi;
    logic [WIDX_W-1:0]                   pi;
    logic [3:0]                          log_size;
    logic [BASE_W-1:0]                   base;
  } ring_entry_t;

  ring_entry_t ring;
  ring_entry_t next_ring;

  assign ring = s2_ring;

  // ===========================================================================
  // Head WQE
  // ===========================================================================

  logic [  POS_W:0] held;
  logic [POS_W-1:0] head_pos;
  logic [  POS-1:0] queue_alloc;
  logic [  POS-1:0] queue_valid;
  logic [      2:0] queue_cnt     [POS];
  logic [      2:0] head_cnt;
  logic             head_ok;
  logic             head_complete;
  logic             head_short;
  logic [      1:0] missing;

  function automatic logic run_valid(input logic [POS-1:0] valid_bits,
                                     input logic [POS_W-1:0] start, input logic [2:0] count);
    run_valid = 1'b1;
    for (int j = 0; j < WQE_MAX; j++) begin
      if (3'(j) < count && !valid_bits[start+POS_W'(j)]) run_valid = 1'b0;
    end
  endfunction

  assign head_pos = view_head_pos;

  // A QP holds the slots from its head WQE up to its fetch index, so the count is a difference
  // of two positions rather than a count of the view. A difference of zero with a head is a full
  // window. Only a fetch reads it, and only a fetch carries the ring entry.
  logic [POS_W-1:0] held_span;

  assign held_span = ring.fi[POS_W-1:0] - head_pos;
  assign held = !view_head_found ? '0 : ((held_span == '0) ? (POS_W + 1)'(POS) : {1'b0, held_span});

  // the view is placed by ring index, the queue order starts at the head
  always_comb begin
    for (int p = 0; p < POS; p++) begin
      queue_alloc[p] = view_alloc[head_pos+POS_W'(p)];
      queue_valid[p] = view_valid[head_pos+POS_W'(p)];
      queue_cnt[p]   = view_cnt[head_pos+POS_W'(p)];
    end
  end

  // The head slot's own count and valid bit come with the view, so the fetch size does not wait
  // for the rotation.
  assign head_cnt      = view_head_cnt;
  assign head_ok       = view_head_found & view_head_valid;
  assign head_complete = head_ok & run_valid(queue_valid, '0, head_cnt);
  assign head_short    = head_ok & (held < (POS_W + 1)'(head_cnt));
  assign missing       = 2'(head_cnt - 3'(held));

  // ===========================================================================
  // Fetch size
  // ===========================================================================

  logic [ WIDX_W-1:0] avail;
  logic [        2:0] bound_lim;
  logic [    POS_W:0] cap_room;
  logic [        2:0] cap_lim;
  logic [ FREE_W-1:0] s3_alloc_n;
  logic [ FREE_W-1:0] free_now;
  logic [ FREE_W-1:0] free_over;
  logic [        2:0] rule_lim;
  logic [READY_W-1:0] ready_now;
  logic [        2:0] ready_lim;
  logic [        2:0] lim_other;
  logic               avail_short;
  logic [        2:0] fetch_n;
  logic               fetch_none;
  logic               fetch_more;
  logic [ WIDX_W-1:0] fi_plus     [WQE_MAX+1];
  logic [ WIDX_W-1:0] ring_mask;
  logic [ WIDX_W-1:0] ring_ofs;
  logic [     LO_W:0] addr_lo;

  function automatic logic [2:0] min3(input logic [2:0] a, input logic [2:0] b);
    min3 = (a < b) ? a : b;
  endfunction

  // A QP blocked for recovery fetches nothing until the block clears, except in flush mode, where
  // its WQEs must still become flush records.
  assign avail      = (s2_blocked && !ring.drain) ? '0 : ring.pi - ring.fi;

  // the ring end is also a 256-byte boundary, as ring sizes are multiples of four slots
  assign bound_lim  = 3'(WQE_MAX) - {1'b0, ring.fi[1:0]};

  assign cap_room   = (POS_W + 1)'(POS) - held;
  assign cap_lim    = (cap_room > (POS_W + 1)'(WQE_MAX)) ? 3'(WQE_MAX) : 3'(cap_room);

  // slots already taken by the fetch committing this cycle
  assign s3_alloc_n = FREE_W'(s3_n);
  assign free_now   = free_count - s3_alloc_n;
  assign ready_now  = ready_count - READY_W'(s3_alloc_n);
  assign free_over  = (free_now > FREE_W'(RESERVE)) ? free_now - FREE_W'(RESERVE) : '0;

  // A short head WQE may dip into the reserve, but only for the slots it lacks. The limit is
  // formed for every count of missing slots from the free count alone, and the head's count,
  // which settles later, only picks one.
  function automatic logic [2:0] room_lim(input logic [FREE_W-1:0] room);
    return (room > FREE_W'(WQE_MAX)) ? 3'(WQE_MAX) : 3'(room);
  endfunction

  logic [2:0] short_lim[WQE_MAX];

  always_comb begin
    for (int m = 0; m < WQE_MAX; m++) begin
      if (free_now < FREE_W'(m)) short_lim[m] = '0;
      else if (free_over > FREE_W'(m)) short_lim[m] = room_lim(free_over);
      else short_lim[m] = 3'(m);
    end
  end

  assign rule_lim    = head_short ? short_lim[missing] : room_lim(free_over);
  assign ready_lim   = (ready_now > READY_W'(WQE_MAX)) ? 3'(WQE_MAX) : 3'(ready_now);

  // The ring's own count is the wide one, so it is compared with the least of the other limits
  // rather than joining their chain. The rule limit joins last.
  assign lim_other   = min3(min3(min3(bound_lim, cap_lim), ready_lim), rule_lim);
  assign avail_short = (avail[WIDX_W-1:3] == '0) && (avail[2:0] < lim_other);
  assign fetch_n     = avail_short ? avail[2:0] : lim_other;
  assign fetch_none  = (avail == '0) | (lim_other == '0);
  assign fetch_more  = (avail[WIDX_W-1:3] != '0) || (avail[2:0] > lim_other);

  // A WQE is taken when every limit is above its place, which needs no minimum. The fetch
  // size registered for stage 3 is counted from this mask.
  logic [WQE_MAX-1:0] take;
  logic [        2:0] take_n;

  always_comb begin
    take_n = '0;
    for (int j = 0; j < WQE_MAX; j++) begin
      take[j] = (avail > WIDX_W'(j)) && (bound_lim > 3'(j)) && (cap_lim > 3'(j))
          && (ready_lim > 3'(j)) && (rule_lim > 3'(j));
      if (take[j]) take_n = 3'(j + 1);
    end
  end

  always_comb begin
    for (int j = 0; j <= WQE_MAX; j++) fi_plus[j] = ring.fi + WIDX_W'(j);
  end

  assign ring_mask = (WIDX_W'(1) << ring.log_size) - WIDX_W'(1);
  assign ring_ofs  = ring.fi & ring_mask;
  assign addr_lo   = {1'b0, ring.base[LO_W-1:0]} + (LO_W + 1)'(ring_ofs[WIDX_W-1:2]);

  // ===========================================================================
  // Release and drop
  // ===========================================================================

  logic [  POS-1:0] free_pos;
  logic [  POS_W:0] free_n;
  logic [POS_W-1:0] next_head;
  logic             next_complete;
  logic [  POS_W:0] valid_n;

  // the freed positions are counted in queue order, where they are the first head_cnt
  always_comb begin
    free_pos = '0;
    free_n   = '0;
    for (int p = 0; p < WQE_MAX; p++) begin
      if (3'(p) < head_cnt) begin
        free_pos[head_pos+POS_W'(p)] = 1'b1;
        free_n = free_n + (POS_W + 1)'(queue_alloc[p]);
      end
    end
    valid_n = '0;
    for (int p = 0; p < POS; p++) valid_n = valid_n + (POS_W + 1)'(view_valid[p]);
  end

  assign next_head = POS_W'(head_cnt);
  assign next_complete = queue_valid[next_head] & run_valid(
      queue_valid, next_head, queue_cnt[next_head]
  );

  // ===========================================================================
  // Stage 3 registers
  // ===========================================================================

  logic        [         LO_W:0] s3_addr_lo;
  logic        [BASE_W-LO_W-1:0] s3_base_hi;
  logic        [BASE_W-LO_W-1:0] s3_base_hi_inc;
  logic        [            1:0] s3_fi_low;
  logic                          s3_fetch;
  logic        [     WIDX_W-1:0] s3_fi_plus     [WQE_MAX+1];
  ring_entry_t                   s3_entry;
  ring_entry_t                   s3_entry_out;

  // Synthesis tends to build the increment as one 32-bit ripple, so the upper half takes its
  // carry from an AND tree over the lower half.
  localparam int HI_W = BASE_W - LO_W;
  localparam int HALF_W = HI_W / 2;

  logic [HI_W-1:0] base_hi;
  logic [HI_W-1:0] base_hi_inc;

  assign base_hi = ring.base[BASE_W-1:LO_W];
  assign base_hi_inc[HALF_W-1:0] = base_hi[HALF_W-1:0] + 1'b1;
  assign base_hi_inc[HI_W-1:HALF_W] =
      base_hi[HI_W-1:HALF_W] + (HI_W - HALF_W)'(&base_hi[HALF_W-1:0]);

  // A fetch moves the fetch index in stage 3, where its size is a register. Stage 2 keeps the
  // entry as read.
  always_comb begin
    next_ring = ring;
    if (s2_db) begin
      next_ring.pi = s2_idx;
    end else if (!s2_fetch) begin
      next_ring.rsvd     = '0;
      next_ring.stop     = 1'b0;
      next_ring.drain    = 1'b0;
      next_ring.fi       = s2_idx;
      next_ring.pi       = s2_idx;
      next_ring.log_size = s2_log_size;
      next_ring.base     = s2_base;
    end
  end

  // The freed positions and their count are zero in a cycle without a release or a drop, so the
  // slots take them without waiting for the operation kind. A doorbell of a stopped ring writes
  // nothing and asks for no fetch, so the ring stays empty until it is configured again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_ram_write <= 1'b0;
      s3_n         <= '0;
      s3_take      <= '0;
      s3_pos_free  <= '0;
      s3_pos_freed <= '0;
    end else begin
      s3_ram_write <= s2_valid & (s2_cfg | (s2_db & ~ring.stop) | (s2_fetch & take[0]));
      s3_n         <= (s2_valid && s2_fetch) ? take_n : '0;
      s3_take      <= (s2_valid && s2_fetch) ? take : '0;
      s3_pos_free  <= !s2_valid ? '0 : (s2_cfg ? view_valid : (s2_rel ? free_pos : '0));
      s3_pos_freed <= !s2_valid ? '0 : (s2_cfg ? valid_n : (s2_rel ? free_n : '0));
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_entry <= next_ring;
      s3_fetch <= s2_fetch;
      for (int j = 0; j <= WQE_MAX; j++) s3_fi_plus[j] <= fi_plus[j];
      s3_more        <= fetch_more;
      s3_wait_cap    <= (avail != '0) & fetch_none & (cap_lim == '0);
      s3_wait_free   <= (avail != '0) & fetch_none & (cap_lim != '0) & ~head_short;
      s3_starve      <= (avail != '0) & fetch_none & (cap_lim != '0) & head_short;
      s3_need        <= missing;
      s3_head_slot   <= view_head_slot;
      s3_alloc_head  <= ~view_head_found;
      s3_addr_lo     <= addr_lo;
      s3_base_hi     <= ring.base[BASE_W-1:LO_W];
      s3_base_hi_inc <= base_hi_inc;
      s3_fi_low      <= ring.fi[1:0];
      s3_db_need     <= (s2_idx != ring.fi) & ~ring.stop;
      s3_head_en     <= head_ok & queue_alloc[next_head];
      s3_head_pos    <= head_pos + next_head;
      s3_has_work    <= head_ok & next_complete;
      s3_announce    <= head_complete & ~view_head_announced;
    end
  end

  // loaded every cycle, which keeps it off the stage-2 valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_drain <= 1'b0;
    else s3_drain <= ring.drain;
  end

  always_comb begin
    for (int j = 0; j < WQE_MAX; j++) s3_idx[j] = s3_fi_plus[j];
  end

  always_comb begin
    s3_entry_out = s3_entry;
    if (s3_fetch) begin
      unique case (s3_n)
        3'd1:    s3_entry_out.fi = s3_fi_plus[1];
        3'd2:    s3_entry_out.fi = s3_fi_plus[2];
        3'd3:    s3_entry_out.fi = s3_fi_plus[3];
        3'd4:    s3_entry_out.fi = s3_fi_plus[4];
        default: s3_entry_out.fi = s3_fi_plus[0];
      endcase
    end
  end

  assign s3_ring = s3_entry_out;

  // upper address bits take the carry one stage later, both ways added in stage 2
  assign s3_addr = {
    s3_addr_lo[LO_W] ? s3_base_hi_inc : s3_base_hi, s3_addr_lo[LO_W-1:0], s3_fi_low, 6'd0
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the fetch size as the rule states it, the least of five limits
  logic       avail_over;
  logic [2:0] avail_lim;

  assign avail_over = avail > WIDX_W'(WQE_MAX);
  assign avail_lim  = avail_over ? 3'(WQE_MAX) : avail[2:0];

  a_ring_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_fetch && fetch_n != '0 |->
      17'(ring_ofs) + 17'(fetch_n) <= (17'(1) << ring.log_size))
  else $error("lyr_wqe_prefetch_decide: WQE fetch passes the ring end");
  a_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_fetch |-> held + (POS_W + 1)'(fetch_n) <= (POS_W + 1)'(POS))
  else $error("lyr_wqe_prefetch_decide: QP above its slot cap");
  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_rel |-> head_complete)
  else $error("lyr_wqe_prefetch_decide: release of an incomplete head WQE");
  a_head_view :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && view_head_found |->
      head_cnt == queue_cnt[0] && view_head_valid == queue_valid[0])
  else $error("lyr_wqe_prefetch_decide: head count differs from the view");
  a_freed_count :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> int'(free_n) == $countones(
      free_pos & view_alloc
  ))
  else $error("lyr_wqe_prefetch_decide: freed count differs from the freed positions");
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_fetch |->
      int'(held) == $countones(
      view_alloc
  ))
  else $error("lyr_wqe_prefetch_decide: slots held differ from the view");
  a_fetch_more :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |=> s3_more == $past(
      avail_over | (avail_lim != fetch_n)
  ))
  else $error("lyr_wqe_prefetch_decide: ring remainder misjudged");
  a_fetch_size :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> fetch_n == min3(
      min3(min3(avail_lim, bound_lim), min3(cap_lim, rule_lim)), ready_lim
  ))
  else $error("lyr_wqe_prefetch_decide: fetch size differs from the least limit");
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> take == WQE_MAX'((5'(1) << fetch_n) - 5'(1)))
  else $error("lyr_wqe_prefetch_decide: take mask differs from the fetch size");
  a_fetch_none :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> fetch_none == (fetch_n == '0))
  else $error("lyr_wqe_prefetch_decide: empty fetch misjudged");
  a_blocked_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_fetch && s2_blocked && !ring.drain |=> s3_n == '0 && !s3_ram_write && !s3_more
      && !s3_wait_cap && !s3_wait_free && !s3_starve)
  else $error("lyr_wqe_prefetch_decide: fetch or wait for a QP blocked outside flush mode");
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> $onehot0(
      {s2_fetch, s2_db, s2_cfg, s2_rel}
  ))
  else $error("lyr_wqe_prefetch_decide: operation of two kinds");
`endif

endmodule
