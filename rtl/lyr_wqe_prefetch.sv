// =============================================================================
// lyr_wqe_prefetch.sv : ring table, WQE fetch and shared slot buffer
// =============================================================================

module lyr_wqe_prefetch
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      doorbell_t  = lyr_pkg::doorbell_t,
    parameter type      ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type      fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type      work_upd_t  = lyr_pkg::work_upd_t,
    parameter type      head_req_t  = lyr_pkg::head_req_t,
    parameter type      wqe_beat_t  = lyr_pkg::wqe_beat_t,
    parameter type      release_t   = lyr_pkg::release_t
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  active,

    // doorbells
    input  logic                  db_valid,
    input  doorbell_t             db,
    output logic                  db_ready,

    // ring configuration
    input  logic                  ring_cfg_valid,
    input  ring_cfg_t             ring_cfg,
    output logic                  ring_cfg_ready,

    // scheduler
    output logic                  fetch_need_valid,
    output logic [QPN_W-1:0]      fetch_need_qpn,
    input  logic                  fetch_req_valid,
    input  fetch_req_t            fetch_req,
    output logic                  fetch_req_ready,
    output logic                  work_upd_valid,
    output work_upd_t             work_upd,

    // AXI read, IDs 32 to 35
    output logic                  ar_valid,
    output axi_ar_t               ar,
    input  logic                  ar_ready,
    input  logic                  r_valid,
    input  axi_r_t                r,
    output logic                  r_ready,

    // segmenter
    input  logic                  head_req_valid,
    input  head_req_t             head_req,
    output logic                  head_req_ready,
    output logic                  wqe_valid,
    output wqe_beat_t             wqe,
    input  logic                  wqe_ready,
    input  logic                  release_valid,
    input  release_t              rel,
    output logic                  release_ready
);

endmodule
