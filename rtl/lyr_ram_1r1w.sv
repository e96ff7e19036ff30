// =============================================================================
// lyr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module lyr_ram_1r1w #(
    parameter int  DEPTH = 256,
    parameter int  WIDTH = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [WIDTH-1:0]  rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [WIDTH-1:0]  wdata
);

endmodule
