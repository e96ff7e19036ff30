// =============================================================================
// lyr_qpc_store.sv : QP context RAM with checkout buffer
// =============================================================================

module lyr_qpc_store
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG     = LYR_CFG,
    parameter int       CLIENTS = 4,
    parameter type      req_t   = lyr_pkg::qpc_req_t,
    parameter type      rsp_t   = lyr_pkg::qpc_rsp_t
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               active,

    // 0 checkout and response reads, 1 check-in, 2 retransmit, 3 registers
    input  logic [CLIENTS-1:0] req_valid,
    input  req_t               req       [CLIENTS],
    output logic [CLIENTS-1:0] req_ready,
    output logic [CLIENTS-1:0] rsp_valid,
    output rsp_t               rsp       [CLIENTS],

    output logic               ram_access
);

endmodule
