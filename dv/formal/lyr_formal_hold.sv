// =============================================================================
// lyr_formal_hold.sv : request held until accepted
// =============================================================================

module lyr_formal_hold #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic new_valid,
    input  T     new_data,
    output logic valid,
    output T     data,
    input  logic ready
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      data  <= '0;
    end else if (!valid || ready) begin
      valid <= new_valid;
      data  <= new_data;
    end
  end

endmodule
