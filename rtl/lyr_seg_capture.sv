// =============================================================================
// lyr_seg_capture.sv : context words and head WQE staging
// =============================================================================

module lyr_seg_capture
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic run,
    output logic busy,

    // context words, always accepted
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,
    output logic     ctx_valid,
    output ctx_t     ctx,
    input  logic     ctx_pop,

    // head WQE beats
    input  logic      wqe_valid,
    input  wqe_beat_t wqe,
    output logic      wqe_ready,

    // data beats to the staging RAM
    output logic                   wram_we,
    output logic [SEG_WRAM_AW-1:0] wram_waddr,
    output logic [     DATA_W-1:0] wram_wdata,

    // decoded head WQE, in order for Decide
    output logic                        info_valid,
    output wqe_info_t                   info,
    output logic      [SEG_ENTRY_W-1:0] info_entry,
    input  logic                        info_pop,

    // entries whose beats are all in, freed in order by the walk
    output logic [SEG_ENTRIES-1:0] data_ready,
    input  logic                   entry_free
);

  // ===========================================================================
  // Context words
  // ===========================================================================

  qpc_t ctx_word;
  ctx_t ctx_in;
  logic ctx_in_ready;
  logic unused_qpc;

  assign ctx_word = qpc_t'(qpc_rsp.rdata);

  always_comb begin
    ctx_in                 = '0;
    ctx_in.send            = ctx_word.send;
    ctx_in.pmtu            = ctx_word.pmtu;
    ctx_in.hs.dest_qpn     = ctx_word.dest_qpn;
    ctx_in.hs.pkey         = ctx_word.pkey;
    ctx_in.hs.dst_mac      = ctx_word.dst_mac;
    ctx_in.hs.src_ip       = ctx_word.src_ip;
    ctx_in.hs.dst_ip       = ctx_word.dst_ip;
    ctx_in.hs.udp_sport    = ctx_word.udp_sport;
    ctx_in.hs.tos          = ctx_word.tos;
    ctx_in.hs.ip_csum_part = ctx_word.ip_csum_part;
  end

  assign unused_qpc = ^{qpc_rsp.qpn, ctx_word.rsvd, ctx_word.max_rd, ctx_word.rnr_retry,
                        ctx_word.retry_cnt, ctx_word.timeout, ctx_word.ring_log_size,
                        ctx_word.ring_base, ctx_word.cqn, ctx_word.weight, ctx_word.state};

  // Decide adds on the context word in the cycle it takes it, so the word at the head is held
  // in a skid of its own. A word that finds the FIFO empty goes straight to the skid, which
  // keeps the latency of a plain FIFO. The front end never has more context reads out than the
  // FIFO holds.
  logic [$clog2(SEG_CTX + 1)-1:0] ctx_count_unused;
  logic                           ctx_bypass;
  logic                           ctx_queued_valid;
  ctx_t                           ctx_queued;
  logic                           ctx_head_valid;
  ctx_t                           ctx_head;
  logic                           ctx_head_ready;

  assign ctx_bypass = qpc_rsp_valid && !ctx_queued_valid && ctx_head_ready;

  lyr_fifo #(
      .T    (ctx_t),
      .DEPTH(SEG_CTX)
  ) u_ctx (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qpc_rsp_valid && !ctx_bypass),
      .in_data  (ctx_in),
      .in_ready (ctx_in_ready),
      .out_valid(ctx_queued_valid),
      .out_data (ctx_queued),
      .out_ready(ctx_head_ready),
      .count    (ctx_count_unused)
  );

  assign ctx_head_valid = ctx_queued_valid || ctx_bypass;
  assign ctx_head       = ctx_queued_valid ? ctx_queued : ctx_in;

  lyr_skid #(
      .T(ctx_t)
  ) u_ctx_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_head_valid),
      .in_data  (ctx_head),
      .in_ready (ctx_head_ready),
      .out_valid(ctx_valid),
      .out_data (ctx),
      .out_ready(ctx_pop)
  );

  // ===========================================================================
  // Head WQE decode
  // ===========================================================================

  wqe_hdr_t  head;
  wqe_info_t head_info;

  assign head = wqe_hdr_t'(wqe.data);

  always_comb begin
    head_info = '0;
    unique case (head.opcode)
      WQE_WRITE: head_info.op = 2'(WQE_WRITE);
      WQE_READ:  head_info.op = 2'(WQE_READ);
      default:   head_info.op = 2'(WQE_SEND);
    endcase
    head_info.inline_data = head.flags[WQE_FLAG_INLINE] && (head.opcode != WQE_READ);
    head_info.solicited   = head.flags[WQE_FLAG_SOLICITED];

    if (head.slot_count == 8'd0) head_info.slots = 3'd1;
    else if (head.slot_count > 8'd4) head_info.slots = 3'd4;
    else head_info.slots = head.slot_count[2:0];

    if (head.sge_count == 8'd0) head_info.last_sge = 4'd0;
    else if (head.sge_count > 8'(SGE_MAX)) head_info.last_sge = 4'(SGE_MAX - 1);
    else head_info.last_sge = head.sge_count[3:0] - 4'd1;

    // inline data never runs past the WQE
    if (head_info.inline_data && (head.length > LEN_W'(INLINE_MAX)))
      head_info.length = LEN_W'(INLINE_MAX);
    else head_info.length = head.length;

    head_info.remote_addr = head.remote_addr;
    head_info.rkey        = head.rkey;
    head_info.wqe_idx     = wqe.wqe_idx;
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic      [SEG_ENTRY_W-1:0] cap_ptr;
  logic      [SEG_ENTRY_W-1:0] dec_ptr;
  logic      [SEG_ENTRY_W-1:0] free_ptr;
  logic      [SEG_ENTRIES-1:0] head_valid;
  wqe_info_t                   info_mem   [SEG_ENTRIES];
  logic                        beat_in;
  logic                        head_write;
  logic                        unused_wqe;

  assign wqe_ready = run;
  assign beat_in   = wqe_valid && wqe_ready;
  assign head_write = beat_in && (wqe.beat == '0);

  assign wram_we    = beat_in && (wqe.beat != '0);
  assign wram_waddr = {cap_ptr, wqe.beat};
  assign wram_wdata = wqe.data;

  assign unused_wqe = ^{head.rsvd, head.wr_id};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_ptr    <= '0;
      dec_ptr    <= '0;
      free_ptr   <= '0;
      head_valid <= '0;
      data_ready <= '0;
    end else begin
      if (info_pop) begin
        head_valid[dec_ptr] <= 1'b0;
        dec_ptr             <= dec_ptr + 1'b1;
      end
      if (head_write) head_valid[cap_ptr] <= 1'b1;

      if (entry_free) begin
        data_ready[free_ptr] <= 1'b0;
        free_ptr             <= free_ptr + 1'b1;
      end
      if (beat_in && wqe.last) begin
        data_ready[cap_ptr] <= 1'b1;
        cap_ptr             <= cap_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_write) info_mem[cap_ptr] <= head_info;
  end

  // The entry Decide reads next is copied to a register a cycle ahead, so Decide's adders start
  // from flops. A head written in the same cycle is copied from the beat itself.
  logic      [SEG_ENTRY_W-1:0] dec_next;
  wqe_info_t                   info_next;

  assign dec_next = info_pop ? dec_ptr + 1'b1 : dec_ptr;

  always_ff @(posedge clk) begin
    if (info_pop || head_write)
      info_next <= (head_write && (cap_ptr == dec_next)) ? head_info : info_mem[dec_next];
  end

  assign info_valid = head_valid[dec_ptr];
  assign info       = info_next;
  assign info_entry = dec_ptr;

  assign busy       = ctx_valid || ctx_queued_valid || (head_valid != '0) || (data_ready != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ctx_room :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_rsp_valid |-> ctx_bypass || ctx_in_ready)
  else $error("lyr_seg_capture: context word arrived with no room");
  a_info_pop :
  assert property (@(posedge clk) disable iff (!rst_n) info_pop |-> info_valid)
  else $error("lyr_seg_capture: Decide took a WQE that is not here");
  a_head_once :
  assert property (@(posedge clk) disable iff (!rst_n) head_write |->
      !head_valid[cap_ptr] && !data_ready[cap_ptr])
  else $error("lyr_seg_capture: WQE written over a staged entry");
  a_info_copy :
  assert property (@(posedge clk) disable iff (!rst_n) info_valid |-> info == info_mem[dec_ptr])
  else $error("lyr_seg_capture: head WQE copy out of step with its entry");
  a_free_order :
  assert property (@(posedge clk) disable iff (!rst_n) entry_free |-> data_ready[free_ptr])
  else $error("lyr_seg_capture: entry freed before its beats arrived");
`endif

endmodule
