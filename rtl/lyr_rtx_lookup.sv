// =============================================================================
// lyr_rtx_lookup.sv : retransmit row stage, row read of a picked record
// =============================================================================

module lyr_rtx_lookup
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      rec_t       = logic,
    parameter  type      row_t       = logic,
    parameter  type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter  type      flush_rec_t = lyr_pkg::flush_rec_t,
    localparam int       NUM_QP      = CFG.num_qp,
    localparam int       PTR_W       = $clog2(CFG.track_entries)
) (
    input logic clk,
    input logic rst_n,

    // pick stage
    input logic                   take_row,
    input logic                   take_append,
    input logic                   take_extend,
    input logic                   take_live,
    input logic                   take_flush,
    input logic                   take_ack,
    input logic                   ack_cancel,
    input rec_t                   pick_rec,
    input issue_rec_t             iss_head,
    input flush_rec_t             flush_rec,
    input logic                   cfg_modify,
    input logic       [PTR_W-1:0] alloc_next,
    input logic                   pop_read,
    input row_t                   row_rdata,

    // record in the row stage
    output logic                   c_valid,
    output rec_t                   c_rec,
    output issue_rec_t             c_iss,
    output flush_rec_t             flush_q,
    output logic       [PTR_W-1:0] alloc_ptr,
    output logic                   alloc_popped,
    output logic                   c_known,
    output logic                   c_entry,
    output logic                   c_extend,
    output logic                   c_write,
    output logic                   c_flush,
    output logic                   c_bound
);

  logic [NUM_QP-1:0] known;

  // the configured bit is looked up here, off the pick path
  assign c_known = known[c_rec.qpn];

  assign c_entry = c_valid && (c_rec.job == JOB_APPEND || c_rec.job == JOB_EXTEND);
  assign c_extend = c_valid && c_rec.job == JOB_EXTEND;
  assign c_write = c_entry || c_valid && (c_rec.job == JOB_LIVE || c_rec.job == JOB_CONFIG);
  assign c_flush = c_valid && c_rec.job == JOB_FLUSH;
  assign c_bound  = c_valid && (c_rec.job == JOB_ACK || c_rec.job == JOB_REC
      || c_rec.job == JOB_FIRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid      <= 1'b0;
      c_rec        <= '0;
      alloc_ptr    <= '0;
      alloc_popped <= 1'b0;
      flush_q      <= '0;
    end else begin
      c_valid <= take_row && !(ack_cancel && take_ack);
      if (take_row) begin
        c_rec        <= pick_rec;
        alloc_ptr    <= alloc_next;
        alloc_popped <= pop_read;
      end
      if (take_flush) flush_q <= flush_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (take_append || take_extend || take_live) c_iss <= iss_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= '0;
    end else if (c_write && c_rec.job == JOB_CONFIG && !cfg_modify) begin
      known[c_rec.qpn] <= 1'b1;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{row_rdata};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_append_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_rec.job == JOB_APPEND && c_known |-> c_iss.first_psn == row_rdata.nxt)
  else
    $error(
        "lyr_rtx_lookup: message of QP %0d starts at PSN %0h, expected %0h",
        c_rec.qpn,
        c_iss.first_psn,
        row_rdata.nxt
    );

  a_extend_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_extend |-> c_known && row_rdata.tail_entry.op == 2'(WQE_READ)
          && row_rdata.tail_entry.wqe_idx == c_iss.wqe_idx && c_iss.first_psn == row_rdata.nxt)
  else $error("lyr_rtx_lookup: Read extension of QP %0d without an open Read", c_rec.qpn);

  a_known_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid && c_rec.job == JOB_APPEND |-> c_known && row_rdata.state != QPS_ERROR)
  else $error("lyr_rtx_lookup: issue record for QP %0d, unconfigured or in error", c_rec.qpn);

  logic row_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_fresh <= 1'b0;
    else row_fresh <= take_row;
  end

  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> row_fresh)
  else $error("lyr_rtx_lookup: QP %0d row used without a read", c_rec.qpn);
`endif

endmodule
