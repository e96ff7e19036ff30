// =============================================================================
// lyr_dma_regions.sv : reorder region order and reuse checks
// =============================================================================

module lyr_dma_regions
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
    input logic [      1:0] new_mark,
    input logic             ret_go,
    input logic [      1:0] ret_pick,
    input logic             take_go,
    input logic             done_go,
    input logic             load_go,
    input logic             free_go,
    input logic             skip_go,
    input logic [      1:0] skip_pick,
    input logic [SEQ_W-1:0] pick
);

  localparam int PKT_W = $clog2(TAGS);
  localparam int REGION_W = $clog2(REGIONS);
  localparam int BEAT_W = 4;
  localparam int LANE_W = 5;
  localparam int MAX_READS = (1 << PKT_W) - 1;

  localparam lyr_cfg_t CFG = '{
      num_qp: LYR_CFG.num_qp,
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
  // ends at the latest with the read that fills its read count. The region
  // fields of a read all carry its mark.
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
  // Host memory and packet release
  // ===========================================================================

  // A return names a slot with a read issued and not returned. Packets are
  // taken as the tracker offers them and finish a cycle or more later.
  logic             ret_valid;
  logic [PKT_W-1:0] ret_slot;
  logic             cand_valid;
  logic             cand_load;
  logic             pkt_done;
  logic             streaming;

  assign ret_slot  = PKT_W'(ret_pick);
  assign ret_valid = ret_go && u_track.pkt_valid[ret_slot] &&
      u_track.pkt_returned[ret_slot] != u_track.pkt_reads[ret_slot];
  assign cand_load = !streaming && take_go && cand_valid;
  assign pkt_done  = streaming && done_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) streaming <= 1'b0;
    else if (cand_load) streaming <= 1'b1;
    else if (pkt_done) streaming <= 1'b0;
  end

  // ===========================================================================
  // Region reads
  // ===========================================================================

  // The streamer loads the oldest waiting read once its region is counted,
  // holds at most one loaded read, frees it before or as it loads the next,
  // and skips up to all waiting reads at once while it holds none.
  logic                read_load;
  logic                read_free;
  logic                reads_drop;
  logic [   PKT_W-1:0] drop_count;
  logic [   SEQ_W-1:0] allocated;
  logic [   SEQ_W-1:0] counted;
  logic [   SEQ_W-1:0] consumed;
  logic [   SEQ_W-1:0] freed;
  logic                holding;
  logic [   SEQ_W-1:0] waiting;
  logic                allocating;

  assign counted    = allocated - SEQ_W'(allocating);
  assign holding    = consumed != freed;
  assign waiting    = counted - consumed;
  assign read_free  = free_go && holding;
  assign read_load  = load_go && waiting != '0 && (!holding || read_free);
  assign drop_count = PKT_W'(skip_pick);
  assign reads_drop = skip_go && !holding && !load_go && SEQ_W'(drop_count) <= waiting;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                busy;
  logic                cand_inline;
  logic                cand_empty;
  logic [  LANE_W-1:0] cand_lane;
  logic [   QPN_W-1:0] cand_qpn;
  logic [  WIDX_W-1:0] cand_wqe_idx;
  logic                cand_is_rsp;
  logic                cand_failed;
  logic                cand_poisoned;
  logic [   PKT_W-1:0] cand_reads;
  logic [  BEAT_W-1:0] cand_last_chunk;
  logic [    LANE_W:0] cand_tail;
  logic [REGION_W-1:0] read_region;
  logic [  LANE_W-1:0] read_start;
  logic [  BEAT_W-1:0] read_last_beat;
  logic [  BEAT_W-1:0] read_last_chunk;
  logic [    LANE_W:0] read_tail;
  logic                read_pkt_last;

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
      .acc_qpn        ('0),
      .acc_wqe_idx    ('0),
      .acc_is_rsp     (1'b0),
      .acc_start      (LANE_W'(new_mark)),
      .acc_last_beat  (BEAT_W'(new_mark)),
      .acc_last_chunk (BEAT_W'(new_mark)),
      .acc_tail       ((LANE_W + 1)'(new_mark)),
      .ret_valid      (ret_valid),
      .ret_slot       (ret_slot),
      .fail_valid     (1'b0),
      .fail_slot      ('0),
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
      .poison_valid   (1'b0),
      .poison_halt    (1'b0),
      .poison_qpn     ('0),
      .restart_valid  (1'b0),
      .restart_qpn    ('0)
  );

  // ===========================================================================
  // Watched read
  // ===========================================================================

  // Reads are numbered as they take a region, again as the streamer loads or
  // skips them, and again as their region is freed. The watched read keeps
  // its region and mark from the accept.
  logic                armed;
  logic [   SEQ_W-1:0] watch;
  logic [   SEQ_W-1:0] watch_now;
  logic                watch_seen;
  logic                watch_used;
  logic                watch_freed;
  logic [REGION_W-1:0] watch_region;
  logic [         1:0] watch_mark;
  logic                watch_last;
  logic                watch_load;
  logic                watch_skip;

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

  assign watch_load = watch_seen && !watch_used && read_load && consumed == watch;
  assign watch_skip = watch_seen && !watch_used && reads_drop &&
      SEQ_W'(watch - consumed) < SEQ_W'(drop_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated    <= '0;
      allocating   <= 1'b0;
      consumed     <= '0;
      freed        <= '0;
      watch_seen   <= 1'b0;
      watch_used   <= 1'b0;
      watch_freed  <= 1'b0;
      watch_region <= '0;
      watch_mark   <= '0;
      watch_last   <= 1'b0;
    end else begin
      if (acc_read) allocated <= allocated + 1'b1;
      allocating <= acc_read;
      if (read_load) consumed <= consumed + 1'b1;
      else if (reads_drop) consumed <= consumed + SEQ_W'(drop_count);
      if (reads_drop) freed <= freed + SEQ_W'(drop_count);
      else if (read_free) freed <= freed + 1'b1;
      if (acc_read && allocated == watch_now && !watch_seen) begin
        watch_seen   <= 1'b1;
        watch_region <= new_region;
        watch_mark   <= new_mark;
        watch_last   <= acc_last;
      end
      if (watch_load || watch_skip) watch_used <= 1'b1;
      if (watch_skip || (watch_used && read_free && freed == watch)) watch_freed <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A region is never handed out while its read is in use, and one is free
  // exactly while fewer reads than regions are in use. Each read is loaded
  // or skipped once and in order, and a loaded read finds the region it was
  // given with its own fields.
  logic fields_ok;
  logic load_ok;
  logic reuse_ok;
  logic free_ok;
  logic bound_ok;

  assign fields_ok = read_region == watch_region && read_start == LANE_W'(watch_mark) &&
      read_last_beat == BEAT_W'(watch_mark) && read_last_chunk == BEAT_W'(watch_mark) &&
      read_tail == (LANE_W + 1)'(watch_mark) && read_pkt_last == watch_last;
  assign load_ok   = !watch_load || fields_ok;
  assign reuse_ok  = !(acc_read && watch_seen && !watch_freed && new_region == watch_region);
  assign free_ok   = region_free == (SEQ_W'(allocated - freed) != SEQ_W'(REGIONS));
  assign bound_ok  = SEQ_W'(allocated - freed) <= SEQ_W'(REGIONS) &&
      SEQ_W'(consumed - freed) <= SEQ_W'(1) && SEQ_W'(counted - consumed) <= SEQ_W'(REGIONS);

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The induction needs the region count and both pointers tied to the read
  // numbers, and the watched read tied to the region that its distance from
  // the read pointer names.
  logic [SEQ_W-1:0] ahead;
  logic [SEQ_W-1:0] watch_at;
  logic             track_ok;

  function automatic logic [SEQ_W-1:0] ring(input logic [REGION_W-1:0] base, input logic [SEQ_W-1:0] step);
    return SEQ_W'((int'(base) + int'(step)) % REGIONS);
  endfunction

  assign ahead    = watch - consumed;
  assign watch_at = ring(u_track.read_ptr, ahead);

  assign track_ok = (armed || (allocated == '0 && !watch_seen)) &&
      int'(u_track.read_ptr) < REGIONS && int'(u_track.alloc_ptr) < REGIONS &&
      SEQ_W'(u_track.alloc_ptr) == ring(u_track.read_ptr, allocated - consumed) &&
      u_track.alloc_pending == allocating &&
      SEQ_W'(u_track.used) + SEQ_W'(allocating) == SEQ_W'(allocated - freed) &&
      (!watch_freed || watch_used) && (!watch_used || watch_seen) &&
      (watch_seen || (allocated <= watch && consumed <= allocated && freed <= consumed)) &&
      (!watch_seen || watch_used || (ahead < SEQ_W'(allocated - consumed) &&
       SEQ_W'(watch_region) == watch_at &&
       u_track.region_start[watch_region] == LANE_W'(watch_mark) &&
       u_track.region_last_beat[watch_region] == BEAT_W'(watch_mark) &&
       u_track.region_last_chunk[watch_region] == BEAT_W'(watch_mark) &&
       u_track.region_tail[watch_region] == (LANE_W + 1)'(watch_mark) &&
       u_track.region_pkt_last[watch_region] == watch_last)) &&
      (!watch_used || watch_freed ||
       (freed == watch && holding && ring(watch_region, SEQ_W'(1)) == SEQ_W'(u_track.read_ptr)));

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (load_ok);
      assert (reuse_ok);
      assert (free_ok);
      assert (bound_ok);
      assert (track_ok);
    end
  end
`else
  a_region_load :
  assert property (@(posedge clk) disable iff (!rst_n) load_ok)
  else $error("lyr_dma_regions: read %0d loaded from the wrong region", watch);
  a_region_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) reuse_ok)
  else $error("lyr_dma_regions: region %0d given out while read %0d uses it", watch_region, watch);
  a_region_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_ok)
  else $error("lyr_dma_regions: region_free wrong with %0d reads in use", allocated - freed);
  a_region_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("lyr_dma_regions: more reads in use than there are regions");
  a_region_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_dma_regions: read %0d is not where its number puts it", watch);
`endif

endmodule
