// =============================================================================
// lyr_rtx_timer.sv : per-QP ACK and RNR timers
// =============================================================================

module lyr_rtx_timer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG        = LYR_CFG,
    parameter type      tmr_cmd_t  = lyr_pkg::tmr_cmd_t,
    parameter type      tmr_fire_t = lyr_pkg::tmr_fire_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input logic [15:0] prescale,

    input  logic     cmd_valid,
    input  tmr_cmd_t cmd,
    output logic     cmd_ready,

    output logic      fire_valid,
    output tmr_fire_t fire,
    input  logic      fire_ready
);

  // ===========================================================================
  // Placeholder, never fires
  // ===========================================================================

  assign active     = 1'b0;
  assign cmd_ready  = 1'b1;
  assign fire_valid = 1'b0;
  assign fire       = '0;

  logic unused_inputs;
  assign unused_inputs = ^{prescale, cmd_valid, cmd, fire_ready};

endmodule
