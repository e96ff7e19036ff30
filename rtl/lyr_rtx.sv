// =============================================================================
// lyr_rtx.sv : tracking, acknowledgement and recovery
// =============================================================================

module lyr_rtx
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type      ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type      rd_err_t    = lyr_pkg::rd_err_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter type      cmpl_t      = lyr_pkg::cmpl_t
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              active,

    input  glb_cfg_t          glb_cfg,

    input  logic              rtx_cfg_valid,
    input  rtx_cfg_t          rtx_cfg,
    output logic              rtx_cfg_ready,

    input  logic              iss_valid,
    input  issue_rec_t        iss,
    output logic              iss_ready,

    input  logic              ack_valid,
    input  ack_rec_t          ack,
    output logic              ack_ready,

    input  logic              rd_err_valid,
    input  rd_err_t           rd_err,
    output logic              rd_err_ready,

    // scheduler
    output logic              credit_ret_valid,
    output logic [CRED_W-1:0] credit_ret,
    output logic              hold_valid,
    output hold_req_t         hold,
    output logic              block_valid,
    output logic [QPN_W-1:0]  block_qpn,
    output logic              block_set,

    // QP context, read-modify-write of held QPs
    output logic              qpc_req_valid,
    output qpc_req_t          qpc_req,
    input  logic              qpc_req_ready,
    input  logic              qpc_rsp_valid,
    input  qpc_rsp_t          qpc_rsp,

    // completions
    output logic              cmpl_valid,
    output cmpl_t             cmpl,
    input  logic              cmpl_ready
);

endmodule
