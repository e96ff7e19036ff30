// =============================================================================
// lyr_payload_dma.sv : tagged payload reads, reorder buffer and aligner
// =============================================================================

module lyr_payload_dma
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG           = LYR_CFG,
    parameter type      dma_cmd_t     = lyr_pkg::dma_cmd_t,
    parameter type      inline_beat_t = lyr_pkg::inline_beat_t,
    parameter type      pay_beat_t    = lyr_pkg::pay_beat_t,
    parameter type      rd_err_t      = lyr_pkg::rd_err_t
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         active,

    // commands from the walk
    input  logic         dma_cmd_valid,
    input  dma_cmd_t     dma_cmd,
    output logic         dma_cmd_ready,
    input  logic         inl_valid,
    input  inline_beat_t inl,
    output logic         inl_ready,

    // AXI read, IDs 0 to 31
    output logic         ar_valid,
    output axi_ar_t      ar,
    input  logic         ar_ready,
    input  logic         r_valid,
    input  axi_r_t       r,
    output logic         r_ready,

    // payload to the closer
    output logic         pay_valid,
    output pay_beat_t    pay,
    input  logic         pay_ready,

    // read errors
    output logic         rd_err_valid,
    output rd_err_t      rd_err,
    input  logic         rd_err_ready
);

endmodule
