// =============================================================================
// lyr_dma_issue.sv : read tags, AXI read issue and returns
// =============================================================================

module lyr_dma_issue
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG          = LYR_CFG,
    parameter  type      dma_cmd_t    = lyr_pkg::dma_cmd_t,
    localparam int       TAGS         = CFG.read_tags,
    localparam int       PKT_W        = $clog2(CFG.read_tags),
    localparam int       REGION_W     = $clog2(CFG.rob_regions),
    localparam int       REGION_BEATS = 512 / KEEP_W,
    localparam int       BEAT_W       = $clog2(REGION_BEATS),
    localparam int       LANE_W       = $clog2(KEEP_W),
    localparam int       BANK_ADDR_W  = REGION_W + BEAT_W - 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // commands from the walk
    input  logic     dma_cmd_valid,
    input  dma_cmd_t dma_cmd,
    output logic     dma_cmd_ready,

    // AXI read, IDs 0 to 31
    output logic    ar_valid,
    output axi_ar_t ar,
    input  logic    ar_ready,
    input  logic    r_valid,
    input  axi_r_t  r,
    output logic    r_ready,

    // allocation state from the tracker
    input logic                slot_free,
    input logic                region_free,
    input logic [   PKT_W-1:0] new_slot,
    input logic [   PKT_W-1:0] open_slot,
    input logic [REGION_W-1:0] new_region,

    // accepted command and its beat geometry
    output logic              acc_valid,
    output logic              acc_first,
    output logic              acc_last,
    output logic              acc_inline,
    output logic              acc_empty,
    output logic [LANE_W-1:0] acc_lane,
    output logic [ QPN_W-1:0] acc_qpn,
    output logic [WIDX_W-1:0] acc_wqe_idx,
    output logic              acc_is_rsp,
    output logic [LANE_W-1:0] acc_start,
    output logic [BEAT_W-1:0] acc_last_beat,
    output logic [BEAT_W-1:0] acc_last_chunk,
    output logic [  LANE_W:0] acc_tail,

    // read completions and errors
    output logic             ret_valid,
    output logic [PKT_W-1:0] ret_slot,
    output logic             fail_valid,
    output logic [PKT_W-1:0] fail_slot,

    // reorder buffer write
    output logic                   rob_we,
    output logic                   rob_wbank,
    output logic [BANK_ADDR_W-1:0] rob_waddr,
    output logic [     DATA_W-1:0] rob_wdata
);

  localparam int SIZE_W = 10;
  localparam int AR_DEPTH = 2;

  // ===========================================================================
  // Ports open after reset
  // ===========================================================================

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Command input and read geometry
  // ===========================================================================

  // The geometry of a read is worked out ahead of the input register, so the
  // accept cycle hands settled values to the tag, region and slot tables.
  typedef struct packed {
    dma_cmd_t          cmd;
    logic              empty;
    logic [LANE_W-1:0] start;
    logic [BEAT_W-1:0] last_beat;
    logic [BEAT_W-1:0] last_chunk;
    logic [LANE_W:0]   tail;
  } entry_t;

  logic   [SIZE_W-1:0] size_m1;
  logic   [SIZE_W-1:0] span_end;
  entry_t              in_entry;
  logic                entry_valid;
  entry_t              entry;
  logic                entry_ready;

  // Inline payload is at most 224 bytes, so pay_len fits the read length
  // field. An inline command of no bytes stands for a packet without payload,
  // and its geometry is not used.
  assign size_m1  = (dma_cmd.is_inline ? SIZE_W'(dma_cmd.pay_len) : dma_cmd.len) - 1'b1;
  assign span_end = SIZE_W'(dma_cmd.addr[LANE_W-1:0]) + size_m1;

  always_comb begin
    in_entry.cmd        = dma_cmd;
    in_entry.empty      = dma_cmd.is_inline && dma_cmd.pay_len == '0;
    in_entry.start      = dma_cmd.is_inline ? '0 : dma_cmd.addr[LANE_W-1:0];
    in_entry.last_beat  = BEAT_W'(span_end >> LANE_W);
    in_entry.last_chunk = size_m1[LANE_W+:BEAT_W];
    in_entry.tail       = {1'b0, size_m1[LANE_W-1:0]} + 1'b1;
  end

  lyr_skid #(
      .T(entry_t)
  ) u_cmd_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_cmd_valid),
      .in_data  (in_entry),
      .in_ready (dma_cmd_ready),
      .out_valid(entry_valid),
      .out_data (entry),
      .out_ready(entry_ready)
  );

  assign acc_first      = entry.cmd.first;
  assign acc_last       = entry.cmd.last;
  assign acc_inline     = entry.cmd.is_inline;
  assign acc_empty      = entry.empty;
  assign acc_lane       = entry.cmd.lane;
  assign acc_qpn        = entry.cmd.qpn;
  assign acc_wqe_idx    = entry.cmd.wqe_idx;
  assign acc_is_rsp     = entry.cmd.is_rsp;
  assign acc_start      = entry.start;
  assign acc_last_beat  = entry.last_beat;
  assign acc_last_chunk = entry.last_chunk;
  assign acc_tail       = entry.tail;

  // ===========================================================================
  // Tag pool
  // ===========================================================================

  logic [    TAGS-1:0] tag_free;
  logic                tag_any;
  logic [   TAG_W-1:0] tag_pick;

  logic [REGION_W-1:0] tag_region   [TAGS];
  logic [   PKT_W-1:0] tag_slot     [TAGS];
  logic [  BEAT_W-1:0] tag_beat     [TAGS];
  logic [  BEAT_W-1:0] tag_last_beat[TAGS];

  // lowest free tag
  always_comb begin
    tag_pick = '0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (tag_free[tag]) tag_pick = TAG_W'(tag);
    end
  end

  assign tag_any = |tag_free;

  // ===========================================================================
  // Command accept
  // ===========================================================================

  logic ar_in_ready;
  logic read_take;
  logic [$clog2(AR_DEPTH+1)-1:0] ar_count;

  assign entry_ready = (!entry.cmd.first || slot_free) &&
      (entry.cmd.is_inline || (tag_any && region_free && ar_in_ready));
  assign acc_valid = entry_valid && entry_ready;
  assign read_take = acc_valid && !entry.cmd.is_inline;

  axi_ar_t ar_push;

  always_comb begin
    ar_push      = '0;
    ar_push.id   = AXI_ID_W'(tag_pick);
    ar_push.addr = entry.cmd.addr;
    ar_push.len  = 8'(entry.last_beat);
    ar_push.user = entry.cmd.lkey;
  end

  lyr_fifo #(
      .T    (axi_ar_t),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_take),
      .in_data  (ar_push),
      .in_ready (ar_in_ready),
      .out_valid(ar_valid),
      .out_data (ar),
      .out_ready(ar_ready),
      .count    (ar_count)
  );

  // ===========================================================================
  // Returned beats
  // ===========================================================================

  logic              r1_valid;
  logic [  TAGS-1:0] r1_hit;
  logic [DATA_W-1:0] r1_data;
  logic              r1_err;
  logic              r1_last;

  // every read owns its region before its AR leaves, so no beat is refused
  assign r_ready = run;

  // The tag is kept one-hot and is zero in a cycle without a beat, so each
  // tag counter steps on its own bit and no tag is decoded in stage 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_hit   <= '0;
      r1_err   <= 1'b0;
      r1_last  <= 1'b0;
    end else begin
      r1_valid <= r_valid && r_ready;
      r1_hit   <= '0;
      if (r_valid && r_ready) begin
        r1_hit[r.id[TAG_W-1:0]] <= 1'b1;
        r1_err                  <= r.resp != 2'b00;
        r1_last                 <= r.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) r1_data <= r.data;
  end

  // entry of the beat's tag
  logic [REGION_W-1:0] r1_region;
  logic [  BEAT_W-1:0] r1_beat;
  logic [   PKT_W-1:0] r1_slot;

  always_comb begin
    r1_region = '0;
    r1_beat   = '0;
    r1_slot   = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      r1_region = r1_region | (tag_region[tag] & {REGION_W{r1_hit[tag]}});
      r1_beat   = r1_beat | (tag_beat[tag] & {BEAT_W{r1_hit[tag]}});
      r1_slot   = r1_slot | (tag_slot[tag] & {PKT_W{r1_hit[tag]}});
    end
  end

  assign rob_we     = r1_valid;
  assign rob_wbank  = r1_beat[0];
  assign rob_waddr  = {r1_region, r1_beat[BEAT_W-1:1]};
  assign rob_wdata  = r1_data;

  assign ret_valid  = r1_valid && r1_last;
  assign ret_slot   = r1_slot;
  assign fail_valid = r1_valid && r1_err;
  assign fail_slot  = r1_slot;

  // ===========================================================================
  // Tag table
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free <= '1;
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_region[tag]    <= '0;
        tag_slot[tag]      <= '0;
        tag_beat[tag]      <= '0;
        tag_last_beat[tag] <= '0;
      end
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (r1_hit[tag]) begin
          tag_beat[tag] <= tag_beat[tag] + 1'b1;
          if (r1_last) tag_free[tag] <= 1'b1;
        end
      end

      if (read_take) begin
        tag_free[tag_pick]      <= 1'b0;
        tag_region[tag_pick]    <= new_region;
        tag_slot[tag_pick]      <= entry.cmd.first ? new_slot : open_slot;
        tag_beat[tag_pick]      <= '0;
        tag_last_beat[tag_pick] <= entry.last_beat;
      end
    end
  end

  assign busy = entry_valid || !(&tag_free) || (ar_count != '0) || r1_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd_ready |=> dma_cmd_valid && $stable(
      dma_cmd
  ))
  else $error("lyr_dma_issue: command changed while stalled");

  a_read_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd.is_inline |-> dma_cmd.len != '0 && dma_cmd.len <= 10'd512)
  else $error("lyr_dma_issue: read length out of range");

  // a read stays inside one 512-byte block, so it is at most 16 beats
  a_read_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && !dma_cmd.is_inline |->
      {1'b0, dma_cmd.addr[8:0]} + {1'b0, dma_cmd.len} <= 11'd512)
  else $error("lyr_dma_issue: read crosses a 512-byte boundary");

  logic                 pkt_open;
  logic [PAY_OFS_W-1:0] pkt_sum;
  logic [PAY_OFS_W-1:0] pkt_pay_len;
  logic [PAY_OFS_W-1:0] sum_now;
  logic [PAY_OFS_W-1:0] pay_len_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open    <= 1'b0;
      pkt_sum     <= '0;
      pkt_pay_len <= '0;
    end else if (acc_valid) begin
      pkt_open    <= !entry.cmd.last;
      pkt_sum     <= sum_now;
      pkt_pay_len <= pay_len_now;
    end
  end

  assign sum_now = (entry.cmd.first ? '0 : pkt_sum) + PAY_OFS_W'(entry.cmd.len);
  assign pay_len_now = entry.cmd.first ? entry.cmd.pay_len : pkt_pay_len;

  a_first_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry.cmd.first == !pkt_open)
  else $error("lyr_dma_issue: first flag out of sequence");

  a_read_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry.cmd.last && !entry.cmd.is_inline |-> sum_now == pay_len_now)
  else $error("lyr_dma_issue: read lengths do not add up to the payload length");

  a_inline_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_valid && dma_cmd.is_inline |->
      dma_cmd.first && dma_cmd.last && dma_cmd.pay_len <= 13'd224)
  else $error("lyr_dma_issue: inline command must be a whole packet of 0 to 224 bytes");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ))
  else $error("lyr_dma_issue: AR changed while stalled");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> ar.len < 8'(REGION_BEATS) && ar.id < AXI_ID_W'(TAGS) &&
      9'(ar.addr[11:LANE_W]) + 9'(ar.len) < 9'd128)
  else $error("lyr_dma_issue: AR over 16 beats, off the tag range or across 4 KB");

  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r.id < AXI_ID_W'(TAGS))
  else $error("lyr_dma_issue: read data with an ID outside the read tags");

  logic [BEAT_W-1:0] r1_last_beat;

  always_comb begin
    r1_last_beat = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      r1_last_beat = r1_last_beat | (tag_last_beat[tag] & {BEAT_W{r1_hit[tag]}});
    end
  end

  a_r_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid == (r1_hit != '0) && (r1_hit & (r1_hit - 1'b1)) == '0)
  else $error("lyr_dma_issue: returned beat tag not one-hot with its valid");

  a_r_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid |-> (r1_hit & tag_free) == '0)
  else $error("lyr_dma_issue: read data for an idle tag");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid |-> r1_last == (r1_beat == r1_last_beat))
  else $error("lyr_dma_issue: rlast does not match the burst length");
`endif

endmodule
