// =============================================================================
// lyr_rec_demux.sv : record input split by type
// =============================================================================

module lyr_rec_demux
  import lyr_pkg::*;
#(
    parameter type ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type build_cmd_t = lyr_pkg::build_cmd_t
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             active,

    input  logic [REC_W-1:0] rec_tdata,
    input  logic             rec_tvalid,
    output logic             rec_tready,

    output logic             ack_valid,
    output ack_rec_t         ack,
    input  logic             ack_ready,
    output logic             build_valid,
    output build_cmd_t       build,
    input  logic             build_ready,

    output logic             ev_rec_drop
);

endmodule
