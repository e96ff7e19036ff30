// =============================================================================
// lyr_dma_tracker.sv : packet slots, release and region counters
// =============================================================================

module lyr_dma_tracker
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG          = LYR_CFG,
    localparam int       PKT_SLOTS    = CFG.read_tags,
    localparam int       PKT_W        = $clog2(PKT_SLOTS),
    localparam int       REGIONS      = CFG.rob_regions,
    localparam int       REGION_W     = $clog2(REGIONS),
    localparam int       REGION_BEATS = 512 / KEEP_W,
    localparam int       BEAT_W       = $clog2(REGION_BEATS),
    localparam int       LANE_W       = $clog2(KEEP_W)
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // allocation state for the command stage
    output logic                slot_free,
    output logic                region_free,
    output logic [   PKT_W-1:0] new_slot,
    output logic [   PKT_W-1:0] open_slot,
    output logic [REGION_W-1:0] new_region,

    // accepted commands
    input logic              acc_valid,
    input logic              acc_first,
    input logic              acc_last,
    input logic              acc_inline,
    input logic              acc_empty,
    input logic [LANE_W-1:0] acc_lane,
    input logic [ QPN_W-1:0] acc_qpn,
    input logic [WIDX_W-1:0] acc_wqe_idx,
    input logic              acc_is_rsp,
    input logic [LANE_W-1:0] acc_start,
    input logic [BEAT_W-1:0] acc_last_beat,
    input logic [BEAT_W-1:0] acc_last_chunk,
    input logic [  LANE_W:0] acc_tail,

    // read completions and errors
    input logic             ret_valid,
    input logic [PKT_W-1:0] ret_slot,
    input logic             fail_valid,
    input logic [PKT_W-1:0] fail_slot,

    // oldest packet not yet loaded by the streamer
    output logic              cand_valid,
    output logic              cand_inline,
    output logic              cand_empty,
    output logic [LANE_W-1:0] cand_lane,
    output logic [ QPN_W-1:0] cand_qpn,
    output logic [WIDX_W-1:0] cand_wqe_idx,
    output logic              cand_is_rsp,
    output logic              cand_failed,
    output logic              cand_poisoned,
    output logic [ PKT_W-1:0] cand_reads,
    output logic [BEAT_W-1:0] cand_last_chunk,
    output logic [  LANE_W:0] cand_tail,
    input  logic              cand_load,
    input  logic              pkt_done,
    input  logic [  BEAT_W:0] inl_unclaimed,

    // oldest read not yet loaded by the streamer
    output logic [REGION_W-1:0] read_region,
    output logic [  LANE_W-1:0] read_start,
    output logic [  BEAT_W-1:0] read_last_beat,
    output logic [  BEAT_W-1:0] read_last_chunk,
    output logic [    LANE_W:0] read_tail,
    output logic                read_pkt_last,
    input  logic                read_load,
    input  logic                read_free,
    input  logic                reads_drop,
    input  logic [   PKT_W-1:0] drop_count,

    // later packets of a failed QP
    input logic             poison_valid,
    input logic             poison_halt,
    input logic [QPN_W-1:0] poison_qpn,

    // context WRITE of a QP, which brings a failed QP up again
    input logic             restart_valid,
    input logic [QPN_W-1:0] restart_qpn
);

  localparam int COUNT_W = $clog2(PKT_SLOTS + 1);
  localparam int USED_W = $clog2(REGIONS + 1);

  function automatic logic [PKT_W-1:0] next_slot(input logic [PKT_W-1:0] slot);
    return (slot == PKT_W'(PKT_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [REGION_W-1:0] next_region(input logic [REGION_W-1:0] region);
    return (region == REGION_W'(REGIONS - 1)) ? '0 : region + 1'b1;
  endfunction

  // ===========================================================================
  // Packet slots
  // ===========================================================================

  logic [PKT_SLOTS-1:0] pkt_valid;
  logic [PKT_SLOTS-1:0] pkt_complete;
  logic [PKT_SLOTS-1:0] pkt_failed;
  logic [PKT_SLOTS-1:0] pkt_poisoned;
  logic [PKT_SLOTS-1:0] pkt_inline;
  logic [PKT_SLOTS-1:0] pkt_empty;
  logic [PKT_SLOTS-1:0] pkt_is_rsp;
  logic [    PKT_W-1:0] pkt_returned  [PKT_SLOTS];
  logic [    PKT_W-1:0] pkt_reads     [PKT_SLOTS];
  logic [   LANE_W-1:0] pkt_lane      [PKT_SLOTS];
  logic [    QPN_W-1:0] pkt_qpn       [PKT_SLOTS];
  logic [   WIDX_W-1:0] pkt_wqe_idx   [PKT_SLOTS];
  logic [   BEAT_W-1:0] pkt_last_chunk[PKT_SLOTS];
  logic [     LANE_W:0] pkt_tail      [PKT_SLOTS];

  logic [    PKT_W-1:0] head;
  logic [    PKT_W-1:0] load_ptr;
  logic [    PKT_W-1:0] load_next;
  logic [    PKT_W-1:0] tail;
  logic [  COUNT_W-1:0] slot_count;
  logic [    PKT_W-1:0] open_ptr;

  logic                 acc_read;
  logic                 acc_new;

  assign acc_read  = acc_valid && !acc_inline;
  assign acc_new   = acc_valid && acc_first;

  assign slot_free = slot_count != COUNT_W'(PKT_SLOTS);
  assign new_slot  = tail;
  assign open_slot = open_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      load_ptr   <= '0;
      load_next  <= PKT_W'(1);
      tail       <= '0;
      slot_count <= '0;
      open_ptr   <= '0;
    end else begin
      if (acc_new) begin
        tail     <= next_slot(tail);
        open_ptr <= tail;
      end
      if (pkt_done) head <= next_slot(head);
      if (cand_load) begin
        load_ptr  <= load_next;
        load_next <= next_slot(load_next);
      end
      slot_count <= slot_count + COUNT_W'(acc_new) - COUNT_W'(pkt_done);
    end
  end

  // slot decode
  logic [PKT_SLOTS-1:0] slot_new;
  logic [PKT_SLOTS-1:0] slot_more;
  logic [PKT_SLOTS-1:0] slot_issue;
  logic [PKT_SLOTS-1:0] slot_return;

  always_comb begin
    for (int slot = 0; slot < PKT_SLOTS; slot++) begin
      slot_new[slot]    = acc_new && (tail == PKT_W'(slot));
      slot_more[slot]   = acc_valid && !acc_first && (open_ptr == PKT_W'(slot));
      slot_issue[slot]  = acc_read && (slot_new[slot] || slot_more[slot]);
      slot_return[slot] = ret_valid && (ret_slot == PKT_W'(slot));
    end
  end

  logic [CFG.num_qp-1:0] qp_halted;
  logic                  acc_poisoned;

  // A QP whose request packet failed keeps dropping its request packets until
  // its context is written again, because packets granted before the error
  // move can still reach the tracker after the failed one has been dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_halted <= '0;
    end else begin
      if (restart_valid) qp_halted[restart_qpn] <= 1'b0;
      if (poison_halt) qp_halted[poison_qpn] <= 1'b1;
    end
  end

  // responses are never withheld
  assign acc_poisoned = !acc_is_rsp && (qp_halted[acc_qpn]
      || (poison_valid || poison_halt) && poison_qpn == acc_qpn);

  // per-slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_valid    <= '0;
      pkt_complete <= '0;
      pkt_failed   <= '0;
      pkt_poisoned <= '0;
      pkt_inline   <= '0;
      pkt_empty    <= '0;
      pkt_is_rsp   <= '0;
      for (int slot = 0; slot < PKT_SLOTS; slot++) begin
        pkt_returned[slot]   <= '0;
        pkt_reads[slot]      <= '0;
        pkt_lane[slot]       <= '0;
        pkt_qpn[slot]        <= '0;
        pkt_wqe_idx[slot]    <= '0;
        pkt_last_chunk[slot] <= '0;
        pkt_tail[slot]       <= '0;
      end
    end else begin
      for (int slot = 0; slot < PKT_SLOTS; slot++) begin
        if (slot_new[slot]) begin
          pkt_valid[slot]      <= 1'b1;
          pkt_complete[slot]   <= acc_last;
          pkt_failed[slot]     <= 1'b0;
          pkt_poisoned[slot]   <= acc_poisoned;
          pkt_inline[slot]     <= acc_inline && !acc_empty;
          pkt_empty[slot]      <= acc_empty;
          pkt_is_rsp[slot]     <= acc_is_rsp;
          pkt_returned[slot]   <= '0;
          pkt_reads[slot]      <= PKT_W'(!acc_inline);
          pkt_lane[slot]       <= acc_lane;
          pkt_qpn[slot]        <= acc_qpn;
          pkt_wqe_idx[slot]    <= acc_wqe_idx;
          pkt_last_chunk[slot] <= acc_last_chunk;
          pkt_tail[slot]       <= acc_tail;
        end else begin
          if (slot_more[slot] && acc_last) pkt_complete[slot] <= 1'b1;
          if (slot_issue[slot]) pkt_reads[slot] <= pkt_reads[slot] + 1'b1;
          if (slot_return[slot]) pkt_returned[slot] <= pkt_returned[slot] + 1'b1;
          if (fail_valid && fail_slot == PKT_W'(slot)) pkt_failed[slot] <= 1'b1;
          if (poison_valid && pkt_valid[slot] && !pkt_is_rsp[slot] && pkt_qpn[slot] == poison_qpn) begin
            pkt_poisoned[slot] <= 1'b1;
          end
          if (pkt_done && head == PKT_W'(slot)) pkt_valid[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Release
  // ===========================================================================

  // The next packet is offered from flops, a cycle behind the slot table. That
  // is safe because a packet stays releasable once its reads are in, and a
  // poison, the only later change, is applied to the copy as it is taken.
  typedef struct packed {
    logic              ready;
    logic              is_inline;
    logic              empty;
    logic [LANE_W-1:0] lane;
    logic [QPN_W-1:0]  qpn;
    logic [WIDX_W-1:0] wqe_idx;
    logic              is_rsp;
    logic              failed;
    logic              poisoned;
    logic [PKT_W-1:0]  reads;
    logic [BEAT_W-1:0] last_chunk;
    logic [LANE_W:0]   tail;
  } cand_t;

  function automatic cand_t slot_view(input logic [PKT_W-1:0] slot, input logic [BEAT_W:0] beats);
    cand_t view;
    logic  poison_hit;
    logic  beats_in;
    logic  reads_in;
    poison_hit      = poison_valid && pkt_valid[slot] && !pkt_is_rsp[slot] && pkt_qpn[slot] == poison_qpn;
    beats_in        = !pkt_inline[slot] || beats > (BEAT_W + 1)'(pkt_last_chunk[slot]);
    reads_in        = pkt_returned[slot] == pkt_reads[slot];
    view.ready      = pkt_valid[slot] && pkt_complete[slot] && reads_in && beats_in;
    view.is_inline  = pkt_inline[slot];
    view.empty      = pkt_empty[slot];
    view.lane       = pkt_lane[slot];
    view.qpn        = pkt_qpn[slot];
    view.wqe_idx    = pkt_wqe_idx[slot];
    view.is_rsp     = pkt_is_rsp[slot];
    view.failed     = pkt_failed[slot];
    view.poisoned   = pkt_poisoned[slot] || poison_hit;
    view.reads      = pkt_reads[slot];
    view.last_chunk = pkt_last_chunk[slot];
    view.tail       = pkt_tail[slot];
    return view;
  endfunction

  cand_t            view_load;
  cand_t            view_kept;
  cand_t            view_taken;
  cand_t            view_next;
  cand_t            at_load;
  cand_t            at_next;
  logic             loaded;
  logic             cand_ready;
  cand_t            cand;
  logic  [BEAT_W:0] claim;
  logic  [BEAT_W:0] beats_left;

  assign claim      = cand.is_inline ? (BEAT_W + 1)'(cand.last_chunk) + 1'b1 : '0;
  assign beats_left = inl_unclaimed - claim;

  // An inline packet also needs all its beats unclaimed in the streamer. That
  // count only grows between loads, so the slot after the load pointer is
  // checked against what a load in this cycle leaves of it.
  always_comb begin
    view_load  = slot_view(load_ptr, inl_unclaimed);
    view_kept  = slot_view(load_next, inl_unclaimed);
    view_taken = slot_view(load_next, beats_left);
    view_next  = cand_load ? view_taken : view_kept;
  end

  // Both slots are copied, so back-to-back loads keep their pace. The ready
  // bit is also picked ahead of its own flop, clear of the copy select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_load    <= '0;
      at_next    <= '0;
      loaded     <= 1'b0;
      cand_ready <= 1'b0;
    end else begin
      at_load    <= view_load;
      at_next    <= view_next;
      loaded     <= cand_load;
      cand_ready <= cand_load ? view_next.ready : view_load.ready;
    end
  end

  assign cand            = loaded ? at_next : at_load;

  assign cand_valid      = cand_ready;
  assign cand_inline     = cand.is_inline;
  assign cand_empty      = cand.empty;
  assign cand_lane       = cand.lane;
  assign cand_qpn        = cand.qpn;
  assign cand_wqe_idx    = cand.wqe_idx;
  assign cand_is_rsp     = cand.is_rsp;
  assign cand_failed     = cand.failed;
  assign cand_poisoned   = cand.poisoned;
  assign cand_reads      = cand.reads;
  assign cand_last_chunk = cand.last_chunk;
  assign cand_tail       = cand.tail;

  // ===========================================================================
  // Regions
  // ===========================================================================

  logic [  LANE_W-1:0] region_start     [REGIONS];
  logic [  BEAT_W-1:0] region_last_beat [REGIONS];
  logic [  BEAT_W-1:0] region_last_chunk[REGIONS];
  logic [    LANE_W:0] region_tail      [REGIONS];
  logic [ REGIONS-1:0] region_pkt_last;

  logic [REGION_W-1:0] alloc_ptr;
  logic [REGION_W-1:0] read_ptr;
  logic [  USED_W-1:0] used;
  logic                alloc_pending;
  logic [  REGION_W:0] skip_sum;
  logic [REGION_W-1:0] read_skip;

  // An allocation joins the count a cycle late, from a flop, because it is
  // decided at the end of the accept cycle.
  assign region_free = used + USED_W'(alloc_pending) != USED_W'(REGIONS);
  assign new_region = alloc_ptr;

  // regions of a dropped packet are skipped in one step
  assign skip_sum = {1'b0, read_ptr} + (REGION_W + 1)'(drop_count);
  assign read_skip   = (skip_sum >= (REGION_W + 1)'(REGIONS)) ?
      REGION_W'(skip_sum - (REGION_W + 1)'(REGIONS)) : skip_sum[REGION_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr     <= '0;
      read_ptr      <= '0;
      used          <= '0;
      alloc_pending <= 1'b0;
    end else begin
      if (acc_read) alloc_ptr <= next_region(alloc_ptr);
      if (read_load) read_ptr <= next_region(read_ptr);
      else if (reads_drop) read_ptr <= read_skip;
      alloc_pending <= acc_read;
      used <= used + USED_W'(alloc_pending) - USED_W'(read_free)
          - (reads_drop ? USED_W'(drop_count) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_pkt_last <= '0;
      for (int region = 0; region < REGIONS; region++) begin
        region_start[region]      <= '0;
        region_last_beat[region]  <= '0;
        region_last_chunk[region] <= '0;
        region_tail[region]       <= '0;
      end
    end else if (acc_read) begin
      region_start[alloc_ptr]      <= acc_start;
      region_last_beat[alloc_ptr]  <= acc_last_beat;
      region_last_chunk[alloc_ptr] <= acc_last_chunk;
      region_tail[alloc_ptr]       <= acc_tail;
      region_pkt_last[alloc_ptr]   <= acc_last;
    end
  end

  assign read_region = read_ptr;

  // the pointers never pass the last region, the guard keeps every read defined
  always_comb begin
    read_start      = '0;
    read_last_beat  = '0;
    read_last_chunk = '0;
    read_tail       = '0;
    read_pkt_last   = 1'b0;
    if (read_ptr < REGION_W'(REGIONS)) begin
      read_start      = region_start[read_ptr];
      read_last_beat  = region_last_beat[read_ptr];
      read_last_chunk = region_last_chunk[read_ptr];
      read_tail       = region_tail[read_ptr];
      read_pkt_last   = region_pkt_last[read_ptr];
    end
  end

  assign busy = slot_count != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_reads_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_read && !acc_first |-> pkt_reads[open_ptr] != '1)
  else $error("lyr_dma_tracker: too many reads in one packet");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) acc_new |-> slot_free && !pkt_valid[tail])
  else $error("lyr_dma_tracker: packet slot reused while valid");

  a_region_order :
  assert property (@(posedge clk) disable iff (!rst_n) acc_read |-> region_free)
  else $error("lyr_dma_tracker: region allocated while none is free");

  a_return_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> pkt_valid[ret_slot] && pkt_returned[ret_slot] != pkt_reads[ret_slot])
  else $error("lyr_dma_tracker: read return for a packet with none pending");

  a_cand_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> pkt_valid[load_ptr] && pkt_complete[load_ptr] &&
      pkt_returned[load_ptr] == pkt_reads[load_ptr] &&
      cand_qpn == pkt_qpn[load_ptr] && cand_wqe_idx == pkt_wqe_idx[load_ptr] &&
      cand_reads == pkt_reads[load_ptr] && cand_failed == pkt_failed[load_ptr] &&
      cand_poisoned == pkt_poisoned[load_ptr])
  else $error("lyr_dma_tracker: offered packet differs from its slot");

  a_cand_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cand_ready == cand.ready)
  else $error("lyr_dma_tracker: ready flag differs from the offered copy");

  a_empty_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_valid && acc_empty |-> acc_first && acc_last && acc_inline)
  else $error("lyr_dma_tracker: packet without payload in more than one command");

  a_load_next :
  assert property (@(posedge clk) disable iff (!rst_n) load_next == next_slot(load_ptr))
  else $error("lyr_dma_tracker: load pointers out of step");

  a_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cand_load |-> cand_valid)
  else $error("lyr_dma_tracker: packet loaded before its reads returned");

  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_done |-> pkt_valid[head] && head != load_ptr)
  else $error("lyr_dma_tracker: packet finished before it was loaded");

  a_read_available :
  assert property (@(posedge clk) disable iff (!rst_n) read_load || read_free |-> used != '0)
  else $error("lyr_dma_tracker: region read or freed while none is used");

  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used + USED_W'(alloc_pending) <= USED_W'(REGIONS))
  else $error("lyr_dma_tracker: region count out of range");
`endif

endmodule
