// =============================================================================
// lyr_dma_tags.sv : payload read tag reuse and routing checks
// =============================================================================

module lyr_dma_tags
  import lyr_pkg::*;
#(
    parameter int TAGS  = 4,
    parameter int SEQ_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic             new_valid,
    input logic             new_inline,
    input logic [     10:0] new_pay,
    input logic [      8:0] new_offset,
    input logic [      9:0] new_len,
    input logic             slot_free,
    input logic             region_free,
    input logic [      1:0] new_slot,
    input logic [      1:0] open_slot,
    input logic [      2:0] new_region,
    input logic             ar_ready,
    input logic             r_go,
    input logic [      1:0] r_tag,
    input logic             r_error,
    input logic [SEQ_W-1:0] pick
);

  localparam int REGIONS = 8;
  localparam int PKT_W = $clog2(TAGS);
  localparam int REGION_W = $clog2(REGIONS);
  localparam int BEAT_W = 4;
  localparam int LEFT_W = BEAT_W + 1;
  localparam int BANK_ADDR_W = REGION_W + BEAT_W - 1;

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
  // Command source
  // ===========================================================================

  // Commands follow the walk's rules. The reads of a packet add up to its
  // payload length and each stays inside one 512-byte host block. An inline
  // command is a whole packet of 1 to 224 bytes.
  localparam int PAY_W = 11;

  logic                 dma_cmd_valid;
  dma_cmd_t             dma_cmd;
  logic                 dma_cmd_ready;
  logic                 load;
  logic                 open;
  logic     [PAY_W-1:0] remaining;
  logic                 make_inline;
  logic     [PAY_W-1:0] pay_len;
  logic     [PAY_W-1:0] wanted;
  logic     [PAY_W-1:0] block_left;
  logic     [PAY_W-1:0] read_len;
  logic                 new_legal;

  assign load = !dma_cmd_valid || dma_cmd_ready;
  assign make_inline = new_inline && !open;
  assign pay_len = open ? remaining : new_pay;
  assign wanted = (PAY_W'(new_len) < pay_len) ? PAY_W'(new_len) : pay_len;
  assign block_left = PAY_W'(512) - PAY_W'(new_offset);
  assign read_len = (wanted < block_left) ? wanted : block_left;
  assign new_legal   = new_valid && (make_inline ? (new_pay != '0 && new_pay <= PAY_W'(224)) :
      (pay_len != '0 && read_len != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_cmd_valid <= 1'b0;
      dma_cmd       <= '0;
      open          <= 1'b0;
      remaining     <= '0;
    end else if (load) begin
      dma_cmd_valid <= new_legal;
      dma_cmd       <= '0;
      if (new_legal) begin
        dma_cmd.first     <= !open;
        dma_cmd.last      <= make_inline || read_len == pay_len;
        dma_cmd.is_inline <= make_inline;
        dma_cmd.pay_len   <= PAY_OFS_W'(new_pay);
        dma_cmd.addr      <= 64'(new_offset);
        dma_cmd.len       <= 10'(read_len);
        open              <= !make_inline && read_len != pay_len;
        remaining         <= pay_len - read_len;
      end
    end
  end

  // ===========================================================================
  // Host memory
  // ===========================================================================

  // Beats of different reads interleave freely, and each read returns all its
  // beats in order.
  logic                 ar_valid;
  axi_ar_t              ar;
  logic                 r_valid;
  axi_r_t               r;
  logic                 r_ready;
  logic                 ar_done;
  logic                 r_done;
  logic    [  TAGS-1:0] outstanding;
  logic    [LEFT_W-1:0] left        [TAGS];

  assign ar_done = ar_valid && ar_ready;
  assign r_valid = r_go && outstanding[r_tag];
  assign r_done  = r_valid && r_ready;

  always_comb begin
    r      = '0;
    r.id   = AXI_ID_W'(r_tag);
    r.resp = r_error ? 2'b10 : 2'b00;
    r.last = left[r_tag] == LEFT_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      left        <= '{default: '0};
    end else begin
      if (r_done) begin
        left[r_tag] <= left[r_tag] - 1'b1;
        if (r.last) outstanding[r_tag] <= 1'b0;
      end
      if (ar_done && ar.id < AXI_ID_W'(TAGS)) begin
        outstanding[PKT_W'(ar.id)] <= 1'b1;
        left[PKT_W'(ar.id)]        <= LEFT_W'(ar.len) + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                   busy;
  logic                   acc_valid;
  logic                   acc_first;
  logic                   acc_last;
  logic                   acc_inline;
  logic [            4:0] acc_lane;
  logic [      QPN_W-1:0] acc_qpn;
  logic [     WIDX_W-1:0] acc_wqe_idx;
  logic                   acc_is_rsp;
  logic [            4:0] acc_start;
  logic [     BEAT_W-1:0] acc_last_beat;
  logic [     BEAT_W-1:0] acc_last_chunk;
  logic [            5:0] acc_tail;
  logic                   ret_valid;
  logic [      PKT_W-1:0] ret_slot;
  logic                   fail_valid;
  logic [      PKT_W-1:0] fail_slot;
  logic                   rob_we;
  logic                   rob_wbank;
  logic [BANK_ADDR_W-1:0] rob_waddr;
  logic [     DATA_W-1:0] rob_wdata;

  lyr_dma_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy          (busy),
      .dma_cmd_valid (dma_cmd_valid),
      .dma_cmd       (dma_cmd),
      .dma_cmd_ready (dma_cmd_ready),
      .ar_valid      (ar_valid),
      .ar            (ar),
      .ar_ready      (ar_ready),
      .r_valid       (r_valid),
      .r             (r),
      .r_ready       (r_ready),
      .slot_free     (slot_free),
      .region_free   (region_free),
      .new_slot      (PKT_W'(new_slot)),
      .open_slot     (PKT_W'(open_slot)),
      .new_region    (REGION_W'(new_region)),
      .acc_valid     (acc_valid),
      .acc_first     (acc_first),
      .acc_last      (acc_last),
      .acc_inline    (acc_inline),
      .acc_lane      (acc_lane),
      .acc_qpn       (acc_qpn),
      .acc_wqe_idx   (acc_wqe_idx),
      .acc_is_rsp    (acc_is_rsp),
      .acc_start     (acc_start),
      .acc_last_beat (acc_last_beat),
      .acc_last_chunk(acc_last_chunk),
      .acc_tail      (acc_tail),
      .ret_valid     (ret_valid),
      .ret_slot      (ret_slot),
      .fail_valid    (fail_valid),
      .fail_slot     (fail_slot),
      .rob_we        (rob_we),
      .rob_wbank     (rob_wbank),
      .rob_waddr     (rob_waddr),
      .rob_wdata     (rob_wdata)
  );

  // ===========================================================================
  // Watched read
  // ===========================================================================

  // Reads are numbered as they are accepted and again as their AR leaves. The
  // watched read keeps its region and packet slot from the accept and its tag
  // from the AR, and each of its beats is followed into the reorder buffer.
  logic                read_take;
  logic [   SEQ_W-1:0] taken;
  logic [   SEQ_W-1:0] issued;
  logic                armed;
  logic [   SEQ_W-1:0] watch;
  logic [   SEQ_W-1:0] watch_now;
  logic                watch_taken;
  logic                watch_live;
  logic                watch_done;
  logic [REGION_W-1:0] watch_region;
  logic [   PKT_W-1:0] watch_slot;
  logic [   PKT_W-1:0] watch_tag;
  logic [  BEAT_W-1:0] watch_beat;
  logic                probe_valid;
  logic [  BEAT_W-1:0] probe_beat;
  logic                probe_last;
  logic                probe_error;
  logic                watch_beat_now;

  assign read_take      = acc_valid && !acc_inline;
  assign watch_beat_now = watch_live && r_done && PKT_W'(r_tag) == watch_tag;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken        <= '0;
      issued       <= '0;
      watch_taken  <= 1'b0;
      watch_live   <= 1'b0;
      watch_done   <= 1'b0;
      watch_region <= '0;
      watch_slot   <= '0;
      watch_tag    <= '0;
      watch_beat   <= '0;
      probe_valid  <= 1'b0;
      probe_beat   <= '0;
      probe_last   <= 1'b0;
      probe_error  <= 1'b0;
    end else begin
      if (read_take) taken <= taken + 1'b1;
      if (ar_done) issued <= issued + 1'b1;
      if (read_take && taken == watch_now && !watch_taken) begin
        watch_taken  <= 1'b1;
        watch_region <= REGION_W'(new_region);
        watch_slot   <= acc_first ? PKT_W'(new_slot) : PKT_W'(open_slot);
      end
      if (watch_taken && !watch_live && !watch_done && ar_done && issued == watch) begin
        watch_live <= 1'b1;
        watch_tag  <= PKT_W'(ar.id);
      end
      probe_valid <= watch_beat_now;
      if (watch_beat_now) begin
        probe_beat  <= watch_beat;
        probe_last  <= r.last;
        probe_error <= r_error;
        watch_beat  <= watch_beat + 1'b1;
        if (r.last) begin
          watch_live <= 1'b0;
          watch_done <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A tag is busy from its accept until its last beat has passed the return
  // stage, and it is counted there exactly once.
  logic [PKT_W:0] tags_busy;
  logic [PKT_W:0] reads_open;
  logic           fresh_ok;
  logic           count_ok;
  logic           route_ok;
  logic           queue_ok;

  always_comb begin
    tags_busy = '0;
    reads_open = (PKT_W + 1)'(u_issue.ar_count) + (PKT_W + 1)'(u_issue.r1_valid && u_issue.r1_last);
    for (int tag = 0; tag < TAGS; tag++) begin
      tags_busy += (PKT_W + 1)'(!u_issue.tag_free[tag]);
      reads_open += (PKT_W + 1)'(outstanding[tag]);
    end
  end

  assign fresh_ok = !ar_done || (ar.id < AXI_ID_W'(TAGS) && !outstanding[PKT_W'(ar.id)]);
  assign count_ok = tags_busy == reads_open;
  assign queue_ok = SEQ_W'(taken - issued) <= SEQ_W'(2);
  assign route_ok = !probe_valid ||
      (rob_we && rob_waddr == {watch_region, probe_beat[BEAT_W-1:1]} && rob_wbank == probe_beat[0] &&
       ret_valid == probe_last && fail_valid == probe_error &&
       (!ret_valid || ret_slot == watch_slot) && (!fail_valid || fail_slot == watch_slot));

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The induction needs every tag in exactly one place (free, queued for AR,
  // outstanding, or with its last beat in the return stage), the beat count
  // of each outstanding read tied to the host, and the watched read tied to
  // the AR entry or tag that holds it.
  localparam int AR_DEPTH = 2;

  logic [ TAGS-1:0] queued;
  logic [ TAGS-1:0] closing;
  int               ar_index;
  logic [PKT_W-1:0] watch_queued_tag;
  logic             track_ok;

  always_comb begin
    queued = '0;
    watch_queued_tag = '0;
    track_ok = (armed || (taken == '0 && !watch_taken)) &&
        SEQ_W'(taken - issued) == SEQ_W'(u_issue.ar_count) &&
        int'(u_issue.ar_count) <= AR_DEPTH &&
        int'(u_issue.u_ar_fifo.wr_ptr) ==
        (int'(u_issue.u_ar_fifo.rd_ptr) + int'(u_issue.ar_count)) % AR_DEPTH &&
        u_issue.r1_valid == (u_issue.r1_hit != '0) &&
        (u_issue.r1_hit & (u_issue.r1_hit - 1'b1)) == '0;
    for (int entry = 0; entry < AR_DEPTH; entry++) begin
      ar_index = (int'(u_issue.u_ar_fifo.rd_ptr) + entry) % AR_DEPTH;
      if (entry < int'(u_issue.ar_count)) begin
        track_ok &= u_issue.u_ar_fifo.mem[ar_index].id < AXI_ID_W'(TAGS);
        if (queued[PKT_W'(u_issue.u_ar_fifo.mem[ar_index].id)]) track_ok = 1'b0;
        queued[PKT_W'(u_issue.u_ar_fifo.mem[ar_index].id)] = 1'b1;
        track_ok &= u_issue.u_ar_fifo.mem[ar_index].len ==
            8'(u_issue.tag_last_beat[PKT_W'(u_issue.u_ar_fifo.mem[ar_index].id)]);
        if (SEQ_W'(entry) == SEQ_W'(watch - issued)) begin
          watch_queued_tag = PKT_W'(u_issue.u_ar_fifo.mem[ar_index].id);
        end
      end
    end
    closing = u_issue.r1_last ? u_issue.r1_hit : '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      track_ok &= u_issue.tag_free[tag] == !(queued[tag] || outstanding[tag] || closing[tag]) &&
          int'(queued[tag]) + int'(outstanding[tag]) + int'(closing[tag]) <= 1 &&
          (!queued[tag] || (u_issue.tag_beat[tag] == '0 && !u_issue.r1_hit[tag])) &&
          (!u_issue.r1_hit[tag] || closing[tag] || outstanding[tag]) &&
          (!outstanding[tag] || (left[tag] != '0 &&
           int'(u_issue.tag_beat[tag]) + int'(u_issue.r1_hit[tag]) + int'(left[tag]) ==
           int'(u_issue.tag_last_beat[tag]) + 1));
    end
    track_ok &= (!watch_live || watch_taken) && (!watch_done || watch_taken) &&
        !(watch_live && watch_done) && (!probe_valid || watch_live || watch_done) &&
        (watch_live || watch_done || watch_beat == '0);
    if (!watch_taken) track_ok &= taken <= watch && issued <= taken;
    if (watch_taken && !watch_live && !watch_done) begin
      track_ok &= SEQ_W'(watch - issued) < SEQ_W'(taken - issued) &&
          u_issue.tag_region[watch_queued_tag] == watch_region &&
          u_issue.tag_slot[watch_queued_tag] == watch_slot && !probe_valid;
    end
    if (watch_live) begin
      track_ok &= outstanding[watch_tag] && u_issue.tag_region[watch_tag] == watch_region &&
          u_issue.tag_slot[watch_tag] == watch_slot &&
          int'(u_issue.tag_beat[watch_tag]) + int'(u_issue.r1_hit[watch_tag]) == int'(watch_beat) &&
          probe_valid == u_issue.r1_hit[watch_tag];
    end
    if (probe_valid) begin
      track_ok &= u_issue.r1_hit[watch_tag] && probe_beat == u_issue.tag_beat[watch_tag] &&
          probe_last == u_issue.r1_last && probe_error == u_issue.r1_err &&
          probe_last == watch_done && u_issue.tag_region[watch_tag] == watch_region &&
          u_issue.tag_slot[watch_tag] == watch_slot;
    end
  end

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (fresh_ok);
      assert (count_ok);
      assert (queue_ok);
      assert (route_ok);
      assert (track_ok);
    end
  end
`else
  a_tag_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_ok)
  else $error("lyr_dma_tags: read issued with tag %0d still outstanding", ar.id);
  a_tag_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("lyr_dma_tags: %0d tags busy for %0d open reads", tags_busy, reads_open);
  a_read_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok)
  else $error("lyr_dma_tags: more reads accepted than the AR queue holds");
  a_beat_route :
  assert property (@(posedge clk) disable iff (!rst_n) route_ok)
  else $error("lyr_dma_tags: beat %0d of read %0d went to the wrong place", probe_beat, watch);
  a_tag_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_dma_tags: read %0d is not where its number puts it", watch);
`endif

endmodule
