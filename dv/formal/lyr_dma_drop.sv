// =============================================================================
// lyr_dma_drop.sv : failed packet read skip checks
// =============================================================================

module lyr_dma_drop
  import lyr_pkg::*;
#(
    parameter int REGIONS = 3,
    parameter int TAGS    = 4,
    parameter int SEQ_W   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic             new_valid,
    input logic             new_inline,
    input logic             new_last,
    input logic             new_qpn,
    input logic             new_rsp,
    input logic             ret_go,
    input logic             fail_go,
    input logic [      1:0] ret_pick,
    input logic             take_go,
    input logic             step_go,
    input logic             restart_go,
    input logic             restart_pick,
    input logic [SEQ_W-1:0] pick
);

  localparam int PKT_W = $clog2(TAGS);
  localparam int REGION_W = $clog2(REGIONS);
  localparam int BEAT_W = 4;
  localparam int LANE_W = 5;
  localparam int MAX_READS = (1 << PKT_W) - 1;
  localparam int QPS = 2;

  localparam lyr_cfg_t CFG = '{
      num_qp: QPS,
      wqe_slots: LYR_CFG.wqe_slots,
      qp_slot_cap: LYR_CFG.qp_slot_cap,
      read_tags: TAGS,
      rob_regions: REGIONS,
      track_entries: LYR_CFG.track_entries,
      psn_credits: LYR_CFG.psn_credits,
      rsp_queue: LYR_CFG.rsp_queue,
      frame_fifo: LYR_CFG.frame_fifo,
      checkout: LYR_CFG.checkout,
      num_cq: LYR_CFG.num_cq
  };

  // ===========================================================================
  // Command stage
  // ===========================================================================

  // A packet opens with its first command, which takes a free slot. An inline
  // command is a whole packet. Every read takes a free region, and a packet
  // ends at the latest with the read that fills its read count. Packets of
  // two QPs mix, requests and responses alike.
  logic                slot_free;
  logic                region_free;
  logic [   PKT_W-1:0] new_slot;
  logic [   PKT_W-1:0] open_slot;
  logic [REGION_W-1:0] new_region;
  logic                open;
  logic [   PKT_W-1:0] open_reads;
  logic [   PKT_W-1:0] reads_now;
  logic                acc_valid;
  logic                acc_first;
  logic                acc_last;
  logic                acc_inline;
  logic                acc_read;

  assign acc_first  = !open;
  assign acc_inline = !open && new_inline;
  assign reads_now  = open ? open_reads + 1'b1 : PKT_W'(1);
  assign acc_last   = acc_inline || new_last || reads_now == PKT_W'(MAX_READS);
  assign acc_valid  = new_valid && (open || slot_free) && (acc_inline || region_free);
  assign acc_read   = acc_valid && !acc_inline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open       <= 1'b0;
      open_reads <= '0;
    end else if (acc_valid) begin
      open       <= !acc_last;
      open_reads <= reads_now;
    end
  end

  // ===========================================================================
  // Host memory
  // ===========================================================================

  // A return or an error names a slot with a read issued and not returned.
  // An error on the last beat of a read comes with its return.
  logic             pending;
  logic             ret_valid;
  logic             fail_valid;
  logic [PKT_W-1:0] ret_slot;

  assign ret_slot   = PKT_W'(ret_pick);
  assign pending    = u_track.pkt_valid[ret_slot] &&
      u_track.pkt_returned[ret_slot] != u_track.pkt_reads[ret_slot];
  assign ret_valid  = ret_go && pending;
  assign fail_valid = fail_go && pending;

  // ===========================================================================
  // Streamer
  // ===========================================================================

  // Packets and reads are taken in the streamer's order. A packet is loaded
  // when the streamer is idle or as the last chunk of the one before it
  // issues. A kept packet loads its first read at once and each further read
  // as the read before it is freed, until a read ends the packet. A failed or
  // poisoned packet skips the read count it was offered in one step, and a
  // failed request packet halts its QP. An inline packet that is dropped
  // discards its beats first. Each step waits a free number of cycles.
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DROP,
    ST_DISCARD
  } state_e;

  state_e               state;
  logic                 cur_inline;
  logic                 cur_last;
  logic                 drop_inline;
  logic                 drop_report;
  logic                 drop_spread;
  logic [    PKT_W-1:0] drop_reads;
  logic [    QPN_W-1:0] drop_qpn;
  logic                 cand_valid;
  logic                 cand_inline;
  logic                 cand_empty;
  logic [   LANE_W-1:0] cand_lane;
  logic [    QPN_W-1:0] cand_qpn;
  logic [   WIDX_W-1:0] cand_wqe_idx;
  logic                 cand_is_rsp;
  logic                 cand_failed;
  logic                 cand_poisoned;
  logic [    PKT_W-1:0] cand_reads;
  logic [   BEAT_W-1:0] cand_last_chunk;
  logic [     LANE_W:0] cand_tail;
  logic                 read_pkt_last;
  logic                 step;
  logic                 pkt_end;
  logic                 cand_load;
  logic                 cand_drop;
  logic                 drop_go;
  logic                 pkt_done;
  logic                 read_load;
  logic                 read_free;
  logic                 reads_drop;
  logic [    PKT_W-1:0] drop_count;
  logic                 poison_valid;
  logic                 poison_halt;

  assign step         = state == ST_RUN && step_go;
  assign pkt_end      = step && (cur_inline || cur_last);
  assign cand_load    = take_go && cand_valid && (state == ST_IDLE || pkt_end);
  assign cand_drop    = cand_failed || cand_poisoned;
  assign drop_go      = state == ST_DROP && step_go;
  assign pkt_done     = pkt_end || (drop_go && !drop_inline) || (state == ST_DISCARD && step_go);
  assign read_load    = (step && !cur_inline && !cur_last) || (cand_load && !cand_inline && !cand_drop);
  assign read_free    = step && !cur_inline;
  assign reads_drop   = drop_go && !drop_inline;
  assign drop_count   = drop_reads;
  assign poison_valid = drop_go && drop_spread;
  assign poison_halt  = drop_go && drop_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      cur_inline  <= 1'b0;
      cur_last    <= 1'b0;
      drop_inline <= 1'b0;
      drop_report <= 1'b0;
      drop_spread <= 1'b0;
      drop_reads  <= '0;
      drop_qpn    <= '0;
    end else begin
      if (step && !cur_inline && !cur_last) cur_last <= read_pkt_last;
      if (pkt_end) state <= ST_IDLE;
      if (drop_go) state <= drop_inline ? ST_DISCARD : ST_IDLE;
      if (state == ST_DISCARD && step_go) state <= ST_IDLE;
      if (cand_load) begin
        cur_inline <= cand_inline;
        cur_last   <= cand_inline || read_pkt_last;
        if (cand_drop) begin
          state       <= ST_DROP;
          drop_inline <= cand_inline;
          drop_report <= cand_failed && !cand_poisoned && !cand_is_rsp;
          drop_spread <= cand_failed && !cand_poisoned && !cand_is_rsp;
          drop_reads  <= cand_reads;
          drop_qpn    <= cand_qpn;
        end else begin
          state <= ST_RUN;
        end
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                busy;
  logic [REGION_W-1:0] read_region;
  logic [  LANE_W-1:0] read_start;
  logic [  BEAT_W-1:0] read_last_beat;
  logic [  BEAT_W-1:0] read_last_chunk;
  logic [    LANE_W:0] read_tail;

  lyr_dma_tracker #(
      .CFG(CFG)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .busy           (busy),
      .slot_free      (slot_free),
      .region_free    (region_free),
      .new_slot       (new_slot),
      .open_slot      (open_slot),
      .new_region     (new_region),
      .acc_valid      (acc_valid),
      .acc_first      (acc_first),
      .acc_last       (acc_last),
      .acc_inline     (acc_inline),
      .acc_empty      (1'b0),
      .acc_lane       ('0),
      .acc_qpn        (QPN_W'(new_qpn)),
      .acc_wqe_idx    ('0),
      .acc_is_rsp     (new_rsp),
      .acc_start      ('0),
      .acc_last_beat  ('0),
      .acc_last_chunk ('0),
      .acc_tail       ('0),
      .ret_valid      (ret_valid),
      .ret_slot       (ret_slot),
      .fail_valid     (fail_valid),
      .fail_slot      (ret_slot),
      .cand_valid     (cand_valid),
      .cand_inline    (cand_inline),
      .cand_empty     (cand_empty),
      .cand_lane      (cand_lane),
      .cand_qpn       (cand_qpn),
      .cand_wqe_idx   (cand_wqe_idx),
      .cand_is_rsp    (cand_is_rsp),
      .cand_failed    (cand_failed),
      .cand_poisoned  (cand_poisoned),
      .cand_reads     (cand_reads),
      .cand_last_chunk(cand_last_chunk),
      .cand_tail      (cand_tail),
      .cand_load      (cand_load),
      .pkt_done       (pkt_done),
      .inl_unclaimed  ((BEAT_W + 1)'(1 << BEAT_W)),
      .read_region    (read_region),
      .read_start     (read_start),
      .read_last_beat (read_last_beat),
      .read_last_chunk(read_last_chunk),
      .read_tail      (read_tail),
      .read_pkt_last  (read_pkt_last),
      .read_load      (read_load),
      .read_free      (read_free),
      .reads_drop     (reads_drop),
      .drop_count     (drop_count),
      .poison_valid   (poison_valid),
      .poison_halt    (poison_halt),
      .poison_qpn     (drop_qpn),
      .restart_valid  (restart_go),
      .restart_qpn    (QPN_W'(restart_pick))
  );

  // ===========================================================================
  // Watched packet
  // ===========================================================================

  // Packets are numbered as they open and again as the streamer loads them,
  // and reads as they take a region and again as they are loaded or skipped.
  // The watched packet keeps the number of its first read, its read count
  // and whether an error hit one of its reads.
  logic             armed;
  logic [SEQ_W-1:0] watch;
  logic [SEQ_W-1:0] watch_now;
  logic [SEQ_W-1:0] opened;
  logic [SEQ_W-1:0] taken;
  logic [SEQ_W-1:0] allocated;
  logic [SEQ_W-1:0] consumed;
  logic [SEQ_W-1:0] freed;
  logic             allocating;
  logic [SEQ_W-1:0] acc_pkt;
  logic [SEQ_W-1:0] run_pkt;
  logic [SEQ_W-1:0] consumed_next;
  logic [SEQ_W-1:0] consumed_own;
  logic             watch_open;
  logic             watch_seen;
  logic             watch_closed;
  logic             watch_failed;
  logic             watch_taken;
  logic             watch_done;
  logic [PKT_W-1:0] watch_slot;
  logic [SEQ_W-1:0] watch_first;
  logic [SEQ_W-1:0] watch_reads;

  lyr_formal_watch #(
      .SEQ_W(SEQ_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .armed    (armed),
      .watch    (watch),
      .watch_now(watch_now)
  );

  assign acc_pkt       = acc_first ? opened : opened - 1'b1;
  assign run_pkt       = taken - 1'b1;
  assign consumed_own  = consumed + (reads_drop ? SEQ_W'(drop_count) : '0);
  assign consumed_next = consumed_own + (read_load ? SEQ_W'(1) : '0);
  assign watch_open    = acc_valid && acc_first && opened == watch_now && !watch_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened       <= '0;
      taken        <= '0;
      allocated    <= '0;
      consumed     <= '0;
      freed        <= '0;
      allocating   <= 1'b0;
      watch_seen   <= 1'b0;
      watch_closed <= 1'b0;
      watch_failed <= 1'b0;
      watch_taken  <= 1'b0;
      watch_done   <= 1'b0;
      watch_slot   <= '0;
      watch_first  <= '0;
      watch_reads  <= '0;
    end else begin
      if (acc_valid && acc_first) opened <= opened + 1'b1;
      if (cand_load) taken <= taken + 1'b1;
      if (acc_read) allocated <= allocated + 1'b1;
      allocating <= acc_read;
      consumed   <= consumed_next;
      if (reads_drop) freed <= freed + SEQ_W'(drop_count);
      else if (read_free) freed <= freed + 1'b1;

      if (watch_open) begin
        watch_seen  <= 1'b1;
        watch_slot  <= new_slot;
        watch_first <= allocated;
      end
      if (acc_valid && (watch_open || (watch_seen && !watch_closed && acc_pkt == watch))) begin
        watch_closed <= acc_last;
        if (acc_read) watch_reads <= watch_reads + 1'b1;
      end
      if (fail_valid && watch_seen && !watch_taken && ret_slot == watch_slot) watch_failed <= 1'b1;
      if (cand_load && taken == watch && watch_seen) watch_taken <= 1'b1;
      if (pkt_done && run_pkt == watch && watch_taken) watch_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The watched packet is offered failed exactly when an error hit one of its
  // reads. A skip of the watched packet starts at its first read and covers
  // exactly its read count, a kept packet loads only its own reads, and the
  // packet ends with all of them taken. Every read loaded exists, and a
  // region is free exactly while fewer reads than regions are in use.
  logic drop_skip;
  logic load_watch;
  logic fail_ok;
  logic skip_ok;
  logic load_ok;
  logic whole_ok;
  logic free_ok;

  assign drop_skip = reads_drop && run_pkt == watch && watch_taken && !watch_done;
  assign load_watch = cand_load ? (taken == watch && watch_seen && !watch_taken) :
      (run_pkt == watch && watch_taken && !watch_done);
  assign fail_ok   = !(cand_load && taken == watch && !watch_taken) || (watch_seen && cand_failed == watch_failed);
  assign skip_ok   = !drop_skip || (watch_closed && consumed == watch_first &&
      SEQ_W'(drop_count) == watch_reads);
  assign load_ok   = !read_load || (consumed != SEQ_W'(allocated - SEQ_W'(allocating)) &&
      (!load_watch || (watch_closed && SEQ_W'(consumed - watch_first) < watch_reads)));
  assign whole_ok  = !(pkt_done && run_pkt == watch && watch_taken && !watch_done) ||
      (watch_closed && consumed_own == SEQ_W'(watch_first + watch_reads));
  assign free_ok   = region_free == (SEQ_W'(allocated - freed) != SEQ_W'(REGIONS));

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The induction needs each slot tied to the packet number that its
  // distance from the head names, with the number of its first read and its
  // read count, each waiting region tied to whether its read ends a packet,
  // the streamer's position tied to the packet it holds, and the offered
  // copy tied to its slot.
  logic [SEQ_W-1:0] finished;
  logic [SEQ_W-1:0] slot_first[TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished   <= '0;
      slot_first <= '{default: '0};
    end else begin
      if (pkt_done) finished <= finished + 1'b1;
      if (acc_valid && acc_first) slot_first[new_slot] <= allocated;
    end
  end

  // Both operands stay below the region count wherever the lemmas hold, so
  // one subtraction takes the place of a modulo.
  function automatic logic [SEQ_W-1:0] ring(input logic [REGION_W-1:0] base, input logic [SEQ_W-1:0] step);
    logic [SEQ_W:0] sum;
    sum = (SEQ_W + 1)'(base) + (SEQ_W + 1)'(step);
    if (sum >= (SEQ_W + 1)'(REGIONS)) sum = sum - (SEQ_W + 1)'(REGIONS);
    return SEQ_W'(sum);
  endfunction

  logic [SEQ_W-1:0] in_flight;
  logic [SEQ_W-1:0] waiting;
  logic [PKT_W-1:0] cur_slot;
  logic [PKT_W-1:0] next_slot;
  logic [SEQ_W-1:0] slot_pkt   [TAGS];
  logic [SEQ_W-1:0] slot_end   [TAGS];
  logic [SEQ_W-1:0] slot_next  [TAGS];
  logic [TAGS-1:0]  slot_live;
  logic [SEQ_W-1:0] offset;
  logic [SEQ_W-1:0] read_number;
  logic             ends_packet;
  logic             count_ok;
  logic             slot_ok;
  logic             region_ok;
  logic             stream_ok;
  logic             offer_ok;
  logic             watch_ok;
  logic             track_ok;

  assign in_flight = opened - finished;
  assign waiting   = allocated - consumed;
  assign cur_slot  = PKT_W'(run_pkt);
  assign next_slot = PKT_W'(taken);

  // The slot after each one is named with a modulo, because the proof's reader
  // takes a width cast of the loop index as an index past the array end
  // where the simulator wraps it.
  always_comb begin
    for (int slot = 0; slot < TAGS; slot++) begin
      slot_pkt[slot]  = finished + SEQ_W'(PKT_W'(PKT_W'(slot) - PKT_W'(finished)));
      slot_live[slot] = SEQ_W'(slot_pkt[slot] - finished) < in_flight;
      slot_end[slot]  = slot_first[slot] + SEQ_W'(u_track.pkt_reads[slot]);
      slot_next[slot] = (slot_pkt[slot] == SEQ_W'(opened - 1'b1)) ? allocated : slot_first[(slot+1)%TAGS];
    end

    // counters and pointers
    count_ok = (armed || (opened == '0 && allocated == '0 && !watch_seen)) &&
        int'(in_flight) <= TAGS && SEQ_W'(taken - finished) == SEQ_W'(state != ST_IDLE) &&
        SEQ_W'(taken - finished) <= in_flight &&
        u_track.tail == PKT_W'(opened) && u_track.head == PKT_W'(finished) &&
        u_track.load_ptr == PKT_W'(taken) && u_track.load_next == PKT_W'(taken + 1'b1) &&
        SEQ_W'(u_track.slot_count) == in_flight &&
        (!open || (in_flight != '0 && u_track.open_ptr == PKT_W'(opened - 1'b1) &&
         open_reads == u_track.pkt_reads[u_track.open_ptr] && int'(open_reads) < MAX_READS &&
         open_reads != '0));

    // slots
    slot_ok = 1'b1;
    for (int slot = 0; slot < TAGS; slot++) begin
      slot_ok &= u_track.pkt_valid[slot] == slot_live[slot];
      if (slot_live[slot]) begin
        slot_ok &= u_track.pkt_complete[slot] == !(open && slot_pkt[slot] == SEQ_W'(opened - 1'b1)) &&
            (u_track.pkt_inline[slot] ? (u_track.pkt_reads[slot] == '0 && u_track.pkt_complete[slot]) :
             u_track.pkt_reads[slot] != '0) &&
            u_track.pkt_returned[slot] <= u_track.pkt_reads[slot] &&
            u_track.pkt_qpn[slot] < QPN_W'(QPS) &&
            slot_end[slot] == slot_next[slot] &&
            (SEQ_W'(slot_pkt[slot] - finished) >= SEQ_W'(taken - finished) ||
             u_track.pkt_returned[slot] == u_track.pkt_reads[slot]);
      end
    end

    // regions
    region_ok = int'(u_track.read_ptr) < REGIONS && int'(u_track.alloc_ptr) < REGIONS &&
        SEQ_W'(u_track.alloc_ptr) == ring(u_track.read_ptr, waiting) &&
        u_track.alloc_pending == allocating && waiting >= SEQ_W'(allocating) &&
        SEQ_W'(u_track.used) + SEQ_W'(allocating) == SEQ_W'(allocated - freed) &&
        SEQ_W'(allocated - freed) <= SEQ_W'(REGIONS) && waiting <= SEQ_W'(allocated - freed);
    for (int region = 0; region < REGIONS; region++) begin
      offset = ring(REGION_W'(region), SEQ_W'(REGIONS) - SEQ_W'(u_track.read_ptr));
      read_number = consumed + offset;
      ends_packet = 1'b0;
      for (int slot = 0; slot < TAGS; slot++) begin
        if (slot_live[slot] && !u_track.pkt_inline[slot] && u_track.pkt_complete[slot] &&
            slot_end[slot] == SEQ_W'(read_number + 1'b1)) begin
          ends_packet = 1'b1;
        end
      end
      if (offset < waiting) region_ok &= u_track.region_pkt_last[region] == ends_packet;
    end

    // streamer
    stream_ok = 1'b1;
    case (state)
      ST_IDLE: begin
        stream_ok &= consumed == freed &&
            consumed == ((taken == opened) ? allocated : slot_first[next_slot]);
      end
      ST_RUN: begin
        stream_ok &= u_track.pkt_inline[cur_slot] == cur_inline && u_track.pkt_complete[cur_slot];
        if (cur_inline) begin
          stream_ok &= consumed == freed && consumed == slot_first[cur_slot];
        end else begin
          stream_ok &= SEQ_W'(consumed - freed) == SEQ_W'(1) &&
              consumed != slot_first[cur_slot] &&
              SEQ_W'(consumed - slot_first[cur_slot]) <= SEQ_W'(u_track.pkt_reads[cur_slot]) &&
              cur_last == (consumed == slot_end[cur_slot]);
        end
      end
      default: begin
        stream_ok &= consumed == freed && consumed == slot_first[cur_slot] &&
            u_track.pkt_complete[cur_slot] && (state == ST_DROP || u_track.pkt_inline[cur_slot]);
        if (state == ST_DROP) begin
          stream_ok &= drop_reads == u_track.pkt_reads[cur_slot] &&
              drop_inline == u_track.pkt_inline[cur_slot] && drop_qpn < QPN_W'(QPS);
        end
      end
    endcase

    // offered copy
    offer_ok = u_track.cand_ready == u_track.cand.ready;
    if (u_track.cand.ready) begin
      offer_ok &= taken != opened && u_track.pkt_complete[next_slot] &&
          u_track.pkt_returned[next_slot] == u_track.pkt_reads[next_slot] &&
          u_track.cand.is_inline == u_track.pkt_inline[next_slot] &&
          u_track.cand.failed == u_track.pkt_failed[next_slot] &&
          u_track.cand.poisoned == u_track.pkt_poisoned[next_slot] &&
          u_track.cand.reads == u_track.pkt_reads[next_slot] &&
          u_track.cand.is_rsp == u_track.pkt_is_rsp[next_slot] &&
          u_track.cand.qpn == u_track.pkt_qpn[next_slot];
    end

    // watched packet
    if (!watch_seen) begin
      watch_ok = opened <= watch && taken <= opened && finished <= taken && !watch_closed &&
          !watch_failed && !watch_taken && !watch_done && watch_reads == '0;
    end else if (!watch_done) begin
      watch_ok = watch_slot == PKT_W'(watch) && SEQ_W'(watch - finished) < in_flight &&
          watch_first == slot_first[watch_slot] &&
          watch_reads == SEQ_W'(u_track.pkt_reads[watch_slot]) &&
          watch_closed == u_track.pkt_complete[watch_slot] &&
          watch_failed == u_track.pkt_failed[watch_slot] &&
          watch_taken == (SEQ_W'(watch - finished) < SEQ_W'(taken - finished));
    end else begin
      watch_ok = watch_taken;
    end

    track_ok = count_ok && slot_ok && region_ok && stream_ok && offer_ok && watch_ok;
  end

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (fail_ok);
      assert (skip_ok);
      assert (load_ok);
      assert (whole_ok);
      assert (free_ok);
      assert (count_ok);
      assert (slot_ok);
      assert (region_ok);
      assert (stream_ok);
      assert (offer_ok);
      assert (watch_ok);
    end
  end
`else
  a_drop_fail :
  assert property (@(posedge clk) disable iff (!rst_n) fail_ok)
  else $error("lyr_dma_drop: packet %0d offered with the wrong failed flag", watch);
  a_drop_skip :
  assert property (@(posedge clk) disable iff (!rst_n) skip_ok)
  else $error("lyr_dma_drop: packet %0d skipped %0d reads from read %0d, has %0d from read %0d",
                watch, drop_count, consumed, watch_reads, watch_first);
  a_drop_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_ok)
  else $error("lyr_dma_drop: read %0d loaded outside its packet", consumed);
  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n) whole_ok)
  else $error("lyr_dma_drop: packet %0d ended with its reads not all taken", watch);
  a_drop_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok)
  else $error("lyr_dma_drop: region_free wrong with %0d reads in use", allocated - freed);
  a_drop_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_dma_drop: packet %0d is not where its number puts it", watch);
`endif

endmodule
