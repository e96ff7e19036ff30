// =============================================================================
// lyr_segmenter.sv : packet decision, SGL walk and response queue
// =============================================================================

module lyr_segmenter
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG           = LYR_CFG,
    parameter type      grant_t       = lyr_pkg::grant_t,
    parameter type      qpc_req_t     = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t     = lyr_pkg::qpc_rsp_t,
    parameter type      head_req_t    = lyr_pkg::head_req_t,
    parameter type      wqe_beat_t    = lyr_pkg::wqe_beat_t,
    parameter type      release_t     = lyr_pkg::release_t,
    parameter type      cred_req_t    = lyr_pkg::cred_req_t,
    parameter type      cred_rsp_t    = lyr_pkg::cred_rsp_t,
    parameter type      build_cmd_t   = lyr_pkg::build_cmd_t,
    parameter type      dma_cmd_t     = lyr_pkg::dma_cmd_t,
    parameter type      inline_beat_t = lyr_pkg::inline_beat_t,
    parameter type      hdr_desc_t    = lyr_pkg::hdr_desc_t,
    parameter type      issue_rec_t   = lyr_pkg::issue_rec_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    // grants
    input  logic                  grant_valid,
    input  grant_t                grant,
    output logic                  grant_ready,

    // QP context, checkout and response reads
    output logic                  qpc_co_valid,
    output qpc_req_t              qpc_co,
    input  logic                  qpc_co_ready,
    input  logic                  qpc_co_rsp_valid,
    input  qpc_rsp_t              qpc_co_rsp,

    // QP context, check-in
    output logic                  qpc_ci_valid,
    output qpc_req_t              qpc_ci,
    input  logic                  qpc_ci_ready,

    // head WQE
    output logic                  head_req_valid,
    output head_req_t             head_req,
    input  logic                  head_req_ready,
    input  logic                  wqe_valid,
    input  wqe_beat_t             wqe,
    output logic                  wqe_ready,
    output logic                  release_valid,
    output release_t              rel,
    input  logic                  release_ready,

    // busy clear without release
    output logic                  checkin_valid,
    output logic [QPN_W-1:0]      checkin_qpn,

    // extra Read credits
    output logic                  cred_req_valid,
    output cred_req_t             cred_req,
    input  logic                  cred_rsp_valid,
    input  cred_rsp_t             cred_rsp,

    // build commands
    input  logic                  build_valid,
    input  build_cmd_t            build,
    output logic                  build_ready,
    output logic [6:0]            rsp_free,

    // payload DMA
    output logic                  dma_cmd_valid,
    output dma_cmd_t              dma_cmd,
    input  logic                  dma_cmd_ready,
    output logic                  inl_valid,
    output inline_beat_t          inl,
    input  logic                  inl_ready,

    // header builder
    output logic                  hdr_valid,
    output hdr_desc_t             hdr,
    input  logic                  hdr_ready,

    // issue records
    output logic                  iss_valid,
    output issue_rec_t            iss,
    input  logic                  iss_ready
);

endmodule
