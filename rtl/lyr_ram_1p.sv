// =============================================================================
// lyr_ram_1p.sv : single-port RAM wrapper
// =============================================================================

module lyr_ram_1p #(
    parameter int  DEPTH = 1024,
    parameter int  WIDTH = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [WIDTH-1:0]  wdata,
    output logic [WIDTH-1:0]  rdata
);

endmodule
