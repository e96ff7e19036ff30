// =============================================================================
// tb_ram.sv : RAM wrapper testbench, macro and flop mappings side by side
// =============================================================================

module tb_ram #(
    localparam int ONE_PORT  = 6,
    localparam int TWO_PORT  = 5,
    localparam int LANE_PORT = 3,
    localparam int LANE_MAX  = 4,
    localparam int ADDR_MAX  = 13,
    localparam int DATA_MAX  = 512
) (
    input logic clk,

    input  logic [LANE_PORT-1:0]               l_ce,
    input  logic [LANE_PORT-1:0][LANE_MAX-1:0] l_we,
    input  logic [LANE_PORT-1:0][ADDR_MAX-1:0] l_addr,
    input  logic [LANE_PORT-1:0][DATA_MAX-1:0] l_wdata,
    output logic [LANE_PORT-1:0][DATA_MAX-1:0] l_rdata_auto,
    output logic [LANE_PORT-1:0][DATA_MAX-1:0] l_rdata_flops,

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

  // 1,024 x 512 with lanes: halves on 256 x 256 macros, quarters on 256 x 128
  // macros, and halves staged
  localparam int L_LANES[LANE_PORT] = '{2, 4, 2};
  localparam bit L_STAGED[LANE_PORT] = '{1'b0, 1'b0, 1'b1};
  localparam int L_DEPTH = 1024;
  localparam int L_AW = $clog2(L_DEPTH);

  // ===========================================================================
  // Single port with lanes
  // ===========================================================================

  for (genvar g = 0; g < LANE_PORT; g++) begin : g_lane_port
    localparam int LANES = L_LANES[g];

    if (LANES == 4) begin : g_quarters
      lyr_ram_1p #(
          .DEPTH (L_DEPTH),
          .WIDTH (DATA_MAX),
          .MACRO ("fakeram_256x128"),
          .STAGED(L_STAGED[g]),
          .LANES (LANES)
      ) u_auto (
          .clk  (clk),
          .ce   (l_ce[g]),
          .we   (l_we[g][LANES-1:0]),
          .addr (l_addr[g][L_AW-1:0]),
          .wdata(l_wdata[g]),
          .rdata(l_rdata_auto[g])
      );
    end else begin : g_halves
      lyr_ram_1p #(
          .DEPTH (L_DEPTH),
          .WIDTH (DATA_MAX),
          .STAGED(L_STAGED[g]),
          .LANES (LANES)
      ) u_auto (
          .clk  (clk),
          .ce   (l_ce[g]),
          .we   (l_we[g][LANES-1:0]),
          .addr (l_addr[g][L_AW-1:0]),
          .wdata(l_wdata[g]),
          .rdata(l_rdata_auto[g])
      );
    end

    lyr_ram_1p #(
        .DEPTH (L_DEPTH),
        .WIDTH (DATA_MAX),
        .MACRO ("flops"),
        .STAGED(L_STAGED[g]),
        .LANES (LANES)
    ) u_flops (
        .clk  (clk),
        .ce   (l_ce[g]),
        .we   (l_we[g][LANES-1:0]),
        .addr (l_addr[g][L_AW-1:0]),
        .wdata(l_wdata[g]),
        .rdata(l_rdata_flops[g])
    );

    if (LANES < LANE_MAX) begin : g_unused
      logic unused_we;
      assign unused_we = ^l_we[g][LANE_MAX-1:LANES];
    end
  end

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
