// =============================================================================
// lyr_formal_reset.sv : proof start in reset
// =============================================================================

module lyr_formal_reset (
    input logic clk,
    input logic rst_n
);

`ifdef FORMAL
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end
`endif

endmodule
