// =============================================================================
// lyr_regs.sv : APB registers, doorbells and QP commands
// =============================================================================

module lyr_regs
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      doorbell_t  = lyr_pkg::doorbell_t,
    parameter type      ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type      sched_cfg_t = lyr_pkg::sched_cfg_t,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [3:0]            pstrb,
    input  logic [2:0]            pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    output glb_cfg_t              glb_cfg,

    // doorbells
    output logic                  db_valid,
    output doorbell_t             db,
    input  logic                  db_ready,

    // QP command fan-out
    output logic                  ring_cfg_valid,
    output ring_cfg_t             ring_cfg,
    input  logic                  ring_cfg_ready,
    output logic                  sched_cfg_valid,
    output sched_cfg_t            sched_cfg,
    output logic                  rtx_cfg_valid,
    output rtx_cfg_t              rtx_cfg,
    input  logic                  rtx_cfg_ready,

    // hold of a QP during a command
    output logic                  hold_valid,
    output hold_req_t             hold,
    input  logic                  hold_ack_valid,
    input  logic [QPN_W-1:0]      hold_ack_qpn,

    // QP context store client
    output logic                  qpc_req_valid,
    output qpc_req_t              qpc_req,
    input  logic                  qpc_req_ready,
    input  logic                  qpc_rsp_valid,
    input  qpc_rsp_t              qpc_rsp,

    // CQ table
    input  logic [CQN_W-1:0]      cq_sel,
    output cq_state_t             cq_state,
    input  logic                  cq_adv_valid,
    input  logic [CQN_W-1:0]      cq_adv_cqn,

    // status and events
    input  logic [CRED_W-1:0]     credit_free,
    input  logic [6:0]            rsp_free,
    input  logic                  cq_stall,
    input  logic                  ev_frame,
    input  logic                  ev_qpc_access,
    input  logic                  ev_rec_drop,

    output logic                  irq
);

endmodule
