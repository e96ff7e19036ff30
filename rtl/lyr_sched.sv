// =============================================================================
// lyr_sched.sv : doorbell coalescing and QP scheduler
// =============================================================================

module lyr_sched
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      sched_cfg_t = lyr_pkg::sched_cfg_t,
    parameter type      fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type      work_upd_t  = lyr_pkg::work_upd_t,
    parameter type      grant_t     = lyr_pkg::grant_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      cred_req_t  = lyr_pkg::cred_req_t,
    parameter type      cred_rsp_t  = lyr_pkg::cred_rsp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    input  glb_cfg_t              glb_cfg,

    // per-QP configuration
    input  logic                  sched_cfg_valid,
    input  sched_cfg_t            sched_cfg,

    // fetch needed, from prefetch
    input  logic                  fetch_need_valid,
    input  logic [QPN_W-1:0]      fetch_need_qpn,

    // fetch picker
    output logic                  fetch_req_valid,
    output fetch_req_t            fetch_req,
    input  logic                  fetch_req_ready,

    // has-work updates, from prefetch
    input  logic                  work_upd_valid,
    input  work_upd_t             work_upd,

    // send picker
    output logic                  grant_valid,
    output grant_t                grant,
    input  logic                  grant_ready,

    // check-in without release, from segmenter
    input  logic                  checkin_valid,
    input  logic [QPN_W-1:0]      checkin_qpn,

    // holds, one per owner
    input  logic [HOLD_OWNERS-1:0] hold_valid,
    input  hold_req_t             hold       [HOLD_OWNERS],
    output logic                  regs_hold_ack_valid,
    output logic [QPN_W-1:0]      regs_hold_ack_qpn,

    // recovery blocking, from retransmit
    input  logic                  block_valid,
    input  logic [QPN_W-1:0]      block_qpn,
    input  logic                  block_set,

    // PSN credits
    input  logic                  credit_ret_valid,
    input  logic [CRED_W-1:0]     credit_ret,
    input  logic                  cred_req_valid,
    input  cred_req_t             cred_req,
    output logic                  cred_rsp_valid,
    output cred_rsp_t             cred_rsp,
    output logic [CRED_W-1:0]     credit_free
);

endmodule
