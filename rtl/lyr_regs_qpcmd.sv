// =============================================================================
// lyr_regs_qpcmd.sv : QP command engine of the register block
// =============================================================================

module lyr_regs_qpcmd
  import lyr_pkg::*;
#(
    parameter type ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type sched_cfg_t = lyr_pkg::sched_cfg_t,
    parameter type rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type qpc_rsp_t   = lyr_pkg::qpc_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // command from the register window
    input  logic                start,
    input  qp_cmd_e             start_cmd,
    input  logic    [QPN_W-1:0] start_qpn,
    input  logic    [      2:0] start_state,
    input  qpc_t                image,
    output logic                busy,
    output logic                done,

    // READ result into QP_DATA
    output logic data_load,
    output qpc_t data_word,

    // fan-out
    output logic       ring_cfg_valid,
    output ring_cfg_t  ring_cfg,
    input  logic       ring_cfg_ready,
    output logic       sched_cfg_valid,
    output sched_cfg_t sched_cfg,
    output logic       rtx_cfg_valid,
    output rtx_cfg_t   rtx_cfg,
    input  logic       rtx_cfg_ready,
    input  logic       rtx_cfg_applied,

    // hold
    output logic                  hold_valid,
    output hold_req_t             hold,
    input  logic                  hold_ack_valid,
    input  logic      [QPN_W-1:0] hold_ack_qpn,

    // QP context store client
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp
);

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_HOLD,
    CMD_ACK_WAIT,
    CMD_READ_REQ,
    CMD_READ_WAIT,
    CMD_WRITE_REQ,
    CMD_RING,
    CMD_CFG,
    CMD_RELEASE
  } cmd_state_e;

  localparam int CSUM_STEPS = 9;
  localparam int STEP_W = $clog2(CSUM_STEPS + 1);

  cmd_state_e             state;
  qp_cmd_e                cmd;
  logic       [QPN_W-1:0] qpn;
  logic       [      2:0] new_state;
  qpc_t                   work;
  logic                   sched_sent;
  logic                   rtx_sent;

  assign busy = state != CMD_IDLE;
  assign done = state == CMD_RELEASE;

  // ===========================================================================
  // IPv4 partial checksum
  // ===========================================================================

  // Seven terms and two folds, one 17-bit add per cycle. The carry out of
  // each add goes in as the carry of the next one.
  logic [STEP_W-1:0] csum_step;
  logic [      16:0] csum_acc;
  logic [      16:0] csum_next;
  logic [      15:0] csum_term;
  logic              csum_done;

  always_comb begin
    unique case (csum_step)
      STEP_W'(0): csum_term = {8'h45, work.tos};
      STEP_W'(1): csum_term = 16'h4000;
      STEP_W'(2): csum_term = {8'h00, IP_PROTO_UDP};
      STEP_W'(3): csum_term = work.src_ip[31:16];
      STEP_W'(4): csum_term = work.src_ip[15:0];
      STEP_W'(5): csum_term = work.dst_ip[31:16];
      STEP_W'(6): csum_term = work.dst_ip[15:0];
      default:    csum_term = '0;
    endcase
  end

  assign csum_done = csum_step == STEP_W'(CSUM_STEPS);
  assign csum_next = {1'b0, csum_acc[15:0]} + {1'b0, csum_term} + {16'b0, csum_acc[16]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_step <= STEP_W'(CSUM_STEPS);
      csum_acc  <= '0;
    end else if (start && start_cmd == QPCMD_WRITE) begin
      csum_step <= '0;
      csum_acc  <= '0;
    end else if (!csum_done) begin
      csum_step <= csum_step + 1'b1;
      csum_acc  <= csum_next;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic rsp_match;

  assign rsp_match = qpc_rsp_valid && qpc_rsp.qpn == qpn;

  // The move of a MODIFY to ERROR or RESET writes the new state itself, after
  // any recovery of the QP that holds the retransmit unit, so the command
  // makes no context access that such a recovery could overtake.
  logic is_move;
  logic [2:0] cfg_state;

  assign is_move   = cmd == QPCMD_MODIFY && (new_state == QPS_ERROR || new_state == QPS_RESET);
  assign cfg_state = (cmd == QPCMD_MODIFY) ? new_state : work.state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= CMD_IDLE;
      cmd        <= QPCMD_NONE;
      qpn        <= '0;
      new_state  <= '0;
      sched_sent <= 1'b0;
      rtx_sent   <= 1'b0;
    end else begin
      unique case (state)
        CMD_IDLE: begin
          if (start) begin
            state     <= CMD_HOLD;
            cmd       <= start_cmd;
            qpn       <= start_qpn;
            new_state <= start_state;
          end
        end
        CMD_HOLD:     state <= CMD_ACK_WAIT;
        CMD_ACK_WAIT: begin
          if (hold_ack_valid && hold_ack_qpn == qpn) begin
            if (cmd == QPCMD_WRITE) state <= CMD_WRITE_REQ;
            else if (is_move) state <= CMD_CFG;
            else state <= CMD_READ_REQ;
          end
        end
        CMD_READ_REQ: if (qpc_req_ready) state <= CMD_READ_WAIT;
        CMD_READ_WAIT: begin
          if (rsp_match) state <= (cmd == QPCMD_READ) ? CMD_RELEASE : CMD_WRITE_REQ;
        end
        CMD_WRITE_REQ: begin
          if (qpc_req_valid && qpc_req_ready) begin
            state <= (cmd == QPCMD_WRITE) ? CMD_RING : CMD_CFG;
          end
        end
        CMD_RING:     if (ring_cfg_ready) state <= CMD_CFG;
        // The hold and busy stay until the retransmit unit has applied the
        // record, so the next command cannot start while a move waits there.
        CMD_CFG: begin
          sched_sent <= 1'b1;
          if (rtx_cfg_ready) rtx_sent <= 1'b1;
          if (rtx_sent && rtx_cfg_applied) begin
            state      <= CMD_RELEASE;
            sched_sent <= 1'b0;
            rtx_sent   <= 1'b0;
          end
        end
        CMD_RELEASE:  state <= CMD_IDLE;
        default:      state <= CMD_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Context word
  // ===========================================================================

  // A WRITE starts from the image with the send position reset. A MODIFY to
  // INIT, RTR or RTS starts from the stored word with the new state, and
  // writes back only the half that holds the state, because a rewind of the QP
  // can write the send half between the read and the write.
  always_ff @(posedge clk) begin
    if (state == CMD_IDLE && start && start_cmd == QPCMD_WRITE) begin
      work              <= image;
      work.send.msg_ofs <= '0;
      work.send.sge_idx <= '0;
      work.send.sge_ofs <= '0;
      work.send.replay  <= 1'b0;
      work.send.horizon <= '0;
    end
    if (state == CMD_READ_WAIT && rsp_match && cmd == QPCMD_MODIFY) begin
      work       <= qpc_t'(qpc_rsp.rdata);
      work.state <= new_state;
    end
    if (csum_step == STEP_W'(CSUM_STEPS - 1)) work.ip_csum_part <= csum_next[15:0];
  end

  assign data_load = state == CMD_READ_WAIT && rsp_match && cmd == QPCMD_READ;
  assign data_word = qpc_t'(qpc_rsp.rdata);

  // ===========================================================================
  // Requests and fan-out
  // ===========================================================================

  always_comb begin
    hold       = '0;
    hold.qpn   = qpn;
    hold.set   = state == CMD_HOLD;
    hold_valid = state == CMD_HOLD || state == CMD_RELEASE;
  end

  always_comb begin
    qpc_req       = '0;
    qpc_req.qpn   = qpn;
    qpc_req.op    = (state == CMD_WRITE_REQ) ? QPC_WRITE : QPC_READ;
    qpc_req.part  = (cmd == QPCMD_MODIFY) ? QPC_PART_STATE : QPC_PART_ALL;
    qpc_req.wdata = work;
    qpc_req_valid = state == CMD_READ_REQ || (state == CMD_WRITE_REQ && csum_done);
  end

  always_comb begin
    ring_cfg           = '0;
    ring_cfg.qpn       = qpn;
    ring_cfg.base      = work.ring_base;
    ring_cfg.log_size  = work.ring_log_size;
    ring_cfg.start_idx = work.send.wqe_idx;
    ring_cfg_valid     = state == CMD_RING;
  end

  always_comb begin
    sched_cfg           = '0;
    sched_cfg.qpn       = qpn;
    sched_cfg.weight    = work.weight;
    sched_cfg.weight_wr = cmd == QPCMD_WRITE;
    sched_cfg.blocked   = cfg_state != QPS_RTS;
    sched_cfg_valid     = state == CMD_CFG && !sched_sent;
  end

  always_comb begin
    rtx_cfg           = '0;
    rtx_cfg.qpn       = qpn;
    rtx_cfg.modify    = cmd == QPCMD_MODIFY;
    rtx_cfg.cqn       = work.cqn;
    rtx_cfg.pmtu      = work.pmtu;
    rtx_cfg.timeout   = work.timeout;
    rtx_cfg.retry_cnt = work.retry_cnt;
    rtx_cfg.rnr_retry = work.rnr_retry;
    rtx_cfg.max_rd    = work.max_rd;
    rtx_cfg.psn       = work.send.psn;
    rtx_cfg.state     = cfg_state;
    rtx_cfg_valid     = state == CMD_CFG && !rtx_sent;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == CMD_IDLE)
  else $error("lyr_regs_qpcmd: command started while busy");
  a_qpc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qpc_req_valid && !qpc_req_ready |=> qpc_req_valid && $stable(
      qpc_req
  ))
  else $error("lyr_regs_qpcmd: context request changed while stalled");
  a_move_no_access :
  assert property (@(posedge clk) disable iff (!rst_n) is_move && state != CMD_IDLE |-> !qpc_req_valid)
  else $error("lyr_regs_qpcmd: MODIFY of QP %0d to ERROR or RESET accessed the context", qpn);
  a_modify_state_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      qpc_req_valid && qpc_req.op == QPC_WRITE
      |-> qpc_req.part == (cmd == QPCMD_MODIFY ? QPC_PART_STATE : QPC_PART_ALL))
  else $error("lyr_regs_qpcmd: context write of QP %0d replaces the wrong half", qpn);
  a_ring_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ring_cfg_valid && !ring_cfg_ready |=> ring_cfg_valid && $stable(
      ring_cfg
  ))
  else $error("lyr_regs_qpcmd: ring configuration changed while stalled");
  a_rtx_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rtx_cfg_valid && !rtx_cfg_ready |=> rtx_cfg_valid && $stable(
      rtx_cfg
  ))
  else $error("lyr_regs_qpcmd: retransmit configuration changed while stalled");
  a_applied_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtx_cfg_applied |-> state == CMD_CFG && rtx_sent)
  else $error("lyr_regs_qpcmd: configuration applied that was not sent");
  a_sched_cfg_once :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cfg_valid |=> !sched_cfg_valid)
  else $error("lyr_regs_qpcmd: scheduler configuration sent twice");
  a_csum_folded :
  assert property (@(posedge clk) disable iff (!rst_n) csum_done |-> !csum_acc[16])
  else $error("lyr_regs_qpcmd: checksum carry left after the folds");
`endif

endmodule
