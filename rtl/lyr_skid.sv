// =============================================================================
// lyr_skid.sv : registered valid/ready skid buffer
// =============================================================================

module lyr_skid #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    input  T     in_data,
    output logic in_ready,

    output logic out_valid,
    output T     out_data,
    input  logic out_ready
);

  logic main_valid;
  logic skid_valid;
  logic ready_q;
  T     main_data;
  T     skid_data;
  logic in_fire;
  logic main_free;
  logic skid_load;
  logic skid_next;

  assign in_ready  = ready_q;
  assign out_valid = main_valid;
  assign out_data  = main_data;
  assign in_fire   = in_valid & ready_q;
  assign main_free = out_ready | ~main_valid;
  assign skid_load = in_fire & ~main_free;
  assign skid_next = skid_load | (skid_valid & ~main_free);

  // Ready resets low, so nothing is accepted in reset or in the first cycle
  // after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
      ready_q    <= 1'b0;
    end else begin
      if (main_free) main_valid <= skid_valid | in_fire;
      skid_valid <= skid_next;
      ready_q    <= ~skid_next;
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (main_free && (skid_valid || in_fire)) main_data <= skid_valid ? skid_data : in_data;
    if (skid_load) skid_data <= in_data;
  end

  // assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // occupancy
  a_skid_only_when_full :
  assert property (skid_valid |-> main_valid)
  else $error("lyr_skid: skid entry without a main entry");
  a_no_push_when_skid_full :
  assert property (skid_valid |-> !in_fire)
  else $error("lyr_skid: push into a full buffer");

  // output handshake
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid)
  else $error("lyr_skid: output dropped while stalled");
  a_out_stable :
  assert property (out_valid && !out_ready |=> $stable(out_data))
  else $error("lyr_skid: output changed while stalled");
`endif

endmodule
