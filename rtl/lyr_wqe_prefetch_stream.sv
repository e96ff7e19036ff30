// =============================================================================
// lyr_wqe_prefetch_stream.sv : WQE buffer, head lookup and beat stream
// =============================================================================

module lyr_wqe_prefetch_stream
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG        = LYR_CFG,
    parameter  type      head_req_t = lyr_pkg::head_req_t,
    parameter  type      wqe_beat_t = lyr_pkg::wqe_beat_t,
    localparam int       SLOTS      = CFG.wqe_slots,
    localparam int       SL_W       = $clog2(SLOTS),
    localparam int       POS_W      = $clog2(CFG.qp_slot_cap),
    localparam int       BUF_W      = SL_W + 1,
    localparam int       OUT_DEPTH  = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input  logic      head_req_valid,
    input  head_req_t head_req,
    output logic      head_req_ready,

    output logic      wqe_valid,
    output wqe_beat_t wqe,
    input  logic      wqe_ready,

    // slot state
    input logic [ SLOTS-1:0] slot_live,
    input logic [ SLOTS-1:0] slot_head,
    input logic [ QPN_W-1:0] slot_qpn  [SLOTS],
    input logic [WIDX_W-1:0] slot_idx  [SLOTS],
    input logic [       2:0] slot_cnt  [SLOTS],
    input logic [ SLOTS-1:0] slot_valid,

    // WQE buffer write port, two beats per slot
    input logic              buf_we,
    input logic [ BUF_W-1:0] buf_waddr,
    input logic [DATA_W-1:0] buf_wdata
);

  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // ===========================================================================
  // Head lookup
  // ===========================================================================

  logic [ SLOTS-1:0] req_match;
  logic [ SLOTS-1:0] req_head;
  logic [  SL_W-1:0] req_slot;
  logic [WIDX_W-1:0] req_idx;
  logic [       2:0] req_cnt;
  logic              req_take;

  always_comb begin
    req_slot = '0;
    req_idx  = '0;
    req_cnt  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      req_match[i] = slot_live[i] & (slot_qpn[i] == head_req.qpn);
      req_head[i]  = req_match[i] & slot_head[i];
      if (req_head[i]) begin
        req_slot = req_slot | SL_W'(i);
        req_idx  = req_idx | slot_idx[i];
        req_cnt  = req_cnt | slot_cnt[i];
      end
    end
  end

  logic              look_valid;
  logic [ SLOTS-1:0] look_match;
  logic [  SL_W-1:0] look_slot;
  logic [WIDX_W-1:0] look_idx;
  logic [       2:0] look_cnt;
  logic              look_load;

  assign head_req_ready = ~look_valid | look_load;
  assign req_take       = head_req_valid & head_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else if (req_take) begin
      look_valid <= 1'b1;
    end else if (look_load) begin
      look_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take) begin
      look_match <= req_match;
      look_slot  <= req_slot;
      look_idx   <= req_idx;
      look_cnt   <= (req_cnt == '0) ? 3'd1 : req_cnt;
    end
  end

  // ===========================================================================
  // Beat stream
  // ===========================================================================

  logic                 stream_valid;
  logic [    SLOTS-1:0] stream_match;
  logic [    POS_W-1:0] stream_base;
  logic [          1:0] stream_slot_num;
  logic [          2:0] stream_beat;
  logic [          2:0] stream_end;
  logic [     SL_W-1:0] stream_slot;
  logic [     SL_W-1:0] stream_next;
  logic [   WIDX_W-1:0] stream_idx;
  logic                 issue_ok;
  logic                 issue;
  logic                 read_pending;
  logic [          2:0] read_beat;
  logic                 read_last;
  logic [   WIDX_W-1:0] read_idx;
  logic [OUT_CNT_W-1:0] out_count;

  assign issue_ok  = (OUT_CNT_W'(out_count) + OUT_CNT_W'(read_pending)) < OUT_CNT_W'(OUT_DEPTH);
  assign look_load = issue_ok & ~stream_valid & look_valid;
  assign issue     = issue_ok & (stream_valid | look_valid);

  // next slot of the WQE, found by its ring index while the current one streams
  logic [SLOTS-1:0] next_match;
  logic [POS_W-1:0] next_pos;
  logic [ SL_W-1:0] next_slot;

  // A lookup loads only while nothing streams, so the registered stream flag picks the search
  // rather than the late load.
  always_comb begin
    next_match = stream_valid ? stream_match : look_match;
    next_pos   = stream_valid ? stream_base + POS_W'(stream_slot_num) + POS_W'(1)
                              : look_idx[POS_W-1:0] + POS_W'(1);
    next_slot = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (next_match[i] && slot_idx[i][POS_W-1:0] == next_pos) next_slot = next_slot | SL_W'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid    <= 1'b0;
      stream_slot_num <= '0;
      stream_beat     <= '0;
      read_pending    <= 1'b0;
    end else begin
      read_pending <= issue;
      if (look_load) begin
        stream_valid    <= 1'b1;
        stream_slot_num <= '0;
        stream_beat     <= 3'd1;
      end else if (issue) begin
        stream_beat <= stream_beat + 1'b1;
        if (stream_beat[0]) stream_slot_num <= stream_slot_num + 1'b1;
        if (stream_beat == stream_end) stream_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_load || stream_valid) stream_next <= next_slot;
    if (look_load) begin
      stream_match <= look_match;
      stream_base  <= look_idx[POS_W-1:0];
      stream_end   <= 3'({look_cnt, 1'b0} - 4'd1);
      stream_slot  <= look_slot;
      stream_idx   <= look_idx;
    end else if (issue && stream_beat[0]) begin
      stream_slot <= stream_next;
    end
    if (issue) begin
      read_beat <= look_load ? 3'd0 : stream_beat;
      read_last <= ~look_load & (stream_beat == stream_end);
      read_idx  <= look_load ? look_idx : stream_idx;
    end
  end

  // ===========================================================================
  // WQE buffer
  // ===========================================================================

  logic              buf_re;
  logic [ BUF_W-1:0] buf_raddr;
  logic [DATA_W-1:0] buf_rdata;

  assign buf_re    = issue;
  assign buf_raddr = look_load ? {look_slot, 1'b0} : {stream_slot, stream_beat[0]};

  lyr_ram_1r1w #(
      .DEPTH(2 * SLOTS),
      .WIDTH(DATA_W)
  ) u_wqe_ram (
      .clk  (clk),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we   (buf_we),
      .waddr(buf_waddr),
      .wdata(buf_wdata)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  wqe_beat_t out_in;
  logic      out_in_ready;

  always_comb begin
    out_in         = '0;
    out_in.data    = buf_rdata;
    out_in.beat    = read_beat;
    out_in.last    = read_last;
    out_in.wqe_idx = read_idx;
  end

  lyr_fifo #(
      .T    (wqe_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_data  (out_in),
      .in_ready (out_in_ready),
      .out_valid(wqe_valid),
      .out_data (wqe),
      .out_ready(wqe_ready),
      .count    (out_count)
  );

  assign active = look_valid | stream_valid | read_pending | wqe_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SLOTS-1:0] req_valid_run;

  always_comb begin
    req_valid_run = '0;
    for (int i = 0; i < SLOTS; i++) begin
      req_valid_run[i] = req_match[i] & slot_valid[i]
          & (POS_W'(slot_idx[i][POS_W-1:0] - req_idx[POS_W-1:0]) < POS_W'(req_cnt));
    end
  end

  a_head_found :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> $onehot(req_head))
  else $error("lyr_wqe_prefetch_stream: head request for a QP without a head slot");
  a_head_complete :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> $countones(
      req_valid_run
  ) == int'(req_cnt))
  else $error("lyr_wqe_prefetch_stream: head request for an incomplete WQE");
  a_out_space :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_in_ready)
  else $error("lyr_wqe_prefetch_stream: output queue overflow");
  a_wqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wqe_valid && !wqe_ready |=> wqe_valid && $stable(
      wqe
  ))
  else $error("lyr_wqe_prefetch_stream: beat changed under backpressure");
`endif

endmodule
