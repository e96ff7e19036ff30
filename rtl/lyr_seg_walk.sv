// =============================================================================
// lyr_seg_walk.sv : host reads and inline beats of each packet
// =============================================================================

module lyr_seg_walk
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // start records
    input  logic        st_valid,
    input  walk_start_t st,
    output logic        st_ready,

    // staging RAM read port, ahead of the prep stage
    output logic                   re,
    output logic [SEG_WRAM_AW-1:0] raddr,
    input  logic [     DATA_W-1:0] rdata,

    // payload DMA
    output logic         dma_cmd_valid,
    output dma_cmd_t     dma_cmd,
    input  logic         dma_cmd_ready,
    output logic         inl_valid,
    output inline_beat_t inl,
    input  logic         inl_ready,

    // finished packets
    output logic       done_valid,
    output walk_done_t done,
    input  logic       done_ready,
    output logic       entry_free
);

  localparam int INL_CNT_W = $clog2(SEG_INL_DEPTH + 1);

  typedef enum logic [1:0] {
    RO_NONE,
    RO_NEXT,
    RO_INLINE
  } read_owner_e;

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic                         w_valid;
  walk_desc_t                   w_desc;
  sge_pos_t                     w_pos;
  logic         [   DATA_W-1:0] w_beat;
  logic         [   DATA_W-1:0] w_next_beat;
  logic                         w_next_valid;
  logic         [PAY_OFS_W-1:0] w_rem;
  logic         [          7:0] w_reads;
  logic                         w_first;
  logic                         w_cmd_sent;
  logic         [          3:0] w_inl_beat;
  logic                         w_seq;

  read_owner_e                  rd_owner;
  logic                         rd_seq;
  logic                         rd_last;
  logic         [INL_CNT_W-1:0] inl_used;

  logic                         cmd_in_ready;
  logic                         inl_in_ready;
  logic                         done_in_ready;
  logic                         cmd_push;
  dma_cmd_t                     cmd_in;
  logic                         inl_push;
  inline_beat_t                 inl_in;
  logic                         done_push;
  walk_done_t                   done_in;

  logic                         w_finish;
  logic                         w_load;
  logic                         unused_desc;

  assign unused_desc = ^{w_desc.sge_idx, w_desc.sge_ofs, w_desc.addr, w_desc.lkey};

  // ===========================================================================
  // Read length
  // ===========================================================================

  logic       is_sgl;
  logic       is_inline;
  logic [9:0] to_boundary;
  logic [9:0] left_sat;
  logic [9:0] rem_sat;
  logic [9:0] len;
  logic       empty;
  logic       pkt_end;
  logic       sge_end;

  assign is_sgl      = (w_desc.mode == WM_SGL) || (w_desc.mode == WM_CONTIG);
  assign is_inline   = w_desc.mode == WM_INLINE;

  // Saturate to 10 bits first, so the cut is three short compares and not a 32-bit one.
  assign to_boundary = 10'(READ_BYTES) - {1'b0, w_pos.addr[8:0]};
  assign left_sat    = (w_pos.open || (w_pos.left[LEN_W-1:10] != '0)) ? 10'h3FF : w_pos.left[9:0];
  assign rem_sat     = (w_rem[PAY_OFS_W-1:10] != '0) ? 10'h3FF : w_rem[9:0];

  always_comb begin
    len = to_boundary;
    if (left_sat < len) len = left_sat;
    if (rem_sat < len) len = rem_sat;
  end

  assign empty   = !w_pos.open && (w_pos.left == '0);
  assign pkt_end = len == rem_sat;
  assign sge_end = !w_pos.open && (len == left_sat);

  // ===========================================================================
  // Position after the read
  // ===========================================================================

  logic     [       9:0] addr_sum;
  logic     [      54:0] addr_up;
  logic     [      10:0] left_lo;
  logic     [LEN_W-11:0] left_hi;
  sge_pos_t              pos_after;

  assign addr_sum = {1'b0, w_pos.addr[8:0]} + len;
  assign addr_up  = w_pos.addr[63:9] + 1'b1;
  assign left_lo  = {1'b0, w_pos.left[9:0]} - {1'b0, len};
  assign left_hi  = w_pos.left[LEN_W-1:10] - 1'b1;

  always_comb begin
    pos_after      = w_pos;
    pos_after.addr = {addr_sum[9] ? addr_up : w_pos.addr[63:9], addr_sum[8:0]};
    pos_after.left = {left_lo[10] ? left_hi : w_pos.left[LEN_W-1:10], left_lo[9:0]};
  end

  // ===========================================================================
  // Next SGE
  // ===========================================================================

  logic                  next_avail;
  logic                  next_in_beat;
  logic     [DATA_W-1:0] next_beat;
  sge_t                  next_sge;
  sge_pos_t              next_pos;
  logic                  next_from_ram;

  assign next_from_ram = (rd_owner == RO_NEXT) && (rd_seq == w_seq);

  always_comb begin
    next_in_beat = !w_pos.index[0];
    next_beat    = w_beat;
    next_avail   = 1'b1;
    if (!next_in_beat) begin
      if (w_next_valid) next_beat = w_next_beat;
      else if (next_from_ram) next_beat = rdata;
      else next_avail = 1'b0;
    end
    next_sge        = sge_t'(next_in_beat ? w_beat[DATA_W-1:DATA_W/2] : next_beat[DATA_W/2-1:0]);

    next_pos        = '0;
    next_pos.addr   = next_sge.addr;
    next_pos.left   = next_sge.length;
    next_pos.length = next_sge.length;
    next_pos.lkey   = next_sge.lkey;
    next_pos.index  = w_pos.index + 1'b1;
    next_pos.open   = (w_pos.index + 1'b1) >= w_desc.last_sge;
  end

  // ===========================================================================
  // Actions
  // ===========================================================================

  logic       sgl_read;
  logic       sgl_skip;
  logic       sgl_advance;
  logic [2:0] inl_beats;
  logic       inl_cmd;
  logic       inl_step;
  logic       inl_from_beat;
  logic       inl_read;
  logic       inl_rd_push;
  logic       inl_all;
  logic       prefetch;
  logic       none_done;

  assign sgl_read = w_valid && is_sgl && !empty && cmd_in_ready && done_in_ready;
  assign sgl_skip = w_valid && is_sgl && empty && next_avail;
  assign sgl_advance = sgl_skip || (sgl_read && !pkt_end && sge_end && next_avail);

  assign inl_beats = 3'((w_desc.pay_len + 13'd31) >> 5);
  assign inl_cmd = w_valid && is_inline && !w_cmd_sent && cmd_in_ready;
  assign inl_rd_push = rd_owner == RO_INLINE;
  assign inl_step      = w_valid && is_inline && (w_inl_beat <= {1'b0, inl_beats})
      && (inl_used != INL_CNT_W'(SEG_INL_DEPTH)) && !((w_inl_beat == 4'd1) && inl_rd_push);
  assign inl_from_beat = inl_step && (w_inl_beat == 4'd1);
  assign inl_read = inl_step && (w_inl_beat != 4'd1);
  // The inline counters keep their values once the packet has left, so the finish is gated by
  // w_valid. Otherwise a packet held back by a full done queue would finish again when idle.
  assign inl_all       = w_valid && is_inline && (w_cmd_sent || inl_cmd)
      && ((w_inl_beat > {1'b0, inl_beats}) || (inl_step && (w_inl_beat == {1'b0, inl_beats})));

  assign prefetch = w_valid && (w_desc.mode == WM_SGL) && w_pos.index[0] && !w_pos.open
      && !w_next_valid && !next_from_ram;

  assign none_done = w_valid && (w_desc.mode == WM_NONE) && done_in_ready;

  assign w_finish = none_done || (sgl_read && pkt_end) || (inl_all && done_in_ready);
  assign w_load = st_valid && (!w_valid || w_finish);
  assign st_ready = w_load;

  // ===========================================================================
  // RAM reads
  // ===========================================================================

  always_comb begin
    re    = 1'b0;
    raddr = '0;
    if (inl_read) begin
      re    = 1'b1;
      raddr = {w_desc.entry, w_inl_beat[SEG_BEAT_W-1:0]};
    end else if (prefetch) begin
      re    = 1'b1;
      raddr = {w_desc.entry, SEG_BEAT_W'(w_pos.index[3:1]) + SEG_BEAT_W'(2)};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    cmd_in         = '0;
    cmd_in.first   = w_first;
    cmd_in.lane    = w_desc.lane;
    cmd_in.pay_len = w_desc.pay_len;
    cmd_in.qpn     = w_desc.qpn;
    cmd_in.wqe_idx = w_desc.wqe_idx;
    cmd_in.is_rsp  = w_desc.is_rsp;
    if (is_inline) begin
      cmd_in.last      = 1'b1;
      cmd_in.is_inline = 1'b1;
      cmd_in.len       = w_desc.pay_len[9:0];
    end else begin
      cmd_in.last = pkt_end;
      cmd_in.addr = w_pos.addr;
      cmd_in.len  = len;
      cmd_in.lkey = w_pos.lkey;
    end
  end

  assign cmd_push = sgl_read || inl_cmd;

  always_comb begin
    inl_in = '0;
    if (inl_rd_push) begin
      inl_in.data = rdata;
      inl_in.last = rd_last;
    end else begin
      inl_in.data = w_beat;
      inl_in.last = inl_beats == 3'd1;
    end
  end

  assign inl_push = inl_rd_push || inl_from_beat;

  always_comb begin
    done_in = '0;
    if (is_sgl) begin
      done_in.reads  = (w_reads == 8'hFF) ? 8'hFF : w_reads + 1'b1;
      done_in.index  = w_pos.index;
      done_in.left   = pos_after.left;
      done_in.length = w_pos.length;
      done_in.open   = w_pos.open;
    end else if (is_inline) begin
      done_in.reads = 8'd1;
    end
  end

  assign done_push  = w_finish;
  assign entry_free = w_finish && w_desc.frees_entry;

  logic [1:0] cmd_count_unused;

  lyr_fifo #(
      .T    (dma_cmd_t),
      .DEPTH(2)
  ) u_cmd_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_data  (cmd_in),
      .in_ready (cmd_in_ready),
      .out_valid(dma_cmd_valid),
      .out_data (dma_cmd),
      .out_ready(dma_cmd_ready),
      .count    (cmd_count_unused)
  );

  logic [$clog2(SEG_INL_DEPTH + 1)-1:0] inl_count_unused;

  lyr_fifo #(
      .T    (inline_beat_t),
      .DEPTH(SEG_INL_DEPTH)
  ) u_inl_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inl_push),
      .in_data  (inl_in),
      .in_ready (inl_in_ready),
      .out_valid(inl_valid),
      .out_data (inl),
      .out_ready(inl_ready),
      .count    (inl_count_unused)
  );

  logic [1:0] done_count_unused;

  lyr_fifo #(
      .T    (walk_done_t),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_data  (done_in),
      .in_ready (done_in_ready),
      .out_valid(done_valid),
      .out_data (done),
      .out_ready(done_ready),
      .count    (done_count_unused)
  );

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid      <= 1'b0;
      w_next_valid <= 1'b0;
      w_rem        <= '0;
      w_reads      <= '0;
      w_first      <= 1'b0;
      w_cmd_sent   <= 1'b0;
      w_inl_beat   <= '0;
      w_seq        <= 1'b0;
      rd_owner     <= RO_NONE;
      rd_seq       <= 1'b0;
      rd_last      <= 1'b0;
      inl_used     <= '0;
    end else begin
      rd_owner <= inl_read ? RO_INLINE : (prefetch ? RO_NEXT : RO_NONE);
      rd_seq   <= w_seq;
      rd_last  <= w_inl_beat == {1'b0, inl_beats};

      inl_used <= inl_used + INL_CNT_W'(inl_step) - INL_CNT_W'(inl_valid && inl_ready);

      if (w_load) begin
        w_valid      <= 1'b1;
        w_next_valid <= 1'b0;
        w_rem        <= st.desc.pay_len;
        w_reads      <= '0;
        w_first      <= 1'b1;
        w_cmd_sent   <= 1'b0;
        w_inl_beat   <= 4'd1;
        w_seq        <= !w_seq;
      end else if (w_finish) begin
        w_valid <= 1'b0;
      end else begin
        if (sgl_read) begin
          w_rem   <= w_rem - PAY_OFS_W'(len);
          w_reads <= (w_reads == 8'hFF) ? 8'hFF : w_reads + 1'b1;
          w_first <= 1'b0;
        end
        if (inl_cmd) w_cmd_sent <= 1'b1;
        if (inl_step) w_inl_beat <= w_inl_beat + 1'b1;

        // the second SGE of a beat prefetches the next beat
        if (sgl_advance && !next_in_beat) w_next_valid <= 1'b0;
        else if (next_from_ram && w_valid) w_next_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_desc <= st.desc;
      w_pos  <= st.pos;
      w_beat <= st.beat;
    end else if (sgl_advance) begin
      w_pos <= next_pos;
      if (!next_in_beat) w_beat <= next_beat;
    end else if (sgl_read) begin
      w_pos <= pos_after;
    end
    if (next_from_ram) w_next_beat <= rdata;
  end

  assign busy = w_valid || (inl_used != '0) || dma_cmd_valid || done_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_size :
  assert property (@(posedge clk) disable iff (!rst_n) sgl_read |->
      (len != '0) && (len <= 10'(READ_BYTES)))
  else $error("lyr_seg_walk: read of %0d bytes", len);
  a_read_region :
  assert property (@(posedge clk) disable iff (!rst_n) sgl_read |->
      ({1'b0, w_pos.addr[8:0]} + len) <= 10'(READ_BYTES))
  else $error("lyr_seg_walk: read crosses a 512-byte boundary");
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_in_ready)
  else $error("lyr_seg_walk: DMA command pushed with no room");
  a_inl_room :
  assert property (@(posedge clk) disable iff (!rst_n) inl_push |-> inl_in_ready)
  else $error("lyr_seg_walk: inline beat pushed with no room");
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_in_ready)
  else $error("lyr_seg_walk: finished packet with no room");
  a_inl_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inl_used <= INL_CNT_W'(SEG_INL_DEPTH))
  else $error("lyr_seg_walk: inline beats over budget");
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(inl_rd_push && inl_from_beat))
  else $error("lyr_seg_walk: two inline beats in one cycle");
  a_inline_size :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && is_inline |->
      w_desc.pay_len <= PAY_OFS_W'(INLINE_MAX))
  else $error("lyr_seg_walk: inline packet over 224 bytes");
`endif

endmodule
