// =============================================================================
// lyr_dma_streamer.sv : released packets to chunks in payload order
// =============================================================================

module lyr_dma_streamer
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG           = LYR_CFG,
    parameter  type      inline_beat_t = lyr_pkg::inline_beat_t,
    parameter  type      rd_err_t      = lyr_pkg::rd_err_t,
    localparam int       PKT_W         = $clog2(CFG.read_tags),
    localparam int       REGION_W      = $clog2(CFG.rob_regions),
    localparam int       REGION_BEATS  = 512 / KEEP_W,
    localparam int       BEAT_W        = $clog2(REGION_BEATS),
    localparam int       LANE_W        = $clog2(KEEP_W),
    localparam int       BANK_ADDR_W   = REGION_W + BEAT_W - 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // inline payload from the walk
    input  logic         inl_valid,
    input  inline_beat_t inl,
    output logic         inl_ready,

    // next packet
    input  logic              cand_valid,
    input  logic              cand_inline,
    input  logic              cand_empty,
    input  logic [LANE_W-1:0] cand_lane,
    input  logic [ QPN_W-1:0] cand_qpn,
    input  logic [WIDX_W-1:0] cand_wqe_idx,
    input  logic              cand_is_rsp,
    input  logic              cand_failed,
    input  logic              cand_poisoned,
    input  logic [ PKT_W-1:0] cand_reads,
    input  logic [BEAT_W-1:0] cand_last_chunk,
    input  logic [  LANE_W:0] cand_tail,
    output logic              cand_load,
    output logic              pkt_done,
    output logic [  BEAT_W:0] inl_unclaimed,

    // next read
    input  logic [REGION_W-1:0] read_region,
    input  logic [  LANE_W-1:0] read_start,
    input  logic [  BEAT_W-1:0] read_last_beat,
    input  logic [  BEAT_W-1:0] read_last_chunk,
    input  logic [    LANE_W:0] read_tail,
    input  logic                read_pkt_last,
    output logic                read_load,
    output logic                read_free,
    output logic                reads_drop,
    output logic [   PKT_W-1:0] drop_count,
    output logic                poison_valid,
    output logic                poison_halt,
    output logic [   QPN_W-1:0] poison_qpn,

    // reorder buffer read
    output logic [            1:0] rob_re,
    output logic [BANK_ADDR_W-1:0] rob_raddr[2],
    input  logic [     DATA_W-1:0] rob_rdata[2],

    // chunks to the aligner
    output logic              chunk_valid,
    output logic [DATA_W-1:0] chunk_data,
    output logic [LANE_W-1:0] chunk_start,
    output logic [  LANE_W:0] chunk_count,
    output logic              chunk_sop,
    output logic              chunk_eop,
    output logic [LANE_W-1:0] chunk_lane,
    output logic              chunk_drop,
    input  logic              chunk_ready,

    // read errors
    output logic    rd_err_valid,
    output rd_err_t rd_err,
    input  logic    rd_err_ready
);

  localparam int INLINE_DEPTH = 14;
  localparam int INLINE_CNT_W = $clog2(INLINE_DEPTH + 1);
  localparam int CHUNK_DEPTH = 4;
  localparam int CHUNK_CNT_W = $clog2(CHUNK_DEPTH + 1);
  localparam logic [LANE_W:0] BEAT_BYTES = (LANE_W + 1)'(KEEP_W);

  typedef struct packed {
    logic [LANE_W-1:0] start;
    logic [LANE_W:0]   count;
    logic              sop;
    logic              eop;
    logic [LANE_W-1:0] lane;
    logic              drop;
  } chunk_ctrl_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    chunk_ctrl_t       ctrl;
  } chunk_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DROP,
    ST_DISCARD
  } state_e;

  // ===========================================================================
  // Ports open after reset
  // ===========================================================================

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Inline FIFO
  // ===========================================================================

  logic                            inl_in_ready;
  logic                            inl_out_valid;
  inline_beat_t                    inl_out;
  logic                            inl_pop;
  logic         [INLINE_CNT_W-1:0] inl_count;
  logic         [INLINE_CNT_W-1:0] inl_claimed;

  // A push is offered only when it will be taken, so the FIFO never sees a
  // refused push in the cycle of a pop.
  assign inl_ready = run && inl_in_ready;

  lyr_fifo #(
      .T    (inline_beat_t),
      .DEPTH(INLINE_DEPTH)
  ) u_inline_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inl_valid && inl_ready),
      .in_data  (inl),
      .in_ready (inl_in_ready),
      .out_valid(inl_out_valid),
      .out_data (inl_out),
      .out_ready(inl_pop),
      .count    (inl_count)
  );

  // beats of loaded inline packets are claimed, the rest belong to later ones
  assign inl_unclaimed = (BEAT_W + 1)'(inl_count - inl_claimed);

  // ===========================================================================
  // Packet and read state
  // ===========================================================================

  state_e                   state;
  logic                     cur_inline;
  logic                     cur_sop;
  logic   [     LANE_W-1:0] cur_lane;
  logic   [   REGION_W-1:0] cur_region;
  logic   [     LANE_W-1:0] cur_start;
  logic   [     BEAT_W-1:0] cur_last_beat;
  logic   [     BEAT_W-1:0] chunks_left;
  logic   [       LANE_W:0] cur_tail;
  logic                     cur_pkt_last;
  logic   [     BEAT_W-1:0] cur_k;

  logic   [      QPN_W-1:0] drop_qpn;
  logic   [     WIDX_W-1:0] drop_wqe_idx;
  logic                     drop_withheld;
  logic                     drop_report;
  logic                     drop_spread;
  logic                     drop_inline;
  logic   [      PKT_W-1:0] drop_reads;
  logic   [     BEAT_W-1:0] discard_left;

  // ===========================================================================
  // Issue slot
  // ===========================================================================

  logic                     chunk_in_ready;
  logic   [CHUNK_CNT_W-1:0] chunk_fill;
  logic   [CHUNK_CNT_W-1:0] fill_after;
  logic                     fifo_valid;
  logic                     fifo_ready;
  logic                     s1_push;
  logic                     credit;
  logic                     chunk_last;
  logic                     pkt_end;
  logic                     issue;
  logic                     need_next;
  logic   [     BEAT_W-1:0] beat_next;
  logic                     load_now;
  logic                     drop_go;
  logic                     rd_err_free;

  // Room for one more chunk behind the ones in flight, worked out a cycle
  // ahead so that issue starts from a flop.
  assign fill_after = chunk_fill + CHUNK_CNT_W'(s1_push) - CHUNK_CNT_W'(fifo_valid && fifo_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit <= 1'b1;
    else if (issue || drop_go) credit <= fill_after + 1'b1 < CHUNK_CNT_W'(CHUNK_DEPTH);
    else credit <= fill_after < CHUNK_CNT_W'(CHUNK_DEPTH);
  end

  assign issue = (state == ST_RUN) && credit;
  assign beat_next = cur_k + 1'b1;
  assign need_next = !cur_inline && (cur_start != '0) && (cur_k != cur_last_beat);

  // The next packet loads in the cycle the current one issues its last chunk.
  assign load_now = cand_valid && ((state == ST_IDLE) || (issue && pkt_end));
  assign cand_load = load_now;

  assign rd_err_free = !rd_err_valid || rd_err_ready;
  assign drop_go = (state == ST_DROP) && credit && (!drop_report || rd_err_free);

  // ===========================================================================
  // Reorder buffer reads
  // ===========================================================================

  logic [BANK_ADDR_W-1:0] addr_this;
  logic [BANK_ADDR_W-1:0] addr_next;

  assign addr_this = {cur_region, cur_k[BEAT_W-1:1]};
  assign addr_next = {cur_region, beat_next[BEAT_W-1:1]};

  assign rob_re[0] = issue && !cur_inline && (!cur_k[0] || need_next);
  assign rob_re[1] = issue && !cur_inline && (cur_k[0] || need_next);
  assign rob_raddr[0] = cur_k[0] ? addr_next : addr_this;
  assign rob_raddr[1] = cur_k[0] ? addr_this : addr_next;

  // ===========================================================================
  // Packet sequencing
  // ===========================================================================

  assign read_load    = (issue && chunk_last && !cur_pkt_last) ||
      (load_now && !cand_inline && !cand_empty && !cand_failed && !cand_poisoned);
  assign read_free = issue && chunk_last && !cur_inline;
  assign reads_drop = drop_go && !drop_inline;
  assign drop_count = drop_reads;
  assign poison_valid = drop_go && drop_spread;
  assign poison_halt = drop_go && drop_report;
  assign poison_qpn = drop_qpn;
  assign pkt_done     = (issue && pkt_end) || (drop_go && !drop_inline) ||
      ((state == ST_DISCARD) && (discard_left == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      cur_inline    <= 1'b0;
      cur_sop       <= 1'b0;
      cur_lane      <= '0;
      cur_region    <= '0;
      cur_start     <= '0;
      cur_last_beat <= '0;
      chunks_left   <= '0;
      chunk_last    <= 1'b1;
      cur_tail      <= '0;
      cur_pkt_last  <= 1'b0;
      pkt_end       <= 1'b0;
      cur_k         <= '0;
      drop_qpn      <= '0;
      drop_wqe_idx  <= '0;
      drop_withheld <= 1'b0;
      drop_report   <= 1'b0;
      drop_spread   <= 1'b0;
      drop_inline   <= 1'b0;
      drop_reads    <= '0;
      discard_left  <= '0;
    end else begin
      // next chunk, next read of the packet
      if (issue) begin
        cur_sop <= 1'b0;
        if (!chunk_last) begin
          cur_k       <= beat_next;
          chunks_left <= chunks_left - 1'b1;
          chunk_last  <= chunks_left == BEAT_W'(1);
          pkt_end     <= cur_pkt_last && chunks_left == BEAT_W'(1);
        end else if (!cur_pkt_last) begin
          cur_k         <= '0;
          cur_region    <= read_region;
          cur_start     <= read_start;
          cur_last_beat <= read_last_beat;
          chunks_left   <= read_last_chunk;
          chunk_last    <= read_last_chunk == '0;
          cur_tail      <= read_tail;
          cur_pkt_last  <= read_pkt_last;
          pkt_end       <= read_pkt_last && read_last_chunk == '0;
        end else if (!load_now) begin
          state <= ST_IDLE;
        end
      end

      // next packet
      if (load_now) begin
        cur_k    <= '0;
        cur_sop  <= 1'b1;
        cur_lane <= cand_lane;
        // A packet without payload takes the drop step as well, so that it
        // meets the halt of its QP in packet order. Its one empty beat is kept
        // unless the QP is halted.
        if (cand_failed || cand_poisoned || cand_empty) begin
          state         <= ST_DROP;
          drop_qpn      <= cand_qpn;
          drop_wqe_idx  <= cand_wqe_idx;
          drop_withheld <= cand_failed || cand_poisoned;
          drop_report   <= cand_failed && !cand_poisoned && !cand_is_rsp;
          drop_spread   <= cand_failed && !cand_poisoned && !cand_is_rsp;
          drop_inline   <= cand_inline;
          drop_reads    <= cand_reads;
          discard_left  <= cand_last_chunk;
        end else if (cand_inline) begin
          state         <= ST_RUN;
          cur_inline    <= 1'b1;
          cur_start     <= '0;
          cur_last_beat <= cand_last_chunk;
          chunks_left   <= cand_last_chunk;
          chunk_last    <= cand_last_chunk == '0;
          cur_tail      <= cand_tail;
          cur_pkt_last  <= 1'b1;
          pkt_end       <= cand_last_chunk == '0;
        end else begin
          state         <= ST_RUN;
          cur_inline    <= 1'b0;
          cur_region    <= read_region;
          cur_start     <= read_start;
          cur_last_beat <= read_last_beat;
          chunks_left   <= read_last_chunk;
          chunk_last    <= read_last_chunk == '0;
          cur_tail      <= read_tail;
          cur_pkt_last  <= read_pkt_last;
          pkt_end       <= read_pkt_last && read_last_chunk == '0;
        end
      end

      // failed packet, then its inline beats are thrown away
      if (drop_go) state <= drop_inline ? ST_DISCARD : ST_IDLE;
      if (state == ST_DISCARD) begin
        discard_left <= discard_left - 1'b1;
        if (discard_left == '0) state <= ST_IDLE;
      end
    end
  end

  // ===========================================================================
  // Chunk assembly
  // ===========================================================================

  logic                     s1_inline;
  logic                     s1_discard;
  logic        [KEEP_W-1:0] s1_take_next;
  logic                     s1_flip;
  chunk_ctrl_t              s1_ctrl;
  chunk_t                   chunk_push;
  chunk_t                   fifo_chunk;
  chunk_t                   chunk_out;
  logic        [DATA_W-1:0] ram_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_push      <= 1'b0;
      s1_inline    <= 1'b0;
      s1_discard   <= 1'b0;
      s1_take_next <= '0;
      s1_flip      <= 1'b0;
      s1_ctrl      <= '0;
    end else begin
      s1_push    <= issue || drop_go;
      s1_inline  <= issue && cur_inline;
      s1_discard <= state == ST_DISCARD;
      if (issue || drop_go) begin
        // lanes below the read's start come from the following beat
        for (int lane = 0; lane < KEEP_W; lane++) s1_take_next[lane] <= lane < int'(cur_start);
        s1_flip       <= cur_k[0];
        s1_ctrl.start <= cur_start;
        s1_ctrl.count <= drop_go ? '0 : (chunk_last ? cur_tail : BEAT_BYTES);
        s1_ctrl.sop   <= cur_sop || drop_go;
        s1_ctrl.eop   <= pkt_end || drop_go;
        s1_ctrl.lane  <= cur_lane;
        s1_ctrl.drop  <= drop_go && drop_withheld;
      end
    end
  end

  for (genvar lane = 0; lane < KEEP_W; lane++) begin : g_merge
    logic from_bank1;
    assign from_bank1 = s1_take_next[lane] ^ s1_flip;
    assign ram_data[lane*8+:8] = from_bank1 ? rob_rdata[1][lane*8+:8] : rob_rdata[0][lane*8+:8];
  end

  assign inl_pop = s1_inline || s1_discard;

  assign chunk_push.data = s1_inline ? inl_out.data : ram_data;
  assign chunk_push.ctrl = s1_ctrl;

  lyr_fifo #(
      .T    (chunk_t),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_push),
      .in_data  (chunk_push),
      .in_ready (chunk_in_ready),
      .out_valid(fifo_valid),
      .out_data (fifo_chunk),
      .out_ready(fifo_ready),
      .count    (chunk_fill)
  );

  // chunks leave from flops, clear of the FIFO's read multiplexer
  lyr_skid #(
      .T(chunk_t)
  ) u_chunk_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_valid),
      .in_data  (fifo_chunk),
      .in_ready (fifo_ready),
      .out_valid(chunk_valid),
      .out_data (chunk_out),
      .out_ready(chunk_ready)
  );

  assign chunk_data  = chunk_out.data;
  assign chunk_start = chunk_out.ctrl.start;
  assign chunk_count = chunk_out.ctrl.count;
  assign chunk_sop   = chunk_out.ctrl.sop;
  assign chunk_eop   = chunk_out.ctrl.eop;
  assign chunk_lane  = chunk_out.ctrl.lane;
  assign chunk_drop  = chunk_out.ctrl.drop;

  // ===========================================================================
  // Inline claims
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inl_claimed <= '0;
    end else begin
      inl_claimed <= inl_claimed - INLINE_CNT_W'(inl_pop) +
          ((load_now && cand_inline) ? INLINE_CNT_W'(cand_last_chunk) + 1'b1 : '0);
    end
  end

  // ===========================================================================
  // Read error report
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_valid <= 1'b0;
      rd_err       <= '0;
    end else if (drop_go && drop_report) begin
      rd_err_valid   <= 1'b1;
      rd_err.qpn     <= drop_qpn;
      rd_err.wqe_idx <= drop_wqe_idx;
    end else if (rd_err_ready) begin
      rd_err_valid <= 1'b0;
    end
  end

  assign busy = (state != ST_IDLE) || s1_push || s1_discard || fifo_valid || chunk_valid ||
      (inl_count != '0) || rd_err_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_chunk_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_last == (chunks_left == '0) && pkt_end == (chunk_last && cur_pkt_last))
  else $error("lyr_dma_streamer: last chunk flags out of step with the chunk count");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit == ((chunk_fill + CHUNK_CNT_W'(s1_push)) < CHUNK_CNT_W'(CHUNK_DEPTH)))
  else $error("lyr_dma_streamer: chunk credit out of step with the FIFO");

  a_chunk_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_push |-> chunk_in_ready)
  else $error("lyr_dma_streamer: chunk FIFO overrun");

  a_inline_present :
  assert property (@(posedge clk) disable iff (!rst_n) inl_pop |-> inl_out_valid)
  else $error("lyr_dma_streamer: inline beat taken before it arrived");

  a_inline_last :
  assert property (@(posedge clk) disable iff (!rst_n) s1_inline |-> inl_out.last == s1_ctrl.eop)
  else $error("lyr_dma_streamer: inline last flag does not match the payload length");

  a_inline_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_now && cand_inline |-> inl_unclaimed > (BEAT_W + 1)'(cand_last_chunk))
  else $error("lyr_dma_streamer: inline packet loaded before all its beats arrived");

  a_inline_claims :
  assert property (@(posedge clk) disable iff (!rst_n) inl_claimed <= inl_count)
  else $error("lyr_dma_streamer: more inline beats claimed than held");

  a_inl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      inl_valid && !inl_ready |=> inl_valid && $stable(
      inl
  ))
  else $error("lyr_dma_streamer: inline beat changed while stalled");

  a_rd_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_err_valid && !rd_err_ready |=> rd_err_valid && $stable(
      rd_err
  ))
  else $error("lyr_dma_streamer: read error report changed while stalled");

  a_empty_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_now && cand_empty |-> !cand_inline && !cand_failed && cand_reads == '0)
  else $error("lyr_dma_streamer: packet without payload offered with reads or inline beats");

  a_read_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !cur_inline |-> cur_k <= cur_last_beat)
  else $error("lyr_dma_streamer: chunk past the read's last beat");
`endif

endmodule
