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

  logic [3:0] qpc_valid;
  logic [3:0] qpc_write;
  logic [1:0] qpc_qpn   [4];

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

  lyr_qpc_own #(
      .ENTRIES(2)
  ) u_qpc_own (
      .clk      (clk),
      .rst_n    (rst_n),
      .new_valid(qpc_valid),
      .new_write(qpc_write),
      .new_qpn  (qpc_qpn)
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
    qpc_valid = '0;
    qpc_write = '0;
    qpc_qpn   = '{default: '0};
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n     = (cycle % 200) > 2;
      in_valid  = $urandom_range(0, 3) != 0;
      in_data   = 4'($urandom);
      out_ready = $urandom_range(0, 2) != 0;
      pick      = 4'($urandom);
      qpc_valid = 4'($urandom);
      qpc_write = 4'($urandom);
      for (int client = 0; client < 4; client++) qpc_qpn[client] = 2'($urandom);
    end
    $display("tb_formal: %0d cycles", CYCLES);
    $finish;
  end

endmodule
