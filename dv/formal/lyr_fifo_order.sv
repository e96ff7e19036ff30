// =============================================================================
// lyr_fifo_order.sv : FIFO and skid buffer order and loss checks
// =============================================================================

module lyr_fifo_order #(
    parameter int DEPTH  = 3,
    parameter int DATA_W = 4,
    parameter int SEQ_W  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [DATA_W-1:0] in_data,
    input logic              out_ready,
    input logic [ SEQ_W-1:0] pick
);

  // The checked stream is the FIFO followed by a skid buffer, so one watched
  // transfer crosses both. The watched transfer is chosen freely at the start.

  typedef logic [DATA_W-1:0] data_t;

  logic                          fifo_in_ready;
  logic                          mid_valid;
  data_t                         mid_data;
  logic                          mid_ready;
  logic                          out_valid;
  data_t                         out_data;
  logic  [$clog2(DEPTH + 1)-1:0] count;

  lyr_fifo #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_ready (fifo_in_ready),
      .out_valid(mid_valid),
      .out_data (mid_data),
      .out_ready(mid_ready),
      .count    (count)
  );

  lyr_skid #(
      .T(data_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mid_valid),
      .in_data  (mid_data),
      .in_ready (mid_ready),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_ready(out_ready)
  );

  // ===========================================================================
  // Scoreboard by sequence number
  // ===========================================================================

  logic              push;
  logic              pop;
  logic  [SEQ_W-1:0] pushed;
  logic  [SEQ_W-1:0] popped;
  logic              armed;
  logic  [SEQ_W-1:0] watch;
  logic  [SEQ_W-1:0] watch_now;
  logic              seen;
  logic              done;
  data_t             watch_data;
  logic  [SEQ_W-1:0] occupancy;

  assign push      = in_valid && fifo_in_ready;
  assign pop       = out_valid && out_ready;
  assign occupancy = pushed - popped;

  lyr_formal_watch #(
      .SEQ_W(SEQ_W)
  ) u_watch (
      .clk      (clk),
      .rst_n    (rst_n),
      .pick     (pick),
      .armed    (armed),
      .watch    (watch),
      .watch_now(watch_now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed     <= '0;
      popped     <= '0;
      seen       <= 1'b0;
      done       <= 1'b0;
      watch_data <= '0;
    end else begin
      if (push) pushed <= pushed + 1'b1;
      if (pop) popped <= popped + 1'b1;
      if (push && pushed == watch_now && !seen) begin
        seen       <= 1'b1;
        watch_data <= in_data;
      end
      if (seen && pop && popped == watch) done <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Sequence numbers wrap at 2^SEQ_W, which is far above the depth, so the
  // watched push is matched only while it is still occupancy.
  logic order_ok;
  logic bound_ok;

  assign order_ok = !(seen && !done && pop && popped == watch) || out_data == watch_data;
  assign bound_ok = occupancy <= SEQ_W'(DEPTH + 2);

  // ===========================================================================
  // Proof lemmas
  // ===========================================================================

  // The induction needs the count split over the skid buffer and the FIFO,
  // and the watched transfer tied to the entry that its distance from the
  // output names. The skid buffer holds the oldest transfers.
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             main_valid;
  logic             skid_valid;
  logic [SEQ_W-1:0] ahead;
  logic [SEQ_W-1:0] in_skid;
  logic [SEQ_W-1:0] slot;
  logic             track_ok;

  assign main_valid = u_skid.main_valid;
  assign skid_valid = u_skid.skid_valid;
  assign ahead = watch - popped;
  assign in_skid = SEQ_W'(main_valid) + SEQ_W'(skid_valid);
  assign slot = SEQ_W'((int'(u_fifo.rd_ptr) + int'(ahead - in_skid)) % DEPTH);

  assign track_ok = (armed || (pushed == '0 && !seen)) &&
      occupancy == SEQ_W'(count) + in_skid && (!skid_valid || main_valid) &&
      !(skid_valid && u_skid.ready_q) && int'(count) <= DEPTH &&
      int'(u_fifo.rd_ptr) < DEPTH && int'(u_fifo.wr_ptr) < DEPTH &&
      int'(u_fifo.wr_ptr) == (int'(u_fifo.rd_ptr) + int'(count)) % DEPTH &&
      (seen || (pushed <= watch && popped <= pushed)) && (!done || seen) &&
      (!seen || done || (ahead < occupancy &&
       (ahead != '0 || !main_valid || u_skid.main_data == watch_data) &&
       (ahead != SEQ_W'(1) || !skid_valid || u_skid.skid_data == watch_data) &&
       (ahead < in_skid || u_fifo.mem[PTR_W'(slot)] == watch_data)));

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (order_ok);
      assert (bound_ok);
      assert (!(pop && occupancy == '0));
      assert (track_ok);
    end
  end
`else
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("lyr_fifo_order: transfer %0d left with the wrong data", watch);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok)
  else $error("lyr_fifo_order: more transfers occupancy than the buffers hold");
  a_track :
  assert property (@(posedge clk) disable iff (!rst_n) track_ok)
  else $error("lyr_fifo_order: transfer %0d is not where its number puts it", watch);
  a_no_invented :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && occupancy == '0))
  else $error("lyr_fifo_order: transfer left that never entered");
`endif

  lyr_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
