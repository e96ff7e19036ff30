// =============================================================================
// lyr_closer_fifo.sv : frame FIFO with drop rewind and start rule
// =============================================================================

module lyr_closer_fifo
  import lyr_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int FRAMES = 16,
    parameter  int BEAT_W = 9,
    localparam int FILL_W = $clog2(DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    input  logic reserve_beat,
    input  logic reserve_frame,
    output logic beat_room,
    output logic frame_room,

    input logic              wr_valid,
    input logic              wr_first,
    input logic              wr_safe,
    input logic              wr_drop,
    input logic              wr_last,
    input logic [BEAT_W-1:0] wr_frame_beats,
    input logic [FILL_W-1:0] wr_start_beats,
    input logic [KEEP_W-1:0] wr_keep,
    input logic [DATA_W-1:0] wr_data,

    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,
    output logic              tx_tvalid,
    input  logic              tx_tready
);

  localparam int PTR_W = $clog2(DEPTH);
  // Three entries cover the RAM read latency. The fourth keeps lyr_fifo at a
  // power of two, where its pointers cannot run past the array.
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int FRAME_CNT_W = $clog2(FRAMES + 1);

  typedef struct packed {
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } fifo_beat_t;

  typedef struct packed {
    logic [BEAT_W-1:0] beats;
    logic [FILL_W-1:0] start_beats;
  } frame_info_t;

  localparam int BEAT_BITS = $bits(fifo_beat_t);

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("lyr_closer_fifo: DEPTH must be a power of two");
  end

  // ===========================================================================
  // Write side
  // ===========================================================================

  // Beats of a frame are written from its first beat on, but the reader only
  // learns of the frame at its safe beat. A drop, which comes before that,
  // moves the write pointer back to the frame's first beat.
  logic [PTR_W:0] wr_ptr;
  logic [PTR_W:0] rd_ptr;
  logic [PTR_W:0] frame_start;
  logic [PTR_W:0] open_beats;
  logic           write;
  logic           discard;

  assign write   = wr_valid & ~wr_drop;
  assign discard = wr_valid & wr_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      frame_start <= '0;
      open_beats  <= '0;
    end else if (discard) begin
      wr_ptr     <= frame_start;
      open_beats <= '0;
    end else if (write) begin
      wr_ptr     <= wr_ptr + 1'b1;
      open_beats <= wr_first ? (PTR_W + 1)'(1) : open_beats + 1'b1;
      if (wr_first) frame_start <= wr_ptr;
    end
  end

  // ===========================================================================
  // Credits and fill
  // ===========================================================================

  // Beats are counted from the merge until they are read from the RAM, and
  // frames until the reader starts them, so the pipeline never overruns.
  // Reservations, reads and starts are decided late in their cycle, so each
  // is held in a flop and reaches its count a cycle later. The true counts
  // add the held events back in.
  logic                   beat_pending;
  logic                   frame_pending;
  logic                   read_pending;
  logic                   start_pending;
  logic [     FILL_W-1:0] reserved;
  logic [     FILL_W-1:0] reserved_now;
  logic [FRAME_CNT_W-1:0] frames;
  logic [FRAME_CNT_W-1:0] frames_now;
  logic [        PTR_W:0] fill;
  logic [        PTR_W:0] fill_now;
  logic                   start;
  logic                   read;

  assign reserved_now = reserved + FILL_W'(beat_pending) - FILL_W'(read_pending);
  assign frames_now   = frames + FRAME_CNT_W'(frame_pending) - FRAME_CNT_W'(start_pending);
  assign fill_now     = fill - (PTR_W + 1)'(read_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_pending  <= 1'b0;
      frame_pending <= 1'b0;
      read_pending  <= 1'b0;
      start_pending <= 1'b0;
      reserved      <= '0;
      frames        <= '0;
      fill          <= '0;
    end else begin
      beat_pending  <= reserve_beat;
      frame_pending <= reserve_frame;
      read_pending  <= read;
      start_pending <= start;
      // a drop also returns the reservation of its own beat
      reserved      <= reserved_now - (discard ? FILL_W'(open_beats) + 1'b1 : '0);
      frames        <= frames_now - FRAME_CNT_W'(discard);
      fill          <= fill_now + (PTR_W + 1)'(write) - (discard ? open_beats : '0);
    end
  end

  assign beat_room  = reserved_now < FILL_W'(DEPTH);
  assign frame_room = frames_now < FRAME_CNT_W'(FRAMES);

  // ===========================================================================
  // Frame RAM and frame list
  // ===========================================================================

  fifo_beat_t                    wr_beat;
  fifo_beat_t                    rd_beat;
  frame_info_t                   info_in;
  frame_info_t                   info;
  logic        [FRAME_CNT_W-1:0] info_count;
  logic                          info_valid;
  logic                          info_ready;
  logic                          info_take;

  assign wr_beat = '{last: wr_last, keep: wr_keep, data: wr_data};

  lyr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr[PTR_W-1:0]),
      .rdata(rd_beat),
      .we   (write),
      .waddr(wr_ptr[PTR_W-1:0]),
      .wdata(wr_beat)
  );

  assign info_in = '{beats: wr_frame_beats, start_beats: wr_start_beats};

  // The oldest frame is held in flops, clear of the list's read multiplexer,
  // and goes there directly when the list is empty. The head refills a cycle
  // after a start, in time because every frame is at least two beats long.
  logic        head_valid;
  frame_info_t head;
  logic        head_direct;

  assign head_direct = write & wr_safe & ~info_valid & ~head_valid;
  assign info_take   = info_valid & ~head_valid;

  lyr_fifo #(
      .T    (frame_info_t),
      .DEPTH(FRAMES)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write & wr_safe & ~head_direct),
      .in_data  (info_in),
      .in_ready (info_ready),
      .out_valid(info_valid),
      .out_data (info),
      .out_ready(info_take),
      .count    (info_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head       <= '0;
    end else if (info_take || head_direct) begin
      head_valid <= 1'b1;
      head       <= info_take ? info : info_in;
    end else if (start) begin
      head_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Reader
  // ===========================================================================

  // With the whole frame or its start count in the RAM, the writer cannot
  // fall behind one read per cycle, so tvalid holds to the end of the frame.
  logic                 rd_active;
  logic [   BEAT_W-1:0] rd_left;
  logic [OUT_CNT_W-1:0] out_count;
  logic                 out_room;
  logic                 out_ready;

  assign out_room = (out_count + OUT_CNT_W'(read_pending)) < OUT_CNT_W'(OUT_DEPTH);
  assign start = ~rd_active & head_valid & (fill_now >= (PTR_W + 1)'(head.start_beats)) & out_room;
  assign read = start | (rd_active & (fill_now != '0) & out_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr    <= '0;
      rd_active <= 1'b0;
      rd_left   <= '0;
    end else begin
      if (read) rd_ptr <= rd_ptr + 1'b1;
      if (start) begin
        rd_active <= head.beats != BEAT_W'(1);
        rd_left   <= head.beats - 1'b1;
      end else if (read) begin
        rd_active <= rd_left != BEAT_W'(1);
        rd_left   <= rd_left - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  fifo_beat_t out_beat;

  lyr_fifo #(
      .T    (fifo_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_data  (rd_beat),
      .in_ready (out_ready),
      .out_valid(tx_tvalid),
      .out_data (out_beat),
      .out_ready(tx_tready),
      .count    (out_count)
  );

  assign tx_tdata = out_beat.data;
  assign tx_tkeep = out_beat.keep;
  assign tx_tlast = out_beat.last;

  assign busy = beat_pending | frame_pending | start_pending | (reserved != '0) | (frames != '0)
              | info_valid | head_valid | rd_active | read_pending | tx_tvalid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic open_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_safe <= 1'b0;
    else if (write && wr_safe && !wr_last) open_safe <= 1'b1;
    else if (write && wr_last) open_safe <= 1'b0;
  end

  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_now == wr_ptr - rd_ptr && open_beats == wr_ptr - frame_start)
  else $error("lyr_closer_fifo: fill or open frame count out of step with the pointers");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> fill_now < (PTR_W + 1)'(DEPTH))
  else $error("lyr_closer_fifo: write into a full frame FIFO");

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> fill_now != '0)
  else $error("lyr_closer_fifo: read from an empty frame FIFO");

  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reserved_now <= FILL_W'(DEPTH) && frames_now <= FRAME_CNT_W'(FRAMES))
  else $error("lyr_closer_fifo: credit count out of range");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_beat |-> beat_room)
  else $error("lyr_closer_fifo: beat reserved without room");

  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_frame |-> frame_room)
  else $error("lyr_closer_fifo: frame reserved without room");

  a_drop_before_safe :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !open_safe)
  else $error("lyr_closer_fifo: drop after the frame was released to the reader");

  a_frame_list_count :
  assert property (@(posedge clk) disable iff (!rst_n) info_count + FRAME_CNT_W'(head_valid) <= frames_now)
  else $error("lyr_closer_fifo: frame list holds more frames than were reserved");

  a_frame_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) write && wr_safe |-> info_ready)
  else $error("lyr_closer_fifo: frame list overflow");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_ready)
  else $error("lyr_closer_fifo: output buffer overflow");

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      {tx_tdata, tx_tkeep, tx_tlast}
  ))
  else $error("lyr_closer_fifo: output changed while stalled");

  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !(tx_tready && tx_tlast) |=> tx_tvalid)
  else $error("lyr_closer_fifo: tvalid dropped inside a frame");

  a_reader_ends_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> rd_beat.last == !rd_active)
  else $error("lyr_closer_fifo: frame length and last flag disagree");
`endif

endmodule
