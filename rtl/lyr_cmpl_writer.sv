// =============================================================================
// lyr_cmpl_writer.sv : completion queue writes
// =============================================================================

module lyr_cmpl_writer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG    = LYR_CFG,
    parameter type      cmpl_t = lyr_pkg::cmpl_t
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                active,

    input  logic                cmpl_valid,
    input  cmpl_t               cmpl,
    output logic                cmpl_ready,

    // CQ table
    output logic [CQN_W-1:0]    cq_sel,
    input  cq_state_t           cq_state,
    output logic                cq_adv_valid,
    output logic [CQN_W-1:0]    cq_adv_cqn,
    output logic                cq_stall,

    // AXI write, ID 0
    output logic                aw_valid,
    output axi_aw_t             aw,
    input  logic                aw_ready,
    output logic                w_valid,
    output axi_w_t              w,
    input  logic                w_ready,
    input  logic                b_valid,
    input  logic [1:0]          b_resp,
    output logic                b_ready
);

endmodule
