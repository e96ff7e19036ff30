// =============================================================================
// lyr_rtx_timer_tb.sv : timer stand-in driven by the unit testbench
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
  // Testbench controls
  // ===========================================================================

  logic            tb_cmd_ready;
  logic            tb_fire_valid;
  logic [QPN_W-1:0] tb_fire_qpn;
  logic [1:0]      tb_fire_kind;
  logic            tb_active;

  assign cmd_ready  = tb_cmd_ready;
  assign fire_valid = tb_fire_valid;
  assign fire.qpn   = tb_fire_qpn;
  assign fire.kind  = tmr_op_e'(tb_fire_kind);
  assign active     = tb_active;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, prescale, cmd_valid, cmd, fire_ready, CFG.num_qp};

endmodule
