// =============================================================================
// lyr_clock_gate.sv : unit clock gate wrapper
// =============================================================================

module lyr_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic enable_latched;

  // latch is transparent while the clock is low
  always_latch begin
    if (!clk) enable_latched = enable | test_enable;
  end

  assign clk_gated = clk & enable_latched;

endmodule
