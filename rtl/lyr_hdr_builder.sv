// =============================================================================
// lyr_hdr_builder.sv : Ethernet, IPv4, UDP and IB transport headers
// =============================================================================

module lyr_hdr_builder
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      hdr_desc_t = lyr_pkg::hdr_desc_t,
    parameter type      hdr_beat_t = lyr_pkg::hdr_beat_t
) (
    input  logic      clk,
    input  logic      rst_n,
    output logic      active,

    input  glb_cfg_t  glb_cfg,

    input  logic      desc_valid,
    input  hdr_desc_t desc,
    output logic      desc_ready,

    output logic      hb_valid,
    output hdr_beat_t hb,
    input  logic      hb_ready
);

endmodule
