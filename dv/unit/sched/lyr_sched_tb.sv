// =============================================================================
// lyr_sched_tb.sv : flat-port harness for the scheduler test
// =============================================================================

module lyr_sched_tb
  import lyr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input logic enable,

    input logic             sched_cfg_valid,
    input logic [QPN_W-1:0] cfg_qpn,
    input logic [      3:0] cfg_weight,
    input logic             cfg_weight_wr,
    input logic             cfg_blocked,

    input  logic             fetch_need_valid,
    input  logic [QPN_W-1:0] fetch_need_qpn,
    output logic             fetch_req_valid,
    output logic [QPN_W-1:0] fetch_req_qpn,
    input  logic             fetch_req_ready,

    input logic             work_upd_valid,
    input logic [QPN_W-1:0] work_qpn,
    input logic             work_has_work,
    input logic             work_clear_busy,

    output logic             grant_valid,
    output logic [QPN_W-1:0] grant_qpn,
    output logic [      1:0] grant_kind,
    input  logic             grant_ready,

    input logic             checkin_valid,
    input logic [QPN_W-1:0] checkin_qpn,

    input  logic             hold_rtx_valid,
    input  logic [QPN_W-1:0] hold_rtx_qpn,
    input  logic             hold_rtx_set,
    input  logic             hold_regs_valid,
    input  logic [QPN_W-1:0] hold_regs_qpn,
    input  logic             hold_regs_set,
    output logic             regs_hold_ack_valid,
    output logic [QPN_W-1:0] regs_hold_ack_qpn,

    input logic             block_valid,
    input logic [QPN_W-1:0] block_qpn,
    input logic             block_set,
    input  logic                     block_read,
    output logic [LYR_CFG.num_qp-1:0] rtx_blocked,

    input logic             read_gate_valid,
    input logic [QPN_W-1:0] read_gate_qpn,

    input  logic              credit_ret_valid,
    input  logic [CRED_W-1:0] credit_ret,
    input  logic              cred_req_valid,
    input  logic [       8:0] cred_want,
    output logic              cred_rsp_valid,
    output logic [       8:0] cred_got,
    output logic [CRED_W-1:0] credit_free,

    // probes
    output logic wrr_ram_enable,
    output logic grant_taken
);

  glb_cfg_t                     glb_cfg;
  sched_cfg_t                   sched_cfg;
  fetch_req_t                   fetch_req;
  work_upd_t                    work_upd;
  grant_t                       grant;
  logic       [HOLD_OWNERS-1:0] hold_valid;
  hold_req_t                    hold       [HOLD_OWNERS];
  cred_req_t                    cred_req;
  cred_rsp_t                    cred_rsp;

  always_comb begin
    glb_cfg        = '0;
    glb_cfg.enable = enable;
  end

  assign sched_cfg = '{
          qpn: cfg_qpn,
          weight: cfg_weight,
          weight_wr: cfg_weight_wr,
          blocked: cfg_blocked
      };
  assign work_upd = '{qpn: work_qpn, has_work: work_has_work, clear_busy: work_clear_busy};
  assign hold_valid[HOLD_RTX] = hold_rtx_valid;
  assign hold_valid[HOLD_REGS] = hold_regs_valid;
  assign hold[HOLD_RTX] = '{qpn: hold_rtx_qpn, set: hold_rtx_set};
  assign hold[HOLD_REGS] = '{qpn: hold_regs_qpn, set: hold_regs_set};
  assign cred_req.want = cred_want;
  assign fetch_req_qpn = fetch_req.qpn;
  assign grant_qpn = grant.qpn;
  assign grant_kind = grant.kind;
  assign cred_got = cred_rsp.got;

  lyr_sched u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .active             (active),
      .glb_cfg            (glb_cfg),
      .sched_cfg_valid    (sched_cfg_valid),
      .sched_cfg          (sched_cfg),
      .fetch_need_valid   (fetch_need_valid),
      .fetch_need_qpn     (fetch_need_qpn),
      .fetch_req_valid    (fetch_req_valid),
      .fetch_req          (fetch_req),
      .fetch_req_ready    (fetch_req_ready),
      .work_upd_valid     (work_upd_valid),
      .work_upd           (work_upd),
      .grant_valid        (grant_valid),
      .grant              (grant),
      .grant_ready        (grant_ready),
      .checkin_valid      (checkin_valid),
      .checkin_qpn        (checkin_qpn),
      .hold_valid         (hold_valid),
      .hold               (hold),
      .regs_hold_ack_valid(regs_hold_ack_valid),
      .regs_hold_ack_qpn  (regs_hold_ack_qpn),
      .block_valid        (block_valid),
      .block_qpn          (block_qpn),
      .block_set          (block_set),
      .block_read         (block_read),
      .rtx_blocked        (rtx_blocked),
      .read_gate_valid    (read_gate_valid),
      .read_gate_qpn      (read_gate_qpn),
      .credit_ret_valid   (credit_ret_valid),
      .credit_ret         (credit_ret),
      .cred_req_valid     (cred_req_valid),
      .cred_req           (cred_req),
      .cred_rsp_valid     (cred_rsp_valid),
      .cred_rsp           (cred_rsp),
      .credit_free        (credit_free)
  );

  assign wrr_ram_enable = u_sched.lookup_valid | u_sched.wrr_we;
  assign grant_taken    = u_sched.grant_packet;

endmodule
