// =============================================================================
// lyr_regs.sv : APB registers, doorbells and QP commands
// =============================================================================

module lyr_regs
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      doorbell_t  = lyr_pkg::doorbell_t,
    parameter type      ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type      sched_cfg_t = lyr_pkg::sched_cfg_t,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      qpc_req_t   = lyr_pkg::qpc_req_t,
    parameter type      qpc_rsp_t   = lyr_pkg::qpc_rsp_t,
    parameter type      stat_ev_t   = lyr_regs_pkg::stat_ev_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    output glb_cfg_t                      glb_cfg,
    output logic     [ACKREQ_LOG_MAX-1:0] ackreq_mask,

    // doorbells
    output logic      db_valid,
    output doorbell_t db,
    input  logic      db_ready,

    // QP command fan-out
    output logic       ring_cfg_valid,
    output ring_cfg_t  ring_cfg,
    input  logic       ring_cfg_ready,
    output logic       sched_cfg_valid,
    output sched_cfg_t sched_cfg,
    output logic       rtx_cfg_valid,
    output rtx_cfg_t   rtx_cfg,
    input  logic       rtx_cfg_ready,
    input  logic       rtx_cfg_applied,

    // hold of a QP during a command
    output logic                  hold_valid,
    output hold_req_t             hold,
    input  logic                  hold_ack_valid,
    input  logic      [QPN_W-1:0] hold_ack_qpn,

    // QP context store client
    output logic     qpc_req_valid,
    output qpc_req_t qpc_req,
    input  logic     qpc_req_ready,
    input  logic     qpc_rsp_valid,
    input  qpc_rsp_t qpc_rsp,

    // CQ table
    input  logic      [CQN_W-1:0] cq_sel,
    output cq_state_t             cq_state,
    input  logic                  cq_adv_valid,
    input  logic      [CQN_W-1:0] cq_adv_cqn,

    // status and events
    input logic     [       CRED_W-1:0] credit_free,
    input logic     [              6:0] rsp_free,
    input logic                         cq_stall,
    input logic                         ev_frame,
    input logic     [FRAME_BYTES_W-1:0] ev_frame_bytes,
    input logic                         ev_qpc_access,
    input logic                         ev_rec_drop,
    input stat_ev_t                     stat_ev,

    output logic irq
);

  localparam int NUM_CQ = CFG.num_cq;
  localparam int DATA_WORDS = QPC_W / APB_DATA_W;
  localparam int DATA_SEL_W = $clog2(DATA_WORDS);
  localparam int CQ_BASE_LSB = 5;
  localparam int CQ_FIELD_W = 3;
  localparam int CQ_SIZE_W = 5;
  localparam int DB_DEPTH = 8;

  // ===========================================================================
  // APB transfer
  // ===========================================================================

  reg_word_t                  word;
  logic                       write;
  logic      [APB_DATA_W-1:0] wdata;
  logic                       access;
  logic                       setup_seen;
  logic                       psel_seen;
  logic                       fresh;
  logic                       first;
  logic                       in_map;
  logic                       wr;
  logic                       rd;
  logic                       db_hit;
  logic                       cmd_hit;
  logic                       data_hit;
  logic                       cq_hit;
  logic                       db_stall;
  logic                       complete;
  logic                       error;
  logic                       cmd_busy;
  logic                       cmd_known;
  logic                       cmd_start;
  logic                       cmd_done;
  logic                       db_push;
  logic                       db_push_ready;
  logic      [APB_DATA_W-1:0] read_data;

  // The request is decoded from a copy taken one cycle earlier, so that the
  // decode and the read mux start at flops rather than at the ports. APB holds
  // paddr, pwrite and pwdata from the setup phase through the access phase
  // (a_apb_stable), so the copy is the current request in every access cycle.
  // It is not reset, so it also follows an access held through reset.
  always_ff @(posedge clk) begin
    word  <= paddr[APB_ADDR_W-1:2];
    write <= pwrite;
    wdata <= pwdata;
  end

  // Writes and read data are enabled by first, which comes from flops,
  // because psel and penable arrive late and would otherwise drive every
  // writable flop. The cycle after a setup phase is the first access cycle,
  // and so is the first cycle after reset if psel was high at its end.
  always_ff @(posedge clk) psel_seen <= psel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
      fresh      <= 1'b1;
    end else begin
      setup_seen <= psel && !penable;
      fresh      <= 1'b0;
    end
  end

  assign first    = setup_seen || (fresh && psel_seen);
  assign access   = psel && penable && !pready;
  assign in_map   = word < REG_END;
  assign wr       = first && write && in_map;
  assign rd       = access && !write && in_map;
  assign db_hit   = word == REG_DOORBELL;
  assign cmd_hit  = word == REG_QP_CMD;
  assign data_hit = word[REG_WORD_W-1:DATA_SEL_W] == REG_QP_DATA[REG_WORD_W-1:DATA_SEL_W];
  assign cq_hit   = word >= REG_CQ;

  // a doorbell write waits in its access phase while the queue is full
  assign db_stall = access && write && in_map && db_hit && !db_push_ready;
  assign complete = access && !db_stall;
  assign error    = !in_map || (write && cmd_hit && (cmd_busy || !cmd_known));
  assign db_push  = access && write && in_map && db_hit && db_push_ready;

  // pready resets low, so nothing is accepted while the block is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
    end else begin
      pready  <= complete;
      pslverr <= complete && error;
      if (first) prdata <= (write || !in_map) ? '0 : read_data;
    end
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic                    enable;
  logic [            47:0] src_mac;
  logic [             7:0] ttl;
  logic [            15:0] prescale;
  logic [ACKREQ_LOG_W-1:0] ackreq_log;
  logic [ACKREQ_LOG_W-1:0] ackreq_log_in;
  logic [  APB_DATA_W-1:0] qp_data       [DATA_WORDS];
  logic                    data_load;
  qpc_t                    data_word;

  // intervals past the PSN credits are stored as the longest one
  assign ackreq_log_in = (wdata[ACKREQ_LOG_W-1:0] > ACKREQ_LOG_W'(ACKREQ_LOG_MAX))
      ? ACKREQ_LOG_W'(ACKREQ_LOG_MAX) : wdata[ACKREQ_LOG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable     <= 1'b0;
      src_mac    <= '0;
      ttl        <= TTL_RESET;
      prescale   <= PRESCALE_RESET;
      ackreq_log <= '0;
    end else if (wr) begin
      unique case (word)
        REG_CTRL:            enable <= wdata[0];
        REG_SRC_MAC_LO:      src_mac[31:0] <= wdata;
        REG_SRC_MAC_HI:      src_mac[47:32] <= wdata[15:0];
        REG_IP_TTL:          ttl <= wdata[7:0];
        REG_TICK_PRESCALE:   prescale <= wdata[15:0];
        REG_ACKREQ_INTERVAL: ackreq_log <= ackreq_log_in;
        default:             ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < DATA_WORDS; index++) qp_data[index] <= '0;
    end else begin
      for (int index = 0; index < DATA_WORDS; index++) begin
        if (data_load) qp_data[index] <= data_word[index*APB_DATA_W+:APB_DATA_W];
        else if (wr && data_hit && word[DATA_SEL_W-1:0] == DATA_SEL_W'(index)) begin
          qp_data[index] <= wdata;
        end
      end
    end
  end

  always_comb begin
    glb_cfg          = '0;
    glb_cfg.enable   = enable;
    glb_cfg.src_mac  = src_mac;
    glb_cfg.ttl      = ttl;
    glb_cfg.prescale = prescale;
  end

  // PSN bits that must all be ones for an interval AckReq
  always_comb begin
    for (int bit_index = 0; bit_index < ACKREQ_LOG_MAX; bit_index++) begin
      if (ackreq_log == '0) ackreq_mask[bit_index] = bit_index < ACKREQ_LOG_RULE;
      else ackreq_mask[bit_index] = ACKREQ_LOG_W'(bit_index) < ackreq_log;
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [INT_CAUSES-1:0] int_status;
  logic [INT_CAUSES-1:0] int_enable;
  logic [INT_CAUSES-1:0] int_events;
  logic [INT_CAUSES-1:0] int_clear;

  assign int_events[INT_CQ_STALL] = cq_stall;
  assign int_events[INT_REC_DROP] = ev_rec_drop;
  assign int_events[INT_ACK_DROP] = stat_ev.drop_window || stat_ev.drop_state;
  assign int_events[INT_NAK] = stat_ev.nak_seq || stat_ev.nak_rnr || stat_ev.nak_remote_access
      || stat_ev.nak_invalid_req || stat_ev.nak_remote_op;
  assign int_events[INT_TIMEOUT] = stat_ev.timeout;
  assign int_events[INT_QP_ERROR] = stat_ev.err_valid;
  assign int_events[INT_CMD_DONE] = cmd_done;

  assign int_clear = (wr && word == REG_INT_STATUS) ? wdata[INT_CAUSES-1:0] : '0;

  // an event in the cycle of the clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      int_enable <= '0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_events;
      if (wr && word == REG_INT_ENABLE) int_enable <= wdata[INT_CAUSES-1:0];
    end
  end

  assign irq = |(int_status & int_enable);

  // ===========================================================================
  // CQ table
  // ===========================================================================

  logic      [     CQN_W-1:0] cq_index;
  cq_field_e                  cq_field;
  logic      [63:CQ_BASE_LSB] cq_base    [NUM_CQ];
  logic      [ CQ_SIZE_W-1:0] cq_log_size[NUM_CQ];
  logic      [    WIDX_W-1:0] cq_pi      [NUM_CQ];
  logic      [    WIDX_W-1:0] cq_ci      [NUM_CQ];
  logic                       cq_phase   [NUM_CQ];
  logic      [    NUM_CQ-1:0] cq_last;

  assign cq_index = word[CQN_W+CQ_FIELD_W-1:CQ_FIELD_W];
  assign cq_field = cq_field_e'(word[CQ_FIELD_W-1:0]);

  // Each CQ tests its own producer index for the last slot of its ring, so an
  // advance selects nothing before it. The phase flips when that slot is left.
  always_comb begin
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      cq_last[cq] = 1'b1;
      for (int bit_index = 0; bit_index < WIDX_W; bit_index++) begin
        if (CQ_SIZE_W'(bit_index) < cq_log_size[cq]) cq_last[cq] &= cq_pi[cq][bit_index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int cq = 0; cq < NUM_CQ; cq++) begin
        cq_base[cq]     <= '0;
        cq_log_size[cq] <= CQ_LOG_SIZE_RESET;
        cq_pi[cq]       <= '0;
        cq_ci[cq]       <= '0;
        cq_phase[cq]    <= 1'b1;
      end
    end else begin
      for (int cq = 0; cq < NUM_CQ; cq++) begin
        if (cq_adv_valid && cq_adv_cqn == CQN_W'(cq)) begin
          cq_pi[cq] <= cq_pi[cq] + 1'b1;
          if (cq_last[cq]) cq_phase[cq] <= !cq_phase[cq];
        end
      end

      // a LOG_SIZE write in the same cycle wins over the advance
      if (wr && cq_hit) begin
        unique case (cq_field)
          CQ_BASE_LO: cq_base[cq_index][31:CQ_BASE_LSB] <= wdata[31:CQ_BASE_LSB];
          CQ_BASE_HI: cq_base[cq_index][63:32] <= wdata;
          CQ_LOG_SIZE: begin
            cq_log_size[cq_index] <= wdata[CQ_SIZE_W-1:0];
            cq_pi[cq_index]       <= '0;
            cq_ci[cq_index]       <= '0;
            cq_phase[cq_index]    <= 1'b1;
          end
          CQ_CI:      cq_ci[cq_index] <= wdata[WIDX_W-1:0];
          default:    ;
        endcase
      end
    end
  end

  always_comb begin
    cq_state          = '0;
    cq_state.base     = {cq_base[cq_sel], {CQ_BASE_LSB{1'b0}}};
    cq_state.log_size = cq_log_size[cq_sel];
    cq_state.pi       = cq_pi[cq_sel];
    cq_state.ci       = cq_ci[cq_sel];
    cq_state.phase    = cq_phase[cq_sel];
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  localparam int CQ_FIELDS = int'(CQ_PI) + 1;

  logic      [    NUM_CQ-1:0] cq_hot;
  logic      [ CQ_FIELDS-1:0] field_hot;
  logic      [DATA_WORDS-1:0] data_hot;
  reg_word_t                  next_word;
  logic      [APB_DATA_W-1:0] cq_value    [CQ_FIELDS];
  logic      [APB_DATA_W-1:0] cq_read;
  logic      [APB_DATA_W-1:0] data_read;
  logic      [APB_DATA_W-1:0] global_read;
  logic      [APB_DATA_W-1:0] stats_read;
  logic      [APB_DATA_W-1:0] status;

  // The CQ table and QP_DATA are read through one-hot selects decoded from
  // paddr with the request copy, so that no address bit fans out across the
  // wide mux. Each window reads zero when it is not addressed, and the
  // windows are ORed together.
  assign next_word = paddr[APB_ADDR_W-1:2];

  always_ff @(posedge clk) begin
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      cq_hot[cq] <= next_word >= REG_CQ && next_word[CQN_W+CQ_FIELD_W-1:CQ_FIELD_W] == CQN_W'(cq);
    end
    for (int field = 0; field < CQ_FIELDS; field++) begin
      field_hot[field] <= next_word[CQ_FIELD_W-1:0] == CQ_FIELD_W'(field);
    end
    for (int index = 0; index < DATA_WORDS; index++) begin
      data_hot[index] <= next_word[REG_WORD_W-1:DATA_SEL_W] == REG_QP_DATA[REG_WORD_W-1:DATA_SEL_W]
          && next_word[DATA_SEL_W-1:0] == DATA_SEL_W'(index);
    end
  end

  always_comb begin
    cq_read = '0;
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      cq_value[CQ_BASE_LO]  = {cq_base[cq][31:CQ_BASE_LSB], {CQ_BASE_LSB{1'b0}}};
      cq_value[CQ_BASE_HI]  = cq_base[cq][63:32];
      cq_value[CQ_LOG_SIZE] = APB_DATA_W'(cq_log_size[cq]);
      cq_value[CQ_CI]       = APB_DATA_W'(cq_ci[cq]);
      cq_value[CQ_PI]       = APB_DATA_W'({cq_phase[cq], cq_pi[cq]});
      for (int field = 0; field < CQ_FIELDS; field++) begin
        cq_read |= cq_value[field] & {APB_DATA_W{cq_hot[cq] && field_hot[field]}};
      end
    end
  end

  always_comb begin
    data_read = '0;
    for (int index = 0; index < DATA_WORDS; index++) begin
      data_read |= qp_data[index] & {APB_DATA_W{data_hot[index]}};
    end
  end

  always_comb begin
    status                     = '0;
    status[STATUS_CQ_STALL]    = cq_stall;
    status[STATUS_QP_CMD_BUSY] = cmd_busy;
    status[STATUS_DB_FULL]     = !db_push_ready;
  end

  always_comb begin
    unique case (word)
      REG_ID:              global_read = LYR_ID_VALUE;
      REG_VERSION:         global_read = LYR_VERSION_VALUE;
      REG_CTRL:            global_read = APB_DATA_W'(enable);
      REG_STATUS:          global_read = status;
      REG_SRC_MAC_LO:      global_read = src_mac[31:0];
      REG_SRC_MAC_HI:      global_read = APB_DATA_W'(src_mac[47:32]);
      REG_IP_TTL:          global_read = APB_DATA_W'(ttl);
      REG_TICK_PRESCALE:   global_read = APB_DATA_W'(prescale);
      REG_CREDIT_FREE:     global_read = APB_DATA_W'(credit_free);
      REG_RSP_FREE:        global_read = APB_DATA_W'(rsp_free);
      REG_INT_STATUS:      global_read = APB_DATA_W'(int_status);
      REG_INT_ENABLE:      global_read = APB_DATA_W'(int_enable);
      REG_ACKREQ_INTERVAL: global_read = APB_DATA_W'(ackreq_log);
      REG_QP_CMD_STATUS:   global_read = APB_DATA_W'(cmd_busy);
      default:             global_read = '0;
    endcase
  end

  assign read_data = cq_read | data_read | global_read | stats_read;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic stats_pending;

  lyr_regs_stats #(
      .stat_ev_t(stat_ev_t)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .pending       (stats_pending),
      .ev_frame      (ev_frame),
      .ev_frame_bytes(ev_frame_bytes),
      .ev_qpc_access (ev_qpc_access),
      .ev_rec_drop   (ev_rec_drop),
      .ev_cmpl       (cq_adv_valid),
      .stat_ev       (stat_ev),
      .rd            (rd),
      .wr            (wr),
      .word          (word),
      .wdata         (wdata),
      .rdata         (stats_read)
  );

  // ===========================================================================
  // Doorbell queue
  // ===========================================================================

  doorbell_t                          db_in;
  logic      [$clog2(DB_DEPTH+1)-1:0] db_count_unused;

  always_comb begin
    db_in     = '0;
    db_in.qpn = wdata[16+:QPN_W];
    db_in.pi  = wdata[WIDX_W-1:0];
  end

  lyr_fifo #(
      .T    (doorbell_t),
      .DEPTH(DB_DEPTH)
  ) u_db_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_push),
      .in_data  (db_in),
      .in_ready (db_push_ready),
      .out_valid(db_valid),
      .out_data (db),
      .out_ready(db_ready),
      .count    (db_count_unused)
  );

  // ===========================================================================
  // QP commands
  // ===========================================================================

  qp_cmd_e cmd_code;
  qpc_t    image;

  assign cmd_code  = qp_cmd_e'(wdata[19:16]);
  assign cmd_known = cmd_code == QPCMD_WRITE || cmd_code == QPCMD_READ || cmd_code == QPCMD_MODIFY;
  assign cmd_start = wr && cmd_hit && !cmd_busy && cmd_known;

  always_comb begin
    for (int index = 0; index < DATA_WORDS; index++) begin
      image[index*APB_DATA_W+:APB_DATA_W] = qp_data[index];
    end
  end

  lyr_regs_qpcmd #(
      .ring_cfg_t (ring_cfg_t),
      .sched_cfg_t(sched_cfg_t),
      .rtx_cfg_t  (rtx_cfg_t),
      .qpc_req_t  (qpc_req_t),
      .qpc_rsp_t  (qpc_rsp_t)
  ) u_qpcmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_start),
      .start_cmd      (cmd_code),
      .start_qpn      (wdata[QPN_W-1:0]),
      .start_state    (wdata[26:24]),
      .image          (image),
      .busy           (cmd_busy),
      .done           (cmd_done),
      .data_load      (data_load),
      .data_word      (data_word),
      .ring_cfg_valid (ring_cfg_valid),
      .ring_cfg       (ring_cfg),
      .ring_cfg_ready (ring_cfg_ready),
      .sched_cfg_valid(sched_cfg_valid),
      .sched_cfg      (sched_cfg),
      .rtx_cfg_valid  (rtx_cfg_valid),
      .rtx_cfg        (rtx_cfg),
      .rtx_cfg_ready  (rtx_cfg_ready),
      .rtx_cfg_applied(rtx_cfg_applied),
      .hold_valid     (hold_valid),
      .hold           (hold),
      .hold_ack_valid (hold_ack_valid),
      .hold_ack_qpn   (hold_ack_qpn),
      .qpc_req_valid  (qpc_req_valid),
      .qpc_req        (qpc_req),
      .qpc_req_ready  (qpc_req_ready),
      .qpc_rsp_valid  (qpc_rsp_valid),
      .qpc_rsp        (qpc_rsp)
  );

  // ===========================================================================
  // Activity
  // ===========================================================================

  logic unused_apb;

  assign unused_apb = ^{pstrb, pprot, paddr[1:0]};

  // A stall edge must reach INT_STATUS, so it keeps the clock running until
  // it is recorded.
  assign active = psel || pready || cmd_busy || db_valid || stats_pending
      || (cq_stall && !int_status[INT_CQ_STALL]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("lyr_regs: APB request changed in its access phase");
  a_read_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cq_hot == NUM_CQ'(cq_hit) << cq_index
                   && field_hot == CQ_FIELDS'(1) << word[CQ_FIELD_W-1:0]
                   && data_hot == DATA_WORDS'(data_hit) << word[DATA_SEL_W-1:0])
  else $error("lyr_regs: read selects differ from the address");
  a_first_access :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> access)
  else $error("lyr_regs: no access phase after the setup phase");
  a_pready_single :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("lyr_regs: pready held for two cycles");
  a_pslverr_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("lyr_regs: pslverr without pready");
  a_db_push :
  assert property (@(posedge clk) disable iff (!rst_n) db_push |-> db_push_ready)
  else $error("lyr_regs: doorbell pushed into a full queue");
  a_db_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   db_valid && !db_ready |=> db_valid && $stable(
      db
  ))
  else $error("lyr_regs: doorbell changed while stalled");
  a_ackreq_range :
  assert property (@(posedge clk) disable iff (!rst_n) ackreq_log <= ACKREQ_LOG_W'(ACKREQ_LOG_MAX))
  else $error("lyr_regs: AckReq interval above the longest");
  a_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_busy)
  else $error("lyr_regs: QP command still busy after it finished");
`endif

endmodule
