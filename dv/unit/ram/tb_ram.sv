// =============================================================================
// tb_ram.sv : RAM wrapper testbench, macro and flop mappings side by side
// =============================================================================

module tb_ram #(
    localparam int ONE_PORT = 6,
    localparam int TWO_PORT = 5,
    localparam int ADDR_MAX = 13,
    localparam int DATA_MAX = 512
) (
    input logic clk,

    input  logic [ONE_PORT-1:0]               p_ce,
    input  logic [ONE_PORT-1:0]               p_we,
    input  logic [ONE_PORT-1:0][ADDR_MAX-1:0] p_addr,
    input  logic [ONE_PORT-1:0][DATA_MAX-1:0] p_wdata,
    output logic [ONE_PORT-1:0][DATA_MAX-1:0] p_rdata_auto,
    output logic [ONE_PORT-1:0][DATA_MAX-1:0] p_rdata_flops,

    input  logic [TWO_PORT-1:0]               r_re,
    input  logic [TWO_PORT-1:0][ADDR_MAX-1:0] r_raddr,
    input  logic [TWO_PORT-1:0]               r_we,
    input  logic [TWO_PORT-1:0][ADDR_MAX-1:0] r_waddr,
    input  logic [TWO_PORT-1:0][DATA_MAX-1:0] r_wdata,
    output logic [TWO_PORT-1:0][DATA_MAX-1:0] r_rdata_auto,
    output logic [TWO_PORT-1:0][DATA_MAX-1:0] r_rdata_flops
);

  // geometries of the memory table, plus one small array of flops each
  localparam int P_DEPTH[ONE_PORT] = '{1024, 1024, 1024, 5120, 5120, 64};
  localparam int P_WIDTH[ONE_PORT] = '{512, 128, 200, 78, 13, 32};
  localparam int R_DEPTH[TWO_PORT] = '{256, 768, 64, 64, 16};
  localparam int R_WIDTH[TWO_PORT] = '{256, 256, 289, 256, 64};

  // ===========================================================================
  // Single port
  // ===========================================================================

  for (genvar g = 0; g < ONE_PORT; g++) begin : g_one_port
    localparam int AW = $clog2(P_DEPTH[g]);
    localparam int DW = P_WIDTH[g];

    lyr_ram_1p #(
        .DEPTH(P_DEPTH[g]),
        .WIDTH(DW)
    ) u_auto (
        .clk  (clk),
        .ce   (p_ce[g]),
        .we   (p_we[g]),
        .addr (p_addr[g][AW-1:0]),
        .wdata(p_wdata[g][DW-1:0]),
        .rdata(p_rdata_auto[g][DW-1:0])
    );

    lyr_ram_1p #(
        .DEPTH(P_DEPTH[g]),
        .WIDTH(DW),
        .MACRO("flops")
    ) u_flops (
        .clk  (clk),
        .ce   (p_ce[g]),
        .we   (p_we[g]),
        .addr (p_addr[g][AW-1:0]),
        .wdata(p_wdata[g][DW-1:0]),
        .rdata(p_rdata_flops[g][DW-1:0])
    );

    if (DW < DATA_MAX) begin : g_pad
      assign p_rdata_auto[g][DATA_MAX-1:DW]  = '0;
      assign p_rdata_flops[g][DATA_MAX-1:DW] = '0;
    end
  end

  // ===========================================================================
  // One read, one write
  // ===========================================================================

  for (genvar g = 0; g < TWO_PORT; g++) begin : g_two_port
    localparam int AW = $clog2(R_DEPTH[g]);
    localparam int DW = R_WIDTH[g];

    lyr_ram_1r1w #(
        .DEPTH(R_DEPTH[g]),
        .WIDTH(DW)
    ) u_auto (
        .clk  (clk),
        .re   (r_re[g]),
        .raddr(r_raddr[g][AW-1:0]),
        .rdata(r_rdata_auto[g][DW-1:0]),
        .we   (r_we[g]),
        .waddr(r_waddr[g][AW-1:0]),
        .wdata(r_wdata[g][DW-1:0])
    );

    lyr_ram_1r1w #(
        .DEPTH(R_DEPTH[g]),
        .WIDTH(DW),
        .MACRO("flops")
    ) u_flops (
        .clk  (clk),
        .re   (r_re[g]),
        .raddr(r_raddr[g][AW-1:0]),
        .rdata(r_rdata_flops[g][DW-1:0]),
        .we   (r_we[g]),
        .waddr(r_waddr[g][AW-1:0]),
        .wdata(r_wdata[g][DW-1:0])
    );

    if (DW < DATA_MAX) begin : g_pad
      assign r_rdata_auto[g][DATA_MAX-1:DW]  = '0;
      assign r_rdata_flops[g][DATA_MAX-1:DW] = '0;
    end
  end

endmodule
