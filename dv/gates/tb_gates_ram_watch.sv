// =============================================================================
// tb_gates_ram_watch.sv : RAM macro enables known after reset
// =============================================================================

module tb_gates_ram_watch (
    input logic select,
    input logic write
);

  // The macro clocks are gated, so the enables are sampled on the free clock
  // of the testbench, mid-cycle as the ports are.
  always @(negedge tb_gates_reset.clk) begin
    if (tb_gates_reset.checking && $isunknown({select, write})) begin
      tb_gates_reset.failures++;
      if (tb_gates_reset.failures <= 40) begin
        $error("%m: RAM enables are %b at cycle %0d", {select, write}, tb_gates_reset.cycle);
      end
    end
  end

endmodule
