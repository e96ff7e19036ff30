// =============================================================================
// lyr_icrc_closer.sv : frame merge, ICRC and output stream
// =============================================================================

module lyr_icrc_closer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      hdr_beat_t = lyr_pkg::hdr_beat_t,
    parameter type      pay_beat_t = lyr_pkg::pay_beat_t
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              active,

    input  logic              hb_valid,
    input  hdr_beat_t         hb,
    output logic              hb_ready,
    input  logic              pay_valid,
    input  pay_beat_t         pay,
    output logic              pay_ready,

    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,
    output logic              tx_tvalid,
    input  logic              tx_tready,

    output logic              ev_frame
);

endmodule
