// =============================================================================
// lyr_closer_start.sv : frame FIFO start rule and gap checks
// =============================================================================

module lyr_closer_start
  import lyr_pkg::*;
#(
    parameter  int DEPTH   = 4,
    parameter  int FRAMES  = 2,
    parameter  int BEAT_W  = 3,
    parameter  int LATENCY = 0,
    parameter  int SAFE_MAX = (1 << BEAT_W) - 1,
    localparam int FILL_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              go,
    input logic [BEAT_W-1:0] new_beats,
    input logic [FILL_W-1:0] new_start,
    input logic [BEAT_W-1:0] new_safe,
    input logic              new_drop,
    input logic              tx_tready
);

  typedef struct packed {
    logic              first;
    logic              last;
    logic              safe;
    logic              drop;
    logic [BEAT_W-1:0] frame_beats;
    logic [FILL_W-1:0] start_beats;
  } beat_ctrl_t;

  // ===========================================================================
  // Frame source
  // ===========================================================================

  // Beats are issued as the closer's merge issues them, each with a beat
  // reservation and the first also with a frame reservation, and reach the
  // FIFO a fixed latency later. A frame has at least two beats, its safe or
  // drop beat comes after the first and no later than SAFE_MAX, and its start
  // count lies within the frame and the FIFO. A frame that starts before it
  // is whole may idle after its first beat for its start count less one
  // cycles, and for no more than SPARE. Cycles without beat room are not
  // counted.
  //
  // SPARE is what a frame that starts at a full FIFO leaves over: the first
  // read frees a beat whose replacement lands LATENCY + 2 cycles later.
  localparam int SPARE = DEPTH - LATENCY - 3;

  if (SPARE < 0) begin : g_depth_check
    $error("lyr_closer_start: DEPTH must be at least LATENCY + 3");
  end

  logic                    beat_room;
  logic                    frame_room;
  logic                    open;
  logic       [BEAT_W-1:0] beat;
  logic       [BEAT_W-1:0] frame_beats;
  logic       [FILL_W-1:0] start_beats;
  logic       [BEAT_W-1:0] safe_at;
  logic                    frame_drop;
  logic       [BEAT_W-1:0] idle;
  logic                    legal;
  logic                    must;
  logic                    issue;
  logic       [BEAT_W-1:0] beat_now;
  logic       [BEAT_W-1:0] beats_now;
  logic       [BEAT_W-1:0] safe_now;
  logic                    drop_now;
  beat_ctrl_t              issue_ctrl;

  assign legal = new_beats >= BEAT_W'(2) && new_safe != '0 && new_safe < new_beats &&
      int'(new_safe) <= SAFE_MAX && new_start != '0 &&
      int'(new_start) <= int'(new_beats) && int'(new_start) <= DEPTH;
  assign must = open && int'(start_beats) != int'(frame_beats) &&
      (int'(idle) >= int'(start_beats) - 1 || int'(idle) >= SPARE);
  assign issue = beat_room && (open ? (go || must) : (go && legal && frame_room));

  assign beat_now = open ? beat : '0;
  assign beats_now = open ? frame_beats : new_beats;
  assign safe_now = open ? safe_at : new_safe;
  assign drop_now = open ? frame_drop : new_drop;

  always_comb begin
    issue_ctrl.first       = !open;
    issue_ctrl.last        = beat_now == beats_now - 1'b1;
    issue_ctrl.safe        = beat_now == safe_now && !drop_now;
    issue_ctrl.drop        = beat_now == safe_now && drop_now;
    issue_ctrl.frame_beats = beats_now;
    issue_ctrl.start_beats = open ? start_beats : new_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open        <= 1'b0;
      beat        <= '0;
      frame_beats <= '0;
      start_beats <= '0;
      safe_at     <= '0;
      frame_drop  <= 1'b0;
      idle        <= '0;
    end else begin
      if (issue) begin
        open <= !(issue_ctrl.last || issue_ctrl.drop);
        beat <= beat_now + 1'b1;
        if (!open) begin
          frame_beats <= new_beats;
          start_beats <= new_start;
          safe_at     <= new_safe;
          frame_drop  <= new_drop;
          idle        <= '0;
        end
      end else if (open && beat_room && idle != '1) begin
        idle <= idle + 1'b1;
      end
    end
  end

  // delay line of the CRC
  logic       wr_valid;
  beat_ctrl_t wr;

  if (LATENCY == 0) begin : g_direct
    assign wr_valid = issue;
    assign wr       = issue_ctrl;
  end else begin : g_line
    logic       [LATENCY-1:0] line_valid;
    beat_ctrl_t               line       [LATENCY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid <= '0;
        for (int stage = 0; stage < LATENCY; stage++) line[stage] <= '0;
      end else begin
        line_valid[0] <= issue;
        line[0]       <= issue_ctrl;
        for (int stage = 1; stage < LATENCY; stage++) begin
          line_valid[stage] <= line_valid[stage-1];
          line[stage]       <= line[stage-1];
        end
      end
    end

    assign wr_valid = line_valid[LATENCY-1];
    assign wr       = line[LATENCY-1];
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // Each beat carries the parity of its number in the stream of kept beats.
  logic              busy;
  logic              written;
  logic [DATA_W-1:0] tx_tdata;
  logic [KEEP_W-1:0] tx_tkeep;
  logic              tx_tlast;
  logic              tx_tvalid;

  lyr_closer_fifo #(
      .DEPTH (DEPTH),
      .FRAMES(FRAMES),
      .BEAT_W(BEAT_W)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (busy),
      .reserve_beat  (issue),
      .reserve_frame (issue && !open),
      .beat_room     (beat_room),
      .frame_room    (frame_room),
      .wr_valid      (wr_valid),
      .wr_first      (wr.first),
      .wr_safe       (wr.safe),
      .wr_drop       (wr.drop),
      .wr_last       (wr.last),
      .wr_frame_beats(wr.frame_beats),
      .wr_start_beats(wr.start_beats),
      .wr_keep       ('1),
      .wr_data       (DATA_W'(written)),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Beats are numbered as they are written, and a drop takes the numbers of
  // its frame back. Only the lowest bit of each number is kept. Frames are
  // queued at their safe beat and leave the queue as the reader starts them.
  // The open frame is the one whose last beat is not yet written.
  localparam int QUEUE_W = $clog2(FRAMES + 2);

  logic               write;
  logic               discard;
  logic               start;
  logic               pop;
  logic               frame_first;
  logic               popped;
  logic [QUEUE_W-1:0] queued;
  logic               open_live;
  logic               open_safe;
  logic [ BEAT_W-1:0] open_written;
  logic [ FILL_W-1:0] open_start;
  logic               offered;
  logic               issued_q;
  logic               first_q;
  logic               started_q;

  assign write   = wr_valid && !wr.drop;
  assign discard = wr_valid && wr.drop;
  assign start   = u_fifo.start;
  assign pop     = tx_tvalid && tx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written      <= 1'b0;
      frame_first  <= 1'b0;
      popped       <= 1'b0;
      queued       <= '0;
      open_live    <= 1'b0;
      open_safe    <= 1'b0;
      open_written <= '0;
      open_start   <= '0;
      offered      <= 1'b0;
      issued_q     <= 1'b0;
      first_q      <= 1'b0;
      started_q    <= 1'b0;
    end else begin
      if (discard) begin
        written   <= frame_first;
        open_live <= 1'b0;
      end else if (write) begin
        written      <= !written;
        open_live    <= !wr.last;
        open_written <= wr.first ? BEAT_W'(1) : open_written + 1'b1;
        if (wr.first) begin
          frame_first <= written;
          open_start  <= wr.start_beats;
          open_safe   <= 1'b0;
        end
        if (wr.safe) begin
          open_safe <= 1'b1;
        end
      end
      queued <= queued + QUEUE_W'(write && wr.safe) - QUEUE_W'(start);
      if (pop) popped <= !popped;
      offered   <= tx_tvalid && !(tx_tready && tx_tlast);
      issued_q  <= issue;
      first_q   <= issue && !open;
      started_q <= start;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A frame starts only after its safe beat is written. The open frame
  // starts only with its start count of beats written, since every earlier
  // frame is then whole. Once started, a frame never drops tvalid before its
  // last beat, and beats leave in order.
  logic safe_ok;
  logic count_ok;
  logic gap_ok;
  logic order_ok;

  assign safe_ok = !start || queued != '0;
  assign count_ok = !(start && open_live && open_safe && queued == QUEUE_W'(1)) ||
      int'(open_written) >= int'(open_start);
  assign gap_ok = !offered || tx_tvalid;
  assign order_ok = !pop || tx_tdata[0] == popped;

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The lemmas compare the FIFO with the source as it was when the beats now
  // reaching the FIFO were issued, so they take the source state from
  // LATENCY cycles back. Reservations count the beats in the delay line too.
  typedef struct packed {
    logic              open;
    logic [BEAT_W-1:0] beat;
    logic [BEAT_W-1:0] frame_beats;
    logic [FILL_W-1:0] start_beats;
    logic [BEAT_W-1:0] safe_at;
    logic              frame_drop;
    logic [BEAT_W-1:0] idle;
  } source_t;

  source_t source;
  source_t seen;
  int      line_beats;
  int      line_frames;
  logic    line_ok;

  function automatic logic source_ok(input source_t state);
    int limit;
    limit = int'(state.start_beats) - 1;
    if (limit > SPARE) limit = SPARE;
    return !state.open || (state.beat != '0 && state.beat < state.frame_beats &&
        state.safe_at != '0 && int'(state.safe_at) <= SAFE_MAX && state.safe_at < state.frame_beats &&
        state.start_beats != '0 && int'(state.start_beats) <= int'(state.frame_beats) &&
        int'(state.start_beats) <= DEPTH && (!state.frame_drop || state.beat <= state.safe_at) &&
        (int'(state.start_beats) == int'(state.frame_beats) || int'(state.idle) <= limit));
  endfunction

  // one cycle of the source, as the beat it issued records it
  function automatic logic step_ok(input source_t prior, input source_t later, input logic valid,
                                   input beat_ctrl_t ctrl);
    logic same_frame;
    same_frame = later.frame_beats == prior.frame_beats && later.start_beats == prior.start_beats &&
        later.safe_at == prior.safe_at && later.frame_drop == prior.frame_drop;
    if (!valid) begin
      return same_frame && later.open == prior.open && later.beat == prior.beat &&
          (later.idle == prior.idle || (prior.open && later.idle == BEAT_W'(prior.idle + 1'b1)));
    end
    if (!prior.open) begin
      return ctrl.first && !ctrl.last && !ctrl.safe && !ctrl.drop && later.open &&
          later.beat == BEAT_W'(1) && later.idle == '0 && ctrl.frame_beats == later.frame_beats &&
          ctrl.start_beats == later.start_beats;
    end
    return same_frame && !ctrl.first && ctrl.frame_beats == prior.frame_beats &&
        ctrl.start_beats == prior.start_beats &&
        ctrl.last == (prior.beat == BEAT_W'(prior.frame_beats - 1'b1)) &&
        ctrl.safe == (prior.beat == prior.safe_at && !prior.frame_drop) &&
        ctrl.drop == (prior.beat == prior.safe_at && prior.frame_drop) &&
        later.beat == BEAT_W'(prior.beat + 1'b1) && later.open == !(ctrl.last || ctrl.drop) &&
        later.idle == prior.idle;
  endfunction

  assign source = '{open, beat, frame_beats, start_beats, safe_at, frame_drop, idle};

  if (LATENCY == 0) begin : g_seen_now
    assign seen        = source;
    assign line_beats  = 0;
    assign line_frames = 0;
    assign line_ok     = 1'b1;
  end else begin : g_seen_past
    source_t past[LATENCY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < LATENCY; stage++) past[stage] <= '0;
      end else begin
        past[0] <= source;
        for (int stage = 1; stage < LATENCY; stage++) past[stage] <= past[stage-1];
      end
    end

    assign seen = past[LATENCY-1];

    // Each beat in the line is the one its source state issued, and the
    // states between follow from those beats.
    always_comb begin
      line_beats  = 0;
      line_frames = 0;
      line_ok     = source_ok(source);
      for (int stage = 0; stage < LATENCY; stage++) begin
        line_beats += int'(g_line.line_valid[stage]);
        line_frames += int'(g_line.line_valid[stage] && g_line.line[stage].first);
        line_ok &= source_ok(past[stage]) && step_ok(past[stage], (stage == 0) ? source : past[stage-1],
                                                     g_line.line_valid[stage], g_line.line[stage]);
      end
    end
  end

  // The induction needs the FIFO's counts tied to the frames, the last flag
  // of every beat in the RAM and downstream of it tied to the frame ends, and
  // the reader's lead over the writer.
  localparam int PTR_W = $clog2(DEPTH);
  localparam int OUT_DEPTH = 4;
  localparam int LAST_BIT = DATA_W + KEEP_W;

  typedef logic [PTR_W:0] ptr_t;

  int allowed;
  int rest;
  int queued_beats;
  int frame_end;
  int ram_index;
  int out_index;
  logic frame_ok;
  logic layout_ok;
  logic down_ok;
  logic lead_ok;
  logic track_ok;
  logic youngest_last;
  logic [DEPTH-1:0] ends;
  logic [BEAT_W-1:0] list_beats[FRAMES];
  logic [FILL_W-1:0] list_start[FRAMES];
  logic [BEAT_W-1:0] tail_beats;
  logic [FILL_W-1:0] tail_start;

  always_comb begin
    for (int k = 0; k < FRAMES; k++) begin
      list_beats[k] = u_fifo.u_frames.mem[(int'(u_fifo.u_frames.rd_ptr)+k)%FRAMES].beats;
      list_start[k] = u_fifo.u_frames.mem[(int'(u_fifo.u_frames.rd_ptr)+k)%FRAMES].start_beats;
    end
    tail_beats = u_fifo.head.beats;
    tail_start = u_fifo.head.start_beats;
    for (int k = 0; k < FRAMES; k++) begin
      if (k < int'(u_fifo.info_count)) begin
        tail_beats = list_beats[k];
        tail_start = list_start[k];
      end
    end
  end

  // issue state, credits and the frame list
  always_comb begin
    allowed = int'(seen.start_beats) - 1;
    if (allowed > SPARE) allowed = SPARE;
    frame_ok = seen.open == open_live && u_fifo.beat_pending == issued_q &&
        u_fifo.frame_pending == first_q && u_fifo.start_pending == started_q &&
        written == u_fifo.wr_ptr[0] && frame_first == u_fifo.frame_start[0] &&
        u_fifo.open_beats == ptr_t'(u_fifo.wr_ptr - u_fifo.frame_start) &&
        u_fifo.fill_now == ptr_t'(u_fifo.wr_ptr - u_fifo.rd_ptr) &&
        int'(u_fifo.fill_now) <= DEPTH &&
        int'(u_fifo.reserved_now) == int'(u_fifo.fill_now) + line_beats &&
        int'(u_fifo.frames_now) == int'(queued) + int'(seen.open && !open_safe) + line_frames &&
        int'(queued) == int'(u_fifo.info_count) + int'(u_fifo.head_valid) &&
        int'(u_fifo.u_frames.count) <= FRAMES &&
        int'(u_fifo.u_frames.wr_ptr) ==
        (int'(u_fifo.u_frames.rd_ptr) + int'(u_fifo.u_frames.count)) % FRAMES &&
        int'(u_fifo.out_count) + int'(u_fifo.read_pending) <= OUT_DEPTH &&
        int'(u_fifo.u_out.wr_ptr) ==
        (int'(u_fifo.u_out.rd_ptr) + int'(u_fifo.out_count)) % OUT_DEPTH &&
        (!u_fifo.rd_active || u_fifo.rd_left != '0) &&
        (!u_fifo.head_valid || (u_fifo.head.beats >= BEAT_W'(2) && u_fifo.head.start_beats != '0 &&
         int'(u_fifo.head.start_beats) <= int'(u_fifo.head.beats) &&
         int'(u_fifo.head.start_beats) <= DEPTH));
    for (int k = 0; k < FRAMES; k++) begin
      if (k < int'(u_fifo.info_count)) begin
        frame_ok &= list_beats[k] >= BEAT_W'(2) && list_start[k] != '0 &&
            int'(list_start[k]) <= int'(list_beats[k]) && int'(list_start[k]) <= DEPTH;
      end
    end
    if (seen.open) begin
      frame_ok &= open_written == seen.beat && open_start == seen.start_beats && seen.beat != '0 &&
          seen.beat < seen.frame_beats && seen.frame_beats >= BEAT_W'(2) && seen.safe_at != '0 &&
          seen.safe_at < seen.frame_beats && seen.start_beats != '0 &&
          int'(seen.start_beats) <= int'(seen.frame_beats) && int'(seen.start_beats) <= DEPTH &&
          open_safe == (!seen.frame_drop && seen.beat > seen.safe_at) &&
          (!seen.frame_drop || seen.beat <= seen.safe_at) &&
          (int'(seen.start_beats) == int'(seen.frame_beats) || int'(seen.idle) <= allowed) &&
          u_fifo.open_beats == ptr_t'(seen.beat);
    end
    if (seen.open && open_safe) begin
      if (queued == '0) frame_ok &= u_fifo.rd_active;
      else frame_ok &= tail_beats == seen.frame_beats && tail_start == seen.start_beats;
    end
  end

  // Frames lie in the RAM in order: the rest of the frame being read, the
  // queued frames, then the beats of an open frame before its safe beat.
  always_comb begin
    ends = '0;
    frame_end = 0;
    if (u_fifo.rd_active) begin
      frame_end = int'(u_fifo.rd_left);
      if (frame_end >= 1 && frame_end <= DEPTH) ends[frame_end-1] = 1'b1;
    end
    if (u_fifo.head_valid) begin
      frame_end += int'(u_fifo.head.beats);
      if (frame_end >= 1 && frame_end <= DEPTH) ends[frame_end-1] = 1'b1;
    end
    for (int k = 0; k < FRAMES; k++) begin
      if (k < int'(u_fifo.info_count)) begin
        frame_end += int'(list_beats[k]);
        if (frame_end >= 1 && frame_end <= DEPTH) ends[frame_end-1] = 1'b1;
      end
    end
    queued_beats = frame_end;
    rest = (seen.open && open_safe) ? int'(seen.frame_beats) - int'(seen.beat) : 0;
    layout_ok = int'(u_fifo.fill_now) + rest ==
        queued_beats + ((seen.open && !open_safe) ? int'(seen.beat) : 0);
    for (int offset = 0; offset < DEPTH; offset++) begin
      ram_index = (int'(u_fifo.rd_ptr) + offset) % DEPTH;
      if (offset < int'(u_fifo.fill_now)) begin
        layout_ok &= u_fifo.u_ram.g_flops.mem[ram_index][LAST_BIT] == ends[offset] &&
            u_fifo.u_ram.g_flops.mem[ram_index][0] == ram_index[0];
      end
    end
  end

  // Beats read and not yet taken carry their numbers, and the youngest ends
  // its frame exactly when the reader is idle.
  always_comb begin
    down_ok = (u_fifo.rd_ptr[0] ^ u_fifo.read_pending ^ u_fifo.out_count[0]) == popped;
    youngest_last = u_fifo.rd_beat.last;
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      out_index = (int'(u_fifo.u_out.rd_ptr) + entry) % OUT_DEPTH;
      if (entry < int'(u_fifo.out_count)) begin
        down_ok &= u_fifo.u_out.mem[out_index].data[0] == (popped ^ entry[0]);
        if (!u_fifo.read_pending && entry == int'(u_fifo.out_count) - 1) begin
          youngest_last = u_fifo.u_out.mem[out_index].last;
        end
      end
    end
    if (u_fifo.read_pending) down_ok &= u_fifo.rd_beat.data[0] == !u_fifo.rd_ptr[0];
    if (u_fifo.read_pending || u_fifo.out_count != '0)
      down_ok &= youngest_last == !u_fifo.rd_active;
  end

  // While the reader is inside the open frame, the FIFO holds more beats than
  // the frame may still idle, and a reader without a read in flight is held
  // back only by a full output buffer.
  assign lead_ok = (!(u_fifo.rd_active && seen.open && open_safe && queued == '0) ||
      (int'(seen.start_beats) != int'(seen.frame_beats) && int'(u_fifo.fill_now) >= allowed - int'(seen.idle) + 1)) &&
      (!u_fifo.rd_active || u_fifo.read_pending || int'(u_fifo.out_count) >= OUT_DEPTH - 1);

  assign track_ok = frame_ok && layout_ok && down_ok && lead_ok && line_ok;

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (safe_ok);
      assert (count_ok);
      assert (gap_ok);
      assert (order_ok);
      assert (track_ok);
    end
  end
`else
  a_start_safe :
  assert property (@(posedge clk) disable iff (!rst_n) safe_ok)
  else $error("lyr_closer_start: frame started before its safe beat");
  a_start_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("lyr_closer_start: frame started before its start count was written");
  a_start_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_ok)
  else $error("lyr_closer_start: tvalid dropped inside a frame");
  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("lyr_closer_start: beat left out of order");
  a_start_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_closer_start: FIFO state out of step with the frames");
`endif

endmodule
