// =============================================================================
// lyr_dma_rob.sv : reorder buffer, even and odd beat banks
// =============================================================================

module lyr_dma_rob
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG          = LYR_CFG,
    localparam int       REGION_BEATS = 512 / KEEP_W,
    localparam int       BANK_DEPTH   = CFG.rob_regions * REGION_BEATS / 2,
    localparam int       BANK_ADDR_W  = $clog2(BANK_DEPTH)
) (
    input logic clk,

    // returned read data
    input logic                   we,
    input logic                   wbank,
    input logic [BANK_ADDR_W-1:0] waddr,
    input logic [     DATA_W-1:0] wdata,

    // streamer, one port per bank
    input  logic [            1:0] re,
    input  logic [BANK_ADDR_W-1:0] raddr[2],
    output logic [     DATA_W-1:0] rdata[2]
);

  // A region's 16 beats are split by beat parity, so the streamer can read any
  // two consecutive beats in one cycle.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    lyr_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .re   (re[bank]),
        .raddr(raddr[bank]),
        .rdata(rdata[bank]),
        .we   (we && (wbank == 1'(bank))),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

endmodule
