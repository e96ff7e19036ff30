// =============================================================================
// lyr_icrc_closer.sv : frame merge, ICRC and output stream
// =============================================================================

module lyr_icrc_closer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      hdr_beat_t = lyr_pkg::hdr_beat_t,
    parameter type      pay_beat_t = lyr_pkg::pay_beat_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input  logic      hb_valid,
    input  hdr_beat_t hb,
    output logic      hb_ready,
    input  logic      pay_valid,
    input  pay_beat_t pay,
    output logic      pay_ready,

    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,
    output logic              tx_tvalid,
    input  logic              tx_tready,

    output logic                     ev_frame,
    output logic [FRAME_BYTES_W-1:0] ev_frame_bytes
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int DEPTH = CFG.frame_fifo;
  localparam int FRAMES = 16;
  localparam int CRC_LATENCY = 5;
  localparam int BEAT_W = 9;
  localparam int LANE_W = $clog2(KEEP_W);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int END_W = PAY_OFS_W + 1;
  localparam int ICRC_BYTES = 4;

  // The CRC takes frame bytes 6 to 13 (source address and EtherType) as the
  // eight 0xFF bytes that stand in for the LRH, and reads IPv4 TOS, TTL and
  // checksum, UDP checksum and BTH byte 4 as 0xFF too.
  localparam int LRH_FIRST = 6;
  localparam int LRH_LAST = 13;
  localparam int IP_TOS = 15;
  localparam int IP_TTL = 22;
  localparam int IP_CSUM = 24;
  localparam int UDP_CSUM = 40;
  localparam int BTH_RSVD = 46;

  function automatic logic [2*KEEP_W-1:0] invariant_lanes();
    logic [2*KEEP_W-1:0] lanes;
    lanes = '0;
    for (int index = LRH_FIRST; index <= LRH_LAST; index++) lanes[index] = 1'b1;
    lanes[IP_TOS]     = 1'b1;
    lanes[IP_TTL]     = 1'b1;
    lanes[IP_CSUM]    = 1'b1;
    lanes[IP_CSUM+1]  = 1'b1;
    lanes[UDP_CSUM]   = 1'b1;
    lanes[UDP_CSUM+1] = 1'b1;
    lanes[BTH_RSVD]   = 1'b1;
    return lanes;
  endfunction

  localparam logic [2*KEEP_W-1:0] MASKED_LANES = invariant_lanes();
  localparam logic [KEEP_W-1:0] CRC_FIRST_KEEP = ~KEEP_W'((1 << LRH_FIRST) - 1);

  function automatic logic [DATA_W-1:0] byte_mask(input logic [KEEP_W-1:0] keep);
    logic [DATA_W-1:0] mask;
    for (int lane = 0; lane < KEEP_W; lane++) mask[8*lane+:8] = {8{keep[lane]}};
    return mask;
  endfunction

  function automatic logic [KEEP_W-1:0] lanes_below(input logic [LANE_W-1:0] lane);
    return (KEEP_W'(1) << lane) - 1'b1;
  endfunction

  function automatic logic [KEEP_W-1:0] lanes_through(input logic [LANE_W-1:0] lane);
    return ~((~KEEP_W'(0) << lane) << 1);
  endfunction

  // ===========================================================================
  // Input buffers
  // ===========================================================================

  logic      head_valid;
  hdr_beat_t head;
  logic      head_take;
  logic      body_valid;
  pay_beat_t body;
  logic      body_take;

  lyr_skid #(
      .T(hdr_beat_t)
  ) u_head_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hb_valid),
      .in_data  (hb),
      .in_ready (hb_ready),
      .out_valid(head_valid),
      .out_data (head),
      .out_ready(head_take)
  );

  lyr_skid #(
      .T(pay_beat_t)
  ) u_body_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pay_valid),
      .in_data  (pay),
      .in_ready (pay_ready),
      .out_valid(body_valid),
      .out_data (body),
      .out_ready(body_take)
  );

  // ===========================================================================
  // Frame geometry
  // ===========================================================================

  // Loaded with beat 0 and used from beat 1 on. Beat 0 is always full frame
  // bytes, since the shortest frame is 58 bytes.
  logic [BEAT_W-1:0] data_end_beat;
  logic [LANE_W-1:0] data_end_lane;
  logic [BEAT_W-1:0] crc_last_beat;
  logic [BEAT_W-1:0] last_beat;
  logic [LANE_W-1:0] last_lane;
  logic [BEAT_W-1:0] body_last_beat;
  logic [       7:0] bubbles;
  logic [       6:0] head_bytes;
  logic [ END_W-1:0] data_end;
  logic [ END_W-1:0] crc_last;
  logic [ END_W-1:0] frame_last;
  logic [ END_W-1:0] body_last;
  logic [BEAT_W-1:0] frame_beats;
  logic [FILL_W-1:0] start_beats;
  logic              frame_setup;

  always_comb begin
    head_bytes = head.hdr_len + 7'(head.pad);
    data_end   = END_W'(head.pay_len) + END_W'(head_bytes);
    crc_last   = END_W'(head.pay_len) + END_W'(head_bytes - 7'd1);
    frame_last = END_W'(head.pay_len) + END_W'(head_bytes + 7'(ICRC_BYTES - 1));
    body_last  = END_W'(head.pay_len) + END_W'(head.hdr_len - 7'd1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_end_beat  <= '0;
      data_end_lane  <= '0;
      crc_last_beat  <= '0;
      last_beat      <= '0;
      last_lane      <= '0;
      body_last_beat <= '0;
      bubbles        <= '0;
    end else if (frame_setup) begin
      data_end_beat  <= BEAT_W'(data_end >> LANE_W);
      data_end_lane  <= data_end[LANE_W-1:0];
      crc_last_beat  <= BEAT_W'(crc_last >> LANE_W);
      last_beat      <= BEAT_W'(frame_last >> LANE_W);
      last_lane      <= frame_last[LANE_W-1:0];
      body_last_beat <= BEAT_W'(body_last >> LANE_W);
      bubbles        <= head.bubbles;
    end
  end

  // a frame starts once whole, or one beat past its bubbles, or at a full FIFO
  always_comb begin
    frame_beats = last_beat + 1'b1;
    start_beats = FILL_W'(DEPTH);
    if (BEAT_W'(bubbles) < BEAT_W'(DEPTH - 1)) start_beats = FILL_W'(bubbles) + 1'b1;
    if (last_beat < BEAT_W'(start_beats)) start_beats = FILL_W'(frame_beats);
  end

  // ===========================================================================
  // Merge
  // ===========================================================================

  typedef enum logic [1:0] {
    MERGE_HEAD,
    MERGE_BODY,
    MERGE_TAIL
  } merge_state_e;

  merge_state_e              state;
  logic         [BEAT_W-1:0] beat;
  logic                      first_beat;
  logic                      beat_room;
  logic                      frame_room;
  logic                      room;
  logic                      head_body;
  logic                      head_alone;
  logic                      head_merge;
  logic                      issue;
  logic                      drop;
  logic                      safe;
  logic                      input_end;
  logic                      tail_needed;
  logic         [DATA_W-1:0] merged;
  logic         [KEEP_W-1:0] data_keep;
  logic         [KEEP_W-1:0] out_keep;
  logic         [KEEP_W-1:0] crc_keep;
  logic                      crc_eof;
  logic                      out_last;

  assign first_beat = beat == '0;
  assign room = beat_room & (frame_room | ~first_beat);
  // A request packet without payload gets one empty or drop beat from the
  // payload DMA. Of the packets without payload, exactly the responses carry
  // an AETH, and they get no beat.
  assign head_body  = (head.pay_len != '0) | (head.hdr_len != 7'(HDR_LEN_AETH));
  assign head_alone = head_valid & (~head.last | ~head_body);
  assign head_merge = head_valid & head.last & head_body & body_valid;

  always_comb begin
    issue     = 1'b0;
    head_take = 1'b0;
    body_take = 1'b0;
    merged    = '0;
    case (state)
      MERGE_HEAD: begin
        issue     = room & (head_alone | head_merge);
        head_take = issue;
        body_take = issue & head_merge;
        merged    = head.data & byte_mask(head.keep);
        if (head_merge) merged = merged | (body.data & byte_mask(body.keep));
      end
      MERGE_BODY: begin
        issue     = room & body_valid;
        body_take = issue;
        merged    = body.data & byte_mask(body.keep);
      end
      MERGE_TAIL: issue = room;
      default: ;
    endcase
  end

  // A payload DMA read error arrives as one drop beat in place of the
  // payload, so only the merged beat can carry it.
  assign drop = (state == MERGE_HEAD) & body_take & body.drop;
  assign safe = (state == MERGE_HEAD) & head_take & head.last & ~drop;
  assign input_end   = ((state == MERGE_HEAD) & head_take & head.last & (head.pay_len == '0 | body.last))
                     | ((state == MERGE_BODY) & body_take & body.last);
  assign tail_needed = beat != last_beat;
  assign frame_setup = (state == MERGE_HEAD) & head_take & first_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= MERGE_HEAD;
      beat  <= '0;
    end else if (issue) begin
      if (drop || (state == MERGE_TAIL) || (input_end && !tail_needed)) begin
        state <= MERGE_HEAD;
        beat  <= '0;
      end else begin
        beat <= beat + 1'b1;
        if (input_end) state <= MERGE_TAIL;
        else if (head_merge && state == MERGE_HEAD) state <= MERGE_BODY;
      end
    end
  end

  // lanes of this beat
  always_comb begin
    if (first_beat || beat < data_end_beat) data_keep = '1;
    else if (beat == data_end_beat) data_keep = lanes_below(data_end_lane);
    else data_keep = '0;

    if (first_beat || beat < last_beat) out_keep = '1;
    else out_keep = lanes_through(last_lane);

    crc_keep = data_keep & (first_beat ? CRC_FIRST_KEEP : '1);
    crc_eof  = ~first_beat & (beat == crc_last_beat);
    out_last = ~first_beat & (beat == last_beat);
  end

  // ===========================================================================
  // CRC
  // ===========================================================================

  logic [DATA_W-1:0] crc_data;
  logic              crc_in_valid;
  logic              crc_busy;
  logic              crc_valid;
  logic [      31:0] crc;

  always_comb begin
    crc_data = merged;
    if (first_beat) crc_data = crc_data | byte_mask(MASKED_LANES[KEEP_W-1:0]);
    else if (beat == BEAT_W'(1)) crc_data = crc_data | byte_mask(MASKED_LANES[2*KEEP_W-1:KEEP_W]);
  end

  assign crc_in_valid = issue & ~drop & (crc_keep != '0);

  lyr_crc32_d256 u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .busy     (crc_busy),
      .in_valid (crc_in_valid),
      .in_sof   (first_beat),
      .in_eof   (crc_eof),
      .in_keep  (crc_keep),
      .in_data  (crc_data),
      .out_valid(crc_valid),
      .out_crc  (crc)
  );

  // ===========================================================================
  // Delay line
  // ===========================================================================

  typedef struct packed {
    logic              first;
    logic              last;
    logic              drop;
    logic              safe;
    logic              crc_eof;
    logic [BEAT_W-1:0] frame_beats;
    logic [FILL_W-1:0] start_beats;
    logic [LANE_W-1:0] icrc_lane;
  } line_ctrl_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic [KEEP_W-1:0] icrc_keep;
  } line_data_t;

  logic       [CRC_LATENCY-1:0] line_valid;
  line_ctrl_t                   line_ctrl  [CRC_LATENCY];
  line_data_t                   line_data  [CRC_LATENCY];
  line_ctrl_t                   entry_ctrl;
  line_data_t                   entry_data;

  always_comb begin
    entry_ctrl = '{
        first: first_beat,
        last: out_last,
        drop: drop,
        safe: safe,
        crc_eof: crc_eof,
        frame_beats: frame_beats,
        start_beats: start_beats,
        icrc_lane: data_end_lane
    };
    entry_data = '{data: merged, keep: out_keep, icrc_keep: out_keep & ~data_keep};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
      for (int stage = 0; stage < CRC_LATENCY; stage++) line_ctrl[stage] <= '0;
    end else begin
      line_valid   <= {line_valid[CRC_LATENCY-2:0], issue};
      line_ctrl[0] <= entry_ctrl;
      for (int stage = 1; stage < CRC_LATENCY; stage++) line_ctrl[stage] <= line_ctrl[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (issue) line_data[0] <= entry_data;
    for (int stage = 1; stage < CRC_LATENCY; stage++) begin
      if (line_valid[stage-1]) line_data[stage] <= line_data[stage-1];
    end
  end

  // ===========================================================================
  // ICRC insertion
  // ===========================================================================

  // The ICRC goes out least significant byte first from lane icrc_lane,
  // wrapping into the next beat. Lane n carries byte (n - icrc_lane) mod 4,
  // so one rotated word repeated across the beat serves both beats.
  line_ctrl_t              out_ctrl;
  line_data_t              out_data;
  logic       [      31:0] icrc_word;
  logic       [DATA_W-1:0] closed;

  assign out_ctrl = line_ctrl[CRC_LATENCY-1];
  assign out_data = line_data[CRC_LATENCY-1];
  assign icrc_word = (crc << (8 * out_ctrl.icrc_lane[1:0])) | (crc >> (32 - 8 * out_ctrl.icrc_lane[1:0]));
  assign closed = out_data.data | ({(DATA_W / 32) {icrc_word}} & byte_mask(out_data.icrc_keep));

  // ===========================================================================
  // Frame FIFO
  // ===========================================================================

  logic fifo_busy;

  lyr_closer_fifo #(
      .DEPTH (DEPTH),
      .FRAMES(FRAMES),
      .BEAT_W(BEAT_W)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (fifo_busy),
      .reserve_beat  (issue),
      .reserve_frame (frame_setup),
      .beat_room     (beat_room),
      .frame_room    (frame_room),
      .wr_valid      (line_valid[CRC_LATENCY-1]),
      .wr_first      (out_ctrl.first),
      .wr_safe       (out_ctrl.safe),
      .wr_drop       (out_ctrl.drop),
      .wr_last       (out_ctrl.last),
      .wr_frame_beats(out_ctrl.frame_beats),
      .wr_start_beats(out_ctrl.start_beats),
      .wr_keep       (out_data.keep),
      .wr_data       (closed),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready)
  );

  // frame length at the output
  localparam int FULL_W = FRAME_BYTES_W - LANE_W;

  logic              tx_fire;
  logic [  LANE_W:0] beat_bytes;
  logic [FULL_W-1:0] full_beats;

  assign tx_fire = tx_tvalid & tx_tready;

  // keep is contiguous from lane 0, so the highest set lane gives the count
  always_comb begin
    beat_bytes = '0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (tx_tkeep[lane]) beat_bytes = (LANE_W + 1)'(lane + 1);
    end
  end

  // Every beat but the last is full, so the length is kept as a count of full
  // beats. The last beat then joins it through an incrementer, which keeps a
  // full adder off the path from the output buffer and tready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_frame       <= 1'b0;
      ev_frame_bytes <= '0;
      full_beats     <= '0;
    end else begin
      ev_frame <= tx_fire & tx_tlast;
      if (tx_fire) begin
        if (tx_tlast) begin
          ev_frame_bytes <= {full_beats + FULL_W'(beat_bytes[LANE_W]), beat_bytes[LANE_W-1:0]};
          full_beats     <= '0;
        end else begin
          full_beats <= full_beats + 1'b1;
        end
      end
    end
  end

  assign active = head_valid | body_valid | (state != MERGE_HEAD) | ~first_beat | (|line_valid)
                | (full_beats != '0)
                | crc_busy | fifo_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_hb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hb_valid && !hb_ready |=> hb_valid && $stable(
      hb
  ))
  else $error("lyr_icrc_closer: header beat changed while waiting");

  a_pay_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pay_valid && !pay_ready |=> pay_valid && $stable(
      pay
  ))
  else $error("lyr_icrc_closer: payload beat changed while waiting");

  a_header_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && first_beat && state == MERGE_HEAD |-> !head.last)
  else $error("lyr_icrc_closer: header shorter than two beats");

  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) body_take && body.drop |-> body.last && state == MERGE_HEAD)
  else $error("lyr_icrc_closer: drop flag on a payload beat after the first");

  a_body_length :
  assert property (@(posedge clk) disable iff (!rst_n) input_end && !drop |-> beat == body_last_beat)
  else $error("lyr_icrc_closer: payload last flag disagrees with the payload length");

  a_tx_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> &tx_tkeep)
  else $error("lyr_icrc_closer: beat before the last is not full");

  a_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   crc_valid == (line_valid[CRC_LATENCY-1] && out_ctrl.crc_eof && !out_ctrl.drop))
  else $error("lyr_icrc_closer: CRC result and delayed beat out of step");
`endif

endmodule
