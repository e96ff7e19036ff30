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
    input logic [QPN_W-1:0] poison_qpn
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
  logic [PKT_SLOTS-1:0] pkt_is_rsp;
  logic [    PKT_W-1:0] pkt_pending   [PKT_SLOTS];
  logic [    PKT_W-1:0] pkt_reads     [PKT_SLOTS];
  logic [   LANE_W-1:0] pkt_lane      [PKT_SLOTS];
  logic [    QPN_W-1:0] pkt_qpn       [PKT_SLOTS];
  logic [   WIDX_W-1:0] pkt_wqe_idx   [PKT_SLOTS];
  logic [   BEAT_W-1:0] pkt_last_chunk[PKT_SLOTS];
  logic [     LANE_W:0] pkt_tail      [PKT_SLOTS];

  logic [    PKT_W-1:0] head;
  logic [    PKT_W-1:0] load_ptr;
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
      tail       <= '0;
      slot_count <= '0;
      open_ptr   <= '0;
    end else begin
      if (acc_new) begin
        tail     <= next_slot(tail);
        open_ptr <= tail;
      end
      if (pkt_done) head <= next_slot(head);
      if (cand_load) load_ptr <= next_slot(load_ptr);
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

  // per-slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_valid    <= '0;
      pkt_complete <= '0;
      pkt_failed   <= '0;
      pkt_poisoned <= '0;
      pkt_inline   <= '0;
      pkt_is_rsp   <= '0;
      for (int slot = 0; slot < PKT_SLOTS; slot++) begin
        pkt_pending[slot]    <= '0;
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
          pkt_poisoned[slot]   <= 1'b0;
          pkt_inline[slot]     <= acc_inline;
          pkt_is_rsp[slot]     <= acc_is_rsp;
          pkt_pending[slot]    <= PKT_W'(!acc_inline);
          pkt_reads[slot]      <= PKT_W'(!acc_inline);
          pkt_lane[slot]       <= acc_lane;
          pkt_qpn[slot]        <= acc_qpn;
          pkt_wqe_idx[slot]    <= acc_wqe_idx;
          pkt_last_chunk[slot] <= acc_last_chunk;
          pkt_tail[slot]       <= acc_tail;
        end else begin
          if (slot_more[slot] && acc_last) pkt_complete[slot] <= 1'b1;
          if (slot_issue[slot]) pkt_reads[slot] <= pkt_reads[slot] + 1'b1;
          pkt_pending[slot] <= pkt_pending[slot] + PKT_W'(slot_issue[slot])
              - PKT_W'(slot_return[slot]);
          if (fail_valid && fail_slot == PKT_W'(slot)) pkt_failed[slot] <= 1'b1;
          if (poison_valid && pkt_valid[slot] && pkt_qpn[slot] == poison_qpn) begin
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

  assign cand_valid = pkt_valid[load_ptr] && pkt_complete[load_ptr] && pkt_pending[load_ptr] == '0;
  assign cand_inline = pkt_inline[load_ptr];
  assign cand_lane = pkt_lane[load_ptr];
  assign cand_qpn = pkt_qpn[load_ptr];
  assign cand_wqe_idx = pkt_wqe_idx[load_ptr];
  assign cand_is_rsp = pkt_is_rsp[load_ptr];
  assign cand_failed = pkt_failed[load_ptr];
  assign cand_poisoned = pkt_poisoned[load_ptr];
  assign cand_reads = pkt_reads[load_ptr];
  assign cand_last_chunk = pkt_last_chunk[load_ptr];
  assign cand_tail = pkt_tail[load_ptr];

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
  logic [  REGION_W:0] skip_sum;
  logic [REGION_W-1:0] read_skip;

  assign region_free = used != USED_W'(REGIONS);
  assign new_region = alloc_ptr;

  // regions of a dropped packet are skipped in one step
  assign skip_sum = {1'b0, read_ptr} + (REGION_W + 1)'(drop_count);
  assign read_skip   = (skip_sum >= (REGION_W + 1)'(REGIONS)) ?
      REGION_W'(skip_sum - (REGION_W + 1)'(REGIONS)) : skip_sum[REGION_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      read_ptr  <= '0;
      used      <= '0;
    end else begin
      if (acc_read) alloc_ptr <= next_region(alloc_ptr);
      if (read_load) read_ptr <= next_region(read_ptr);
      else if (reads_drop) read_ptr <= read_skip;
      used <= used + USED_W'(acc_read) - USED_W'(read_free)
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
      ret_valid |-> pkt_valid[ret_slot] && pkt_pending[ret_slot] != '0)
  else $error("lyr_dma_tracker: read return for a packet with none pending");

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
  assert property (@(posedge clk) disable iff (!rst_n) used <= USED_W'(REGIONS))
  else $error("lyr_dma_tracker: region count out of range");
`endif

endmodule
