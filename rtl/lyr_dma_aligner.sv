// =============================================================================
// lyr_dma_aligner.sv : payload rotation into frame lanes
// =============================================================================

module lyr_dma_aligner
  import lyr_pkg::*;
#(
    parameter  type pay_beat_t = lyr_pkg::pay_beat_t,
    localparam int  LANE_W     = $clog2(KEEP_W)
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // chunks, bytes contiguous from in_start, wrapping past lane 31
    input  logic              in_valid,
    input  logic [DATA_W-1:0] in_data,
    input  logic [LANE_W-1:0] in_start,
    input  logic [  LANE_W:0] in_count,
    input  logic              in_sop,
    input  logic              in_eop,
    input  logic [LANE_W-1:0] in_lane,
    input  logic              in_drop,
    output logic              in_ready,

    // payload at frame lanes
    output logic      out_valid,
    output pay_beat_t out,
    input  logic      out_ready
);

  localparam logic [LANE_W:0] BEAT_BYTES = (LANE_W + 1)'(KEEP_W);

  // ===========================================================================
  // Lane helpers
  // ===========================================================================

  function automatic logic [KEEP_W-1:0] lanes_from(input logic [LANE_W-1:0] first);
    for (int lane = 0; lane < KEEP_W; lane++) lanes_from[lane] = (lane >= int'(first));
  endfunction

  function automatic logic [KEEP_W-1:0] lanes_below(input logic [LANE_W-1:0] limit);
    for (int lane = 0; lane < KEEP_W; lane++) lanes_below[lane] = (lane < int'(limit));
  endfunction

  function automatic logic [DATA_W-1:0] byte_mask(input logic [KEEP_W-1:0] lanes);
    for (int lane = 0; lane < KEEP_W; lane++) byte_mask[lane*8+:8] = {8{lanes[lane]}};
  endfunction

  // lane l of the result is lane (l - shift) mod 32 of the input
  function automatic logic [DATA_W-1:0] rotate_up(input logic [DATA_W-1:0] data,
                                                  input logic [LANE_W-1:0] shift);
    logic [DATA_W-1:0] stage;
    stage = data;
    for (int level = 0; level < LANE_W; level++) begin
      if (shift[level]) stage = (stage << (8 << level)) | (stage >> (DATA_W - (8 << level)));
    end
    return stage;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic [LANE_W-1:0] pos;
  logic [LANE_W-1:0] beat_lo;
  logic [DATA_W-1:0] acc;
  logic              flush_pending;
  logic [KEEP_W-1:0] flush_keep;

  // ===========================================================================
  // Placement
  // ===========================================================================

  logic              out_free;
  logic              take;
  logic [LANE_W-1:0] pos_now;
  logic [LANE_W-1:0] lo_now;
  logic [LANE_W-1:0] shift;
  logic [  LANE_W:0] fill;
  logic              beat_full;
  logic              spill;
  logic [DATA_W-1:0] rotated;
  logic [KEEP_W-1:0] new_lanes;
  logic [DATA_W-1:0] merged;
  logic [KEEP_W-1:0] keep_now;
  logic              emit;

  assign out_free  = !out_valid || out_ready;
  assign in_ready  = out_free && !flush_pending;
  assign take      = in_valid && in_ready;

  assign pos_now   = in_sop ? in_lane : pos;
  assign lo_now    = in_sop ? in_lane : beat_lo;
  assign shift     = pos_now - in_start;
  assign fill      = {1'b0, pos_now} + in_count;
  assign beat_full = fill >= BEAT_BYTES;
  assign spill     = fill > BEAT_BYTES;

  assign rotated   = rotate_up(in_data, shift);
  assign new_lanes = lanes_from(pos_now);
  assign merged    = (rotated & byte_mask(new_lanes)) | (acc & ~byte_mask(new_lanes));
  assign keep_now  = lanes_from(lo_now) & (beat_full ? '1 : lanes_below(fill[LANE_W-1:0]));
  assign emit      = take && (in_drop || beat_full || in_eop);

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos           <= '0;
      beat_lo       <= '0;
      flush_pending <= 1'b0;
    end else begin
      if (take && !in_drop) begin
        pos     <= fill[LANE_W-1:0];
        beat_lo <= beat_full ? '0 : lo_now;
      end

      // a packet that spills on its last chunk needs one more cycle for its final beat
      if (take && !in_drop && in_eop && spill) begin
        flush_pending <= 1'b1;
      end else if (flush_pending && out_free) begin
        flush_pending <= 1'b0;
      end
    end
  end

  // Bytes that spill past lane 31 already sit at their lanes in the rotated
  // chunk, so a full beat hands the rotated chunk on as the next accumulator.
  always_ff @(posedge clk) begin
    if (take && !in_drop) acc <= beat_full ? rotated : merged;
  end

  // the spill's lane count stays in pos until its final beat has left
  assign flush_keep = lanes_below(pos);

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if ((flush_pending && out_free) || emit) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_pending && out_free) begin
      out.data <= acc & byte_mask(flush_keep);
      out.keep <= flush_keep;
      out.last <= 1'b1;
      out.drop <= 1'b0;
    end else if (emit && in_drop) begin
      out.data <= '0;
      out.keep <= '0;
      out.last <= 1'b1;
      out.drop <= 1'b1;
    end else if (emit) begin
      out.data <= merged & byte_mask(keep_now);
      out.keep <= keep_now;
      out.last <= in_eop && !spill;
      out.drop <= 1'b0;
    end
  end

  assign busy = out_valid || flush_pending;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a packet without payload is one empty chunk, passed on as one empty last beat
  logic out_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_empty <= 1'b0;
    else if ((flush_pending && out_free) || emit) out_empty <= emit && !in_drop && in_count == '0;
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_drop |-> in_count <= BEAT_BYTES && (in_count != '0 || in_sop && in_eop))
  else $error("lyr_dma_aligner: chunk byte count out of range");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      {in_data, in_start, in_count, in_sop, in_eop, in_lane, in_drop}
  ))
  else $error("lyr_dma_aligner: chunk changed while stalled");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ))
  else $error("lyr_dma_aligner: payload beat changed while stalled");

  a_keep_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out.drop |-> (out.keep == '0) == out_empty && (!out_empty || out.last))
  else $error("lyr_dma_aligner: payload beat without bytes");

  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_drop |-> in_sop && in_eop)
  else $error("lyr_dma_aligner: drop marker inside a packet");
`endif

endmodule
