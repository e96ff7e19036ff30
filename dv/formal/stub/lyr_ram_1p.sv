// =============================================================================
// lyr_ram_1p.sv : data-free RAM stand-in for proofs
// =============================================================================

// Proofs of control never look at the stored words, so the read data is zero
// and no array is built.
module lyr_ram_1p #(
    parameter int    DEPTH  = 1024,
    parameter int    WIDTH  = 64,
    parameter string MACRO  = "auto",
    parameter int    LANES  = 1,
    localparam int   ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic [ LANES-1:0] we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  assign rdata = '0;

endmodule
