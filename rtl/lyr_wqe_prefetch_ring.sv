// =============================================================================
// lyr_wqe_prefetch_ring.sv : ring table and flush rewrite
// =============================================================================

module lyr_wqe_prefetch_ring
  import lyr_pkg::*;
  import lyr_wqe_prefetch_pkg::*;
#(
    parameter lyr_cfg_t CFG = LYR_CFG
) (
    input logic clk,
    input logic rst_n,

    // read in stage 0
    input logic             read_en,
    input logic [QPN_W-1:0] read_qpn,

    // operation in stages 1 and 2
    input logic        s1_valid,
    input op_e         s1_kind,
    input logic        s2_valid,
    input op_t         s2_op,
    input flush_mode_e flush_mode,

    // stage 2 view of the entry
    output logic [RING_W-1:0] s2_ring,
    output logic              s2_drop,
    output logic [BASE_W-1:0] s2_base,
    output logic [       3:0] s2_log_size,

    // write in stage 3
    input  logic                     write_en,
    input  logic        [ QPN_W-1:0] write_qpn,
    input  logic        [RING_W-1:0] write_ring,
    output logic                     s3_flush,
    output flush_mode_e              s3_flush_mode,
    output logic                     s3_refetch
);

  // ===========================================================================
  // Ring table
  // ===========================================================================

  ring_entry_t              flush_ring;
  logic                     ram_ce;
  logic        [ QPN_W-1:0] ram_addr;
  logic        [RING_W-1:0] ram_wdata;
  logic        [RING_W-1:0] ram_rdata;

  assign ram_ce    = write_en | read_en;
  assign ram_addr  = write_en ? write_qpn : read_qpn;
  assign ram_wdata = s3_flush ? flush_ring : write_ring;

  lyr_ram_1p #(
      .DEPTH(CFG.num_qp),
      .WIDTH(RING_W)
  ) u_ring_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (write_en),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read data
  always_ff @(posedge clk) begin
    if (s1_valid && (s1_kind == OP_DB || s1_kind == OP_FETCH || s1_kind == OP_FLUSH)) begin
      s2_ring <= ram_rdata;
    end
  end

  // ===========================================================================
  // Flush
  // ===========================================================================

  // A flush runs as a ring configuration that keeps the QP's base, size and
  // producer index, so the drop of slots and in-flight fetches is shared.
  ring_entry_t              s2_entry;
  logic                     s2_flush;
  logic        [WIDX_W-1:0] s3_keep_pi;

  assign s2_entry    = s2_ring;
  assign s2_flush    = s2_op.kind == OP_FLUSH;
  assign s2_drop     = s2_op.kind == OP_CFG || s2_flush;
  assign s2_base     = s2_flush ? s2_entry.base : s2_op.base;
  assign s2_log_size = s2_flush ? s2_entry.log_size : s2_op.log_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_flush <= 1'b0;
    else s3_flush <= s2_valid && s2_flush;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_refetch <= s2_entry.pi != s2_op.idx;
      s3_keep_pi <= s2_entry.pi;
    end
  end

  // The flush request is held until its ready, so its mode is still valid here. Stage 3 flags
  // added for recovery load every cycle to keep load off s2_valid, which feeds the pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_flush_mode <= FLUSH_REWIND;
    else s3_flush_mode <= flush_mode;
  end

  // A reset leaves the producer index at the fetch index, so a fetch request still queued in the
  // scheduler finds nothing to fetch.
  always_comb begin
    flush_ring       = write_ring;
    flush_ring.drain = s3_flush_mode == FLUSH_ERROR;
    flush_ring.stop  = s3_flush_mode == FLUSH_RESET;
    if (s3_flush_mode != FLUSH_RESET) flush_ring.pi = s3_keep_pi;
  end

  logic unused_entry;
  assign unused_entry = ^{s2_entry.rsvd, s2_entry.stop, s2_entry.drain, s2_op.fid, s2_op.drain,
      s2_op.qpn};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WIDX_W-1:0] flush_back;
  logic [WIDX_W-1:0] flush_ahead;
  assign flush_back  = s2_entry.pi - s2_op.idx;
  assign flush_ahead = s2_entry.pi - s2_entry.fi;

  a_flush_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_flush && flush_mode != FLUSH_RESET |-> flush_back >= flush_ahead
      && 17'(flush_back) <= (17'(1) << s2_entry.log_size))
  else
    $error(
        "lyr_wqe_prefetch_ring: flush index %h not between the ring start and the fetch index %h (PI %h)",
        s2_op.idx,
        s2_entry.fi,
        s2_entry.pi
    );
  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_en && read_en))
  else $error("lyr_wqe_prefetch_ring: ring read picked in a stage-3 write cycle");
`endif

endmodule
