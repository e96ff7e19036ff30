// =============================================================================
// lyr_rtx_lookup.sv : retransmit read and row stages of a picked record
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

    // record in the read stage, while the table reads its row
    output logic             a_valid,
    output logic [QPN_W-1:0] a_qpn,
    output logic             a_entry,
    output logic             a_bound,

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

  logic       [NUM_QP-1:0] known;
  rec_t                    a_rec;
  issue_rec_t              a_iss;
  flush_rec_t              a_flush;
  logic       [ PTR_W-1:0] a_alloc_ptr;
  logic                    a_popped;
  logic                    a_nak;

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // The table and link reads of the pick wait here a cycle in the registers
  // of the RAM wrappers, so that no pick decision reaches a macro pin.
  // The PSN steps of the record are taken here, off the pick path. A NAK and
  // a recovery job acknowledge up to the PSN before their own.
  assign a_nak = a_rec.job == JOB_REC || a_rec.check_nak;
  assign a_qpn = a_rec.qpn;
  assign a_entry = a_valid && (a_rec.job == JOB_APPEND || a_rec.job == JOB_EXTEND);
  assign a_bound = a_valid && (a_rec.job == JOB_ACK || a_rec.job == JOB_REC
      || a_rec.job == JOB_FIRE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid     <= 1'b0;
      a_rec       <= '0;
      a_alloc_ptr <= '0;
      a_popped    <= 1'b0;
      a_flush     <= '0;
    end else begin
      a_valid <= take_row && !(ack_cancel && take_ack);
      if (take_row) begin
        a_rec       <= pick_rec;
        a_alloc_ptr <= alloc_next;
        a_popped    <= pop_read;
      end
      if (take_flush) a_flush <= flush_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (take_append || take_extend || take_live) a_iss <= iss_head;
  end

  // ===========================================================================
  // Row stage
  // ===========================================================================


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
      c_valid <= a_valid && !(ack_cancel && a_rec.job == JOB_ACK);
      if (a_valid) begin
        c_rec          <= a_rec;
        c_rec.psn_plus <= a_rec.psn_plus + PSN_W'(!a_nak);
        c_rec.walk_psn <= a_rec.walk_psn - PSN_W'(a_nak);
        alloc_ptr      <= a_alloc_ptr;
        alloc_popped   <= a_popped;
        flush_q        <= a_flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) c_iss <= a_iss;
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

  logic [1:0] row_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_fresh <= '0;
    else row_fresh <= {row_fresh[0], take_row};
  end

  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid |-> row_fresh[1])
  else $error("lyr_rtx_lookup: QP %0d row used without a read", c_rec.qpn);
`endif

endmodule
