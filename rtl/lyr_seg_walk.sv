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
  logic                         w_left_owe;
  logic                         w_left_big;
  logic                         w_rem_owe;
  logic                         rem_big;
  logic                         w_addr_owe;
  logic         [          9:0] w_to_bound;
  logic         [         10:0] w_gap_lb;
  logic         [         10:0] w_gap_rb;
  logic         [         10:0] w_gap_rl;
  logic         [          9:0] w_beat_bound;
  logic         [         10:0] w_beat_gap;
  logic         [          9:0] w_next_bound  [2];
  logic         [         10:0] w_next_gap    [2];
  logic                         w_even;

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

  // The cut of a read compares three 10-bit figures: the bytes to the next 512-byte boundary, the
  // SGE length left and the payload left, the last two saturated at 1,023. Their pairwise
  // differences are kept in registers (w_gap_lb, w_gap_rb, w_gap_rl), so every compare is a sign
  // or a zero of a register and the cut is known early in the cycle. Each read moves the
  // differences by whole multiples of 512 only, so keeping them costs no wide adder.
  logic       is_sgl;
  logic       is_inline;
  logic [9:0] to_boundary;
  logic [9:0] left_sat;
  logic [9:0] rem_sat;
  logic       lb_neg;
  logic       lb_zero;
  logic       rb_neg;
  logic       rb_zero;
  logic       rl_neg;
  logic       rl_zero;
  logic       left_lt_bound;
  logic       left_le_bound;
  logic       rem_lt_bound;
  logic       rem_le_bound;
  logic       rem_lt_left;
  logic       rem_le_left;
  logic       cut_rem;
  logic       cut_left;
  logic [9:0] len;
  logic       empty;
  logic       pkt_end;
  logic       sge_end;
  logic       crossing;

  assign is_sgl = (w_desc.mode == WM_SGL) || (w_desc.mode == WM_CONTIG);
  assign is_inline = w_desc.mode == WM_INLINE;

  assign to_boundary = w_to_bound;
  assign left_sat = w_left_big ? 10'h3FF : w_pos.left[9:0];
  assign rem_sat = rem_big ? 10'h3FF : w_rem[9:0];

  assign lb_neg = w_gap_lb[10];
  assign lb_zero = w_gap_lb == '0;
  assign rb_neg = w_gap_rb[10];
  assign rb_zero = w_gap_rb == '0;
  assign rl_neg = w_gap_rl[10];
  assign rl_zero = w_gap_rl == '0;

  // a saturated figure is 1,023, above every boundary distance
  assign left_lt_bound = !w_left_big && lb_neg;
  assign left_le_bound = !w_left_big && (lb_neg || lb_zero);
  assign rem_lt_bound = !rem_big && rb_neg;
  assign rem_le_bound = !rem_big && (rb_neg || rb_zero);
  assign rem_lt_left = !rem_big && (w_left_big ? (w_rem[9:0] != 10'h3FF) : rl_neg);
  assign rem_le_left   = rem_big ? (w_left_big || (w_pos.left[9:0] == 10'h3FF))
      : (w_left_big || rl_neg || rl_zero);

  // the read ends at the least of the three
  assign cut_rem = rem_lt_left && rem_lt_bound;
  assign cut_left = !cut_rem && left_lt_bound;
  assign len = cut_rem ? rem_sat : (cut_left ? left_sat : to_boundary);

  assign empty = !w_left_big && (w_pos.left[9:0] == '0);
  assign pkt_end = rem_le_left && rem_le_bound;
  assign sge_end = !w_pos.open && left_le_bound && !rem_lt_left;
  assign crossing = !left_lt_bound && !rem_lt_bound;

  // an owed borrow never exceeds the upper bits it is owed by
  assign rem_big = w_rem[PAY_OFS_W-1:10] != (PAY_OFS_W - 10)'(w_rem_owe);

  // ===========================================================================
  // Position after the read
  // ===========================================================================

  logic     [       8:0] addr_low;
  logic     [       8:0] low_to_rem;
  logic     [       8:0] low_to_left;
  logic     [      22:0] addr_mid;
  logic                  mid_carry;
  logic     [      31:0] addr_high;
  logic     [      54:0] addr_up;
  logic     [       9:0] bound_after;
  logic                  left_borrow;
  logic     [       9:0] left_lo;
  logic     [LEN_W-11:0] left_up;
  logic     [LEN_W-11:0] left_up_less;
  logic     [LEN_W-11:0] left_up_after;
  logic                  left_big_after;
  logic     [      10:0] gap_lb_after;
  logic     [      10:0] gap_rb_after;
  logic     [      10:0] gap_rl_after;
  sge_pos_t              pos_after;

  // The low address sum is formed for both cuts, which settle late.
  assign low_to_rem = w_pos.addr[8:0] + w_rem[8:0];
  assign low_to_left = w_pos.addr[8:0] + w_pos.left[8:0];

  // A read that reaches a 512-byte boundary leaves the step of the region number owed in
  // w_addr_owe, and the next read takes it from registers. The boundary flag then moves one flop
  // and not 55. The step is split at bit 32.
  assign addr_low = crossing ? 9'd0 : (cut_rem ? low_to_rem : low_to_left);
  assign addr_mid = w_pos.addr[31:9] + 23'(w_addr_owe);
  assign mid_carry = w_addr_owe && (&w_pos.addr[31:9]);
  assign addr_high = LEN_W'(add_prefix(w_pos.addr[63:32], '0, mid_carry));
  assign addr_up = {addr_high, addr_mid};
  assign bound_after = crossing ? 10'(READ_BYTES) : (cut_rem ? 10'd0 - w_gap_rb[9:0]
      : 10'd0 - w_gap_lb[9:0]);

  // A borrow out of the low 10 bits of the SGE length left is not taken from the upper bits in
  // the read's own cycle. It is kept in w_left_owe and taken in the next read.
  assign left_borrow = cut_rem ? (!rl_neg && !rl_zero) : (!cut_left && lb_neg);
  assign left_lo = cut_rem ? 10'd0 - w_gap_rl[9:0] : (cut_left ? 10'd0 : w_gap_lb[9:0]);
  assign left_up = w_pos.left[LEN_W-1:10] - (LEN_W - 10)'(w_left_owe);
  assign left_up_less = w_pos.left[LEN_W-1:10] - ((LEN_W - 10)'(w_left_owe) + 1'b1);
  assign left_up_after = left_borrow ? left_up_less : left_up;
  assign left_big_after = w_pos.open || ((left_up != '0) && !((left_up == 1) && left_borrow));

  always_comb begin
    pos_after      = w_pos;
    pos_after.addr = {addr_up, addr_low};
    pos_after.left = {left_up, left_lo};
  end

  // The payload left keeps a borrow out of its low 10 bits owed in w_rem_owe, like the SGE
  // length left.
  logic [PAY_OFS_W-11:0] rem_up;
  logic [           9:0] rem_lo;
  logic                  rem_borrow;

  assign rem_up       = w_rem[PAY_OFS_W-1:10] - (PAY_OFS_W - 10)'(w_rem_owe);
  assign rem_lo       = cut_rem ? 10'd0 : (cut_left ? w_gap_rl[9:0] : w_gap_rb[9:0]);
  assign rem_borrow   = !cut_rem && (cut_left ? rl_neg : rb_neg);

  // Differences after the read. The low 10 bits of each figure drop by the length, a borrow
  // adds 1,024 and a boundary reached resets its distance to 512.
  assign gap_lb_after = {w_gap_lb[10:9] + {left_borrow, 1'b0} - {1'b0, crossing}, w_gap_lb[8:0]};
  assign gap_rb_after = {w_gap_rb[10:9] + {rem_borrow, 1'b0} - {1'b0, crossing}, w_gap_rb[8:0]};
  assign gap_rl_after = {w_gap_rl[10] ^ left_borrow ^ rem_borrow, w_gap_rl[9:0]};

  // ===========================================================================
  // Next SGE
  // ===========================================================================

  // The next SGE comes from registers only, so a beat read for it is taken in a cycle of its
  // own before the walk moves on. Its boundary distance and difference are formed as its beat
  // is stored.
  logic            next_avail;
  logic            next_in_beat;
  sge_t            next_sge;
  sge_pos_t        next_pos;
  logic     [ 9:0] next_bound;
  logic     [10:0] next_gap;
  logic     [ 9:0] next_rem;
  logic            next_from_ram;

  function automatic logic [9:0] sge_bound(input logic [8:0] start);
    return 10'(READ_BYTES) - {1'b0, start};
  endfunction

  function automatic logic [10:0] sge_gap(input logic [9:0] length_low, input logic [8:0] start);
    return {1'b0, length_low} - {1'b0, sge_bound(start)};
  endfunction

  assign next_from_ram = (rd_owner == RO_NEXT) && (rd_seq == w_seq);
  // An even index is kept in w_even for the control terms, and the index bit itself drives only
  // the data selects. One net to both would be the walk's critical path.
  assign next_in_beat = w_even;
  assign next_avail = next_in_beat || w_next_valid;
  assign next_sge = sge_t'(!w_pos.index[0] ? w_beat[DATA_W-1:DATA_W/2] : w_next_beat[DATA_W/2-1:0]);
  assign next_bound = !w_pos.index[0] ? w_beat_bound : w_next_bound[0];
  assign next_gap = !w_pos.index[0] ? w_beat_gap : w_next_gap[0];

  always_comb begin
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
  logic       none_request;
  logic       none_done;

  assign sgl_read = w_valid && is_sgl && !empty && cmd_in_ready && done_in_ready;
  assign sgl_skip = w_valid && is_sgl && empty && next_avail;
  assign sgl_advance = sgl_skip || (sgl_read && !pkt_end && sge_end && next_avail);

  // A read that moves the walk on has taken the rest of the SGE, so the payload left after it is
  // already in w_gap_rl. Taking it from there keeps the cut out of the next differences.
  assign next_rem = empty ? w_rem[9:0] : w_gap_rl[9:0];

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

  assign prefetch = w_valid && (w_desc.mode == WM_SGL) && !w_even && !w_pos.open
      && !w_next_valid && !next_from_ram;

  // A request packet without payload still sends one empty command, so that
  // the payload DMA withholds it in packet order once its QP has failed.
  // Request packets are the ones that free a staging entry.
  assign none_request = (w_desc.mode == WM_NONE) && w_desc.frees_entry;
  assign none_done = w_valid && (w_desc.mode == WM_NONE) && done_in_ready
      && (!none_request || cmd_in_ready);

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
    if (is_inline || none_request) begin
      cmd_in.last      = 1'b1;
      cmd_in.is_inline = 1'b1;
      cmd_in.len       = w_desc.pay_len[9:0];
    end else begin
      cmd_in.last = pkt_end;
      cmd_in.addr = {addr_up, w_pos.addr[8:0]};
      cmd_in.len  = len;
      cmd_in.lkey = w_pos.lkey;
    end
  end

  assign cmd_push = sgl_read || inl_cmd || (none_done && none_request);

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
      done_in.left   = {left_up_after, left_lo};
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
          w_rem   <= {rem_up, rem_lo};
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

  // figures beside the position, in the same order of updates
  logic [9:0] load_bound;

  assign load_bound = 10'(READ_BYTES) - {1'b0, st.pos.addr[8:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_left_owe <= 1'b0;
      w_left_big <= 1'b0;
      w_rem_owe  <= 1'b0;
      w_addr_owe <= 1'b0;
      w_to_bound <= 10'(READ_BYTES);
      w_gap_lb   <= '0;
      w_gap_rb   <= '0;
      w_gap_rl   <= '0;
    end else begin
      if (w_load) begin
        w_left_owe <= 1'b0;
        w_left_big <= st.pos.open || (st.pos.left[LEN_W-1:10] != '0);
        w_rem_owe  <= 1'b0;
        w_addr_owe <= 1'b0;
        w_to_bound <= load_bound;
        w_gap_lb   <= {1'b0, st.pos.left[9:0]} - {1'b0, load_bound};
        w_gap_rb   <= {1'b0, st.desc.pay_len[9:0]} - {1'b0, load_bound};
        w_gap_rl   <= {1'b0, st.desc.pay_len[9:0]} - {1'b0, st.pos.left[9:0]};
      end else if (sgl_advance) begin
        w_left_owe <= 1'b0;
        w_left_big <= next_pos.open || (next_pos.left[LEN_W-1:10] != '0);
        w_addr_owe <= 1'b0;
        w_to_bound <= next_bound;
        w_gap_lb   <= next_gap;
        w_gap_rb   <= {1'b0, next_rem} - {1'b0, next_bound};
        w_gap_rl   <= {1'b0, next_rem} - {1'b0, next_sge.length[9:0]};
      end else if (sgl_read) begin
        w_left_owe <= left_borrow;
        w_left_big <= left_big_after;
        w_addr_owe <= crossing;
        w_to_bound <= bound_after;
        w_gap_lb   <= gap_lb_after;
        w_gap_rb   <= gap_rb_after;
        w_gap_rl   <= gap_rl_after;
      end
      if (!w_load && !w_finish && sgl_read) w_rem_owe <= rem_borrow;
    end
  end

  // boundary distance and difference of the SGEs waiting in registers
  sge_t beat_hi;
  sge_t read_lo;
  sge_t read_hi;
  logic unused_sge;

  assign beat_hi    = sge_t'(st.beat[DATA_W-1:DATA_W/2]);
  assign read_lo    = sge_t'(rdata[DATA_W/2-1:0]);
  assign read_hi    = sge_t'(rdata[DATA_W-1:DATA_W/2]);
  assign unused_sge = ^{beat_hi, read_lo, read_hi};

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_beat_bound <= sge_bound(beat_hi.addr[8:0]);
      w_beat_gap   <= sge_gap(beat_hi.length[9:0], beat_hi.addr[8:0]);
    end else if (sgl_advance && !next_in_beat) begin
      w_beat_bound <= w_next_bound[1];
      w_beat_gap   <= w_next_gap[1];
    end
    if (next_from_ram) begin
      w_next_bound[0] <= sge_bound(read_lo.addr[8:0]);
      w_next_gap[0]   <= sge_gap(read_lo.length[9:0], read_lo.addr[8:0]);
      w_next_bound[1] <= sge_bound(read_hi.addr[8:0]);
      w_next_gap[1]   <= sge_gap(read_hi.length[9:0], read_hi.addr[8:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_desc <= st.desc;
      w_pos  <= st.pos;
      w_even <= !st.pos.index[0];
      w_beat <= st.beat;
    end else if (sgl_advance) begin
      w_pos  <= next_pos;
      w_even <= !w_even;
      if (!next_in_beat) w_beat <= w_next_beat;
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
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && is_sgl |->
      (w_left_big == (w_pos.open || (left_up != '0)))
      && (w_rem[PAY_OFS_W-1:10] >= (PAY_OFS_W - 10)'(w_rem_owe))
      && (w_to_bound == 10'(READ_BYTES) - {1'b0, w_pos.addr[8:0]})
      && (w_gap_lb == {1'b0, w_pos.left[9:0]} - {1'b0, w_to_bound})
      && (w_gap_rb == {1'b0, w_rem[9:0]} - {1'b0, w_to_bound})
      && (w_gap_rl == {1'b0, w_rem[9:0]} - {1'b0, w_pos.left[9:0]}))
  else $error("lyr_seg_walk: read figures out of step with the position");
  a_even :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_even == !w_pos.index[0])
  else $error("lyr_seg_walk: index copy out of step");
  a_rem_after :
  assert property (@(posedge clk) disable iff (!rst_n) sgl_read |->
      {rem_up - (PAY_OFS_W - 10)'(rem_borrow), rem_lo}
      == {w_rem[PAY_OFS_W-1:10] - (PAY_OFS_W - 10)'(w_rem_owe), w_rem[9:0]} - PAY_OFS_W'(len)
      && left_lo == w_pos.left[9:0] - len
      && addr_low == w_pos.addr[8:0] + len[8:0]
      && bound_after == 10'(READ_BYTES) - {1'b0, addr_low})
  else $error("lyr_seg_walk: payload left differs from the read length");
  a_cut_flags :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && is_sgl && !empty |->
      (len == ((rem_sat < ((left_sat < to_boundary) ? left_sat : to_boundary)) ? rem_sat
      : ((left_sat < to_boundary) ? left_sat : to_boundary)))
      && (pkt_end == (len == rem_sat)) && (sge_end == (!w_pos.open && (len == left_sat)))
      && (crossing == (({1'b0, w_pos.addr[8:0]} + len) >= 10'(READ_BYTES)))
      && (left_borrow == ({1'b0, w_pos.left[9:0]} < {1'b0, len})))
  else $error("lyr_seg_walk: read end flags differ from the read length");
  a_next_rem :
  assert property (@(posedge clk) disable iff (!rst_n) sgl_advance && sgl_read |->
      next_rem == rem_lo)
  else $error("lyr_seg_walk: payload left differs after the last read of an SGE");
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
  a_none_empty :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && none_request |->
      w_desc.pay_len == '0)
  else $error("lyr_seg_walk: packet without a walk has payload");
  a_inline_size :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && is_inline |->
      w_desc.pay_len <= PAY_OFS_W'(INLINE_MAX))
  else $error("lyr_seg_walk: inline packet over 224 bytes");
`endif

endmodule
