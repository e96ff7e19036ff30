// =============================================================================
// tb_formal.sv : random stimulus for the formal properties
// =============================================================================

module tb_formal;

  localparam int CYCLES = 20000;

  logic       clk;
  logic       rst_n;
  logic       in_valid;
  logic [3:0] in_data;
  logic       out_ready;
  logic [3:0] pick;

  lyr_fifo_order #(
      .DEPTH(3)
  ) u_order3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .pick     (pick)
  );

  lyr_fifo_order #(
      .DEPTH(4)
  ) u_order4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_ready(out_ready),
      .pick     (pick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Each run of 200 cycles watches a new transfer, with resets between runs.
  initial begin
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    pick      = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n     = (cycle % 200) > 2;
      in_valid  = $urandom_range(0, 3) != 0;
      in_data   = 4'($urandom);
      out_ready = $urandom_range(0, 2) != 0;
      pick      = 4'($urandom);
    end
    $display("tb_formal: %0d cycles", CYCLES);
    $finish;
  end

endmodule
