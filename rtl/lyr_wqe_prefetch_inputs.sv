// =============================================================================
// lyr_wqe_prefetch_inputs.sv : WQE prefetch input registers
// =============================================================================

module lyr_wqe_prefetch_inputs
  import lyr_pkg::*;
#(
    parameter type doorbell_t  = lyr_pkg::doorbell_t,
    parameter type ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type head_req_t  = lyr_pkg::head_req_t,
    parameter type release_t   = lyr_pkg::release_t,
    parameter type wqe_flush_t = lyr_pkg::wqe_flush_t
) (
    input logic clk,
    input logic rst_n,

    // doorbells
    input  logic      db_valid,
    input  doorbell_t db,
    output logic      db_ready,
    output logic      in_db_valid,
    output doorbell_t in_db,
    input  logic      in_db_ready,

    // ring configuration, acknowledged once applied
    input  logic      ring_cfg_valid,
    input  ring_cfg_t ring_cfg,
    output logic      ring_cfg_ready,
    output logic      in_cfg_valid,
    output ring_cfg_t in_cfg,
    output logic      cfg_busy,
    input  logic      cfg_taken,
    input  logic      cfg_done,

    // slot flush, acknowledged once applied
    input  logic       flush_valid,
    input  wqe_flush_t flush,
    output logic       flush_ready,
    output logic       in_flush_valid,
    output wqe_flush_t in_flush,
    output logic       flush_busy,
    input  logic       flush_taken,
    input  logic       flush_done,

    // fetch requests
    input  logic       fetch_req_valid,
    input  fetch_req_t fetch_req,
    output logic       fetch_req_ready,
    output logic       in_fetch_valid,
    output fetch_req_t in_fetch,
    input  logic       in_fetch_ready,

    // releases, from the segmenter and after flush records
    input  logic                 release_valid,
    input  release_t             rel,
    output logic                 release_ready,
    input  logic                 drain_rel_valid,
    input  logic     [QPN_W-1:0] drain_rel_qpn,
    output logic                 drain_rel_ready,
    output logic                 in_rel_valid,
    output release_t             in_rel,
    output logic                 in_rel_drain,
    input  logic                 in_rel_ready,

    // head requests
    input  logic      head_req_valid,
    input  head_req_t head_req,
    output logic      head_req_ready,
    output logic      in_head_valid,
    output head_req_t in_head,
    input  logic      in_head_ready,

    // AXI read data
    input  logic   r_valid,
    input  axi_r_t r,
    output logic   r_ready,
    output logic   in_r_valid,
    output axi_r_t in_r
);

  typedef struct packed {
    logic     drain;
    release_t rel;
  } rel_in_t;

  // ===========================================================================
  // Run enable
  // ===========================================================================

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run <= 1'b0;
    else run <= 1'b1;
  end

  // ===========================================================================
  // Doorbells
  // ===========================================================================

  lyr_skid #(
      .T(doorbell_t)
  ) u_db_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_valid),
      .in_data  (db),
      .in_ready (db_ready),
      .out_valid(in_db_valid),
      .out_data (in_db),
      .out_ready(in_db_ready)
  );

  // ===========================================================================
  // Ring configuration and flush
  // ===========================================================================

  // A ring configuration is held here and acknowledged only once it is applied, so that the
  // registers release their hold on the QP after its slots are dropped and has_work is cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cfg_valid   <= 1'b0;
      cfg_busy       <= 1'b0;
      ring_cfg_ready <= 1'b0;
    end else begin
      ring_cfg_ready <= cfg_done;
      if (ring_cfg_ready) in_cfg_valid <= 1'b0;
      else if (ring_cfg_valid && run) in_cfg_valid <= 1'b1;
      if (ring_cfg_ready) cfg_busy <= 1'b0;
      else if (cfg_taken) cfg_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_cfg_valid && !in_cfg_valid && !ring_cfg_ready) in_cfg <= ring_cfg;
  end

  // a flush is held and acknowledged the same way, so the hold on the QP outlasts it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flush_valid <= 1'b0;
      flush_busy     <= 1'b0;
      flush_ready    <= 1'b0;
    end else begin
      flush_ready <= flush_done;
      if (flush_ready) in_flush_valid <= 1'b0;
      else if (flush_valid && run) in_flush_valid <= 1'b1;
      if (flush_ready) flush_busy <= 1'b0;
      else if (flush_taken) flush_busy <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid && !in_flush_valid && !flush_ready) in_flush <= flush;
  end

  // ===========================================================================
  // Fetch requests
  // ===========================================================================

  lyr_skid #(
      .T(fetch_req_t)
  ) u_fetch_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_req_valid),
      .in_data  (fetch_req),
      .in_ready (fetch_req_ready),
      .out_valid(in_fetch_valid),
      .out_data (in_fetch),
      .out_ready(in_fetch_ready)
  );

  // ===========================================================================
  // Releases
  // ===========================================================================

  rel_in_t rel_push;
  rel_in_t rel_out;
  logic    rel_skid_ready;

  // Releases after a flush record share the segmenter's queue and go first. The segmenter never
  // releases a QP in flush mode, so neither source can overtake the other on one QP.
  always_comb begin
    rel_push       = '0;
    rel_push.drain = drain_rel_valid;
    rel_push.rel   = rel;
    if (drain_rel_valid) rel_push.rel.qpn = drain_rel_qpn;
  end

  assign release_ready   = rel_skid_ready & ~drain_rel_valid;
  assign drain_rel_ready = rel_skid_ready;

  lyr_skid #(
      .T(rel_in_t)
  ) u_rel_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_valid | drain_rel_valid),
      .in_data  (rel_push),
      .in_ready (rel_skid_ready),
      .out_valid(in_rel_valid),
      .out_data (rel_out),
      .out_ready(in_rel_ready)
  );

  assign in_rel       = rel_out.rel;
  assign in_rel_drain = rel_out.drain;

  // ===========================================================================
  // Head requests
  // ===========================================================================

  lyr_skid #(
      .T(head_req_t)
  ) u_head_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_req_valid),
      .in_data  (head_req),
      .in_ready (head_req_ready),
      .out_valid(in_head_valid),
      .out_data (in_head),
      .out_ready(in_head_ready)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  // read data is always taken, so a plain register stage is enough
  assign r_ready = run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_r_valid <= 1'b0;
    else in_r_valid <= r_valid & r_ready;
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) in_r <= r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_cfg_valid |-> ring_cfg_valid)
  else $error("lyr_wqe_prefetch_inputs: ring_cfg withdrawn before it was taken");
  a_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_flush_valid |-> flush_valid)
  else $error("lyr_wqe_prefetch_inputs: flush withdrawn before it was taken");
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |-> !db_ready && !ring_cfg_ready && !flush_ready && !fetch_req_ready && !release_ready
          && !r_ready)
  else $error("lyr_wqe_prefetch_inputs: transfer accepted in reset");
`endif

endmodule
