// =============================================================================
// lyr_rtx_pick.sv : retransmit pick stage, record choice and interlocks
// =============================================================================

module lyr_rtx_pick
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter lyr_cfg_t CFG         = LYR_CFG,
    parameter type      rtx_cfg_t   = lyr_pkg::rtx_cfg_t,
    parameter type      issue_rec_t = lyr_pkg::issue_rec_t,
    parameter type      ack_rec_t   = lyr_pkg::ack_rec_t,
    parameter type      rd_err_t    = lyr_pkg::rd_err_t,
    parameter type      tmr_fire_t  = lyr_pkg::tmr_fire_t,
    parameter type      hold_req_t  = lyr_pkg::hold_req_t,
    parameter type      rec_t       = logic
) (
    input  logic clk,
    input  logic rst_n,
    output logic queued,

    input  logic     rtx_cfg_valid,
    input  rtx_cfg_t rtx_cfg,
    output logic     rtx_cfg_ready,
    output logic     rtx_cfg_applied,

    input  logic       iss_valid,
    input  issue_rec_t iss,
    output logic       iss_ready,

    input  logic     ack_valid,
    input  ack_rec_t ack,
    output logic     ack_ready,

    input  logic    rd_err_valid,
    input  rd_err_t rd_err,
    output logic    rd_err_ready,

    input  logic      tmr_fire_valid,
    input  tmr_fire_t tmr_fire,
    output logic      tmr_fire_ready,

    input  logic             flush_rec_valid,
    input  logic [QPN_W-1:0] flush_rec_qpn,
    output logic             flush_rec_ready,

    input logic cq_stall,
    input logic room,
    input logic cmpl_room,
    input logic entry_avail,

    // queue heads and pops
    output rtx_cfg_t   cfg_head,
    output issue_rec_t iss_head,
    input  logic       ack_cancel,

    // records in flight
    input logic               a_valid,
    input logic   [QPN_W-1:0] a_qpn,
    input logic               a_entry,
    input logic               a_bound,
    input logic               b1_valid,
    input logic   [QPN_W-1:0] b1_qpn,
    input logic               c_valid,
    input logic   [QPN_W-1:0] c_qpn,
    input logic               c_extend,
    input logic               c_bound,
    input logic               b_valid,
    input logic   [QPN_W-1:0] b_qpn,
    input state_e             state,
    input logic   [QPN_W-1:0] row_key,
    input logic               fin_valid,
    input logic   [QPN_W-1:0] fin_key,
    input logic               walk_skip,
    input logic               walk_more,
    input logic               walk_deciding,
    input logic               walk_loading,
    input logic               early_sent,
    input logic               implied_set,
    input logic               c_write,
    input job_e               c_job,
    input job_e               job,
    input logic               decide_done,
    input logic               finish_go,
    input job_e               fin_job,
    input logic               nak_pass,

    // choice
    output logic             take_append,
    output logic             take_extend,
    output logic             take_live,
    output logic             take_other,
    output logic             take_flush,
    output logic             take_ack,
    output logic             take_junk,
    output logic             take_row,
    output logic [QPN_W-1:0] pick_qpn,
    output rec_t             pick_rec,

    // recovery source and hold
    output logic                  hold_valid,
    output hold_req_t             hold,
    output logic                  hold_busy,
    output logic                  hold_held,
    output logic      [QPN_W-1:0] hold_qpn
);

  localparam int ISS_DEPTH = 8;
  localparam int ACK_DEPTH = 8;
  localparam int CFG_DEPTH = 2;

  logic            ready_en;
  logic            pipe_empty;
  logic            take_cfg;
  logic            take_rec;
  logic            take_fire;
  logic            pick_enable;
  logic            solo;
  logic            cfg_head_valid;
  logic            iss_head_valid;
  logic            ack_head_valid;
  ack_rec_t        ack_head;
  ack_rec_t        ack_next;
  rd_err_t         err_head;
  tmr_fire_t       fire_head;
  logic            iss_free;
  logic            ack_free_lane;
  logic            ack_implied;
  job_e            pick_job;
  logic            rec_cfg;
  logic            rec_err;
  logic            rec_fire;
  logic            rec_nak;
  logic      [1:0] ack_pops;
  logic            cfg_pop;
  logic            err_pop;
  logic            fire_pop;

  // ===========================================================================
  // Record choice
  // ===========================================================================

  assign pipe_empty = !a_valid && !c_valid && !b_valid && !b1_valid && state == ST_IDLE
      && !fin_valid;

  // A record that runs alone stops every pick until the pipeline is empty.
  assign pick_enable = ready_en && !(solo && !pipe_empty);
  assign take_row = take_append || take_extend || take_live || take_cfg || take_ack || take_rec
      || take_fire || take_flush;

  always_comb begin
    pick_job = JOB_ACK;
    if (take_cfg) pick_job = JOB_CONFIG;
    else if (take_append) pick_job = JOB_APPEND;
    else if (take_extend) pick_job = JOB_EXTEND;
    else if (take_rec) pick_job = JOB_REC;
    else if (take_fire) pick_job = JOB_FIRE;
    else if (take_flush) pick_job = JOB_FLUSH;
    else if (take_live) pick_job = JOB_LIVE;
  end

  lyr_rtx_select #(
      .CFG        (CFG),
      .rtx_cfg_t  (rtx_cfg_t),
      .issue_rec_t(issue_rec_t),
      .ack_rec_t  (ack_rec_t),
      .rd_err_t   (rd_err_t),
      .tmr_fire_t (tmr_fire_t),
      .hold_req_t (hold_req_t),
      .ISS_DEPTH  (ISS_DEPTH),
      .ACK_DEPTH  (ACK_DEPTH),
      .CFG_DEPTH  (CFG_DEPTH)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready_en       (ready_en),
      .queued         (queued),
      .rtx_cfg_valid  (rtx_cfg_valid),
      .rtx_cfg        (rtx_cfg),
      .rtx_cfg_ready  (rtx_cfg_ready),
      .rtx_cfg_applied(rtx_cfg_applied),
      .iss_valid      (iss_valid),
      .iss            (iss),
      .iss_ready      (iss_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .rd_err_valid   (rd_err_valid),
      .rd_err         (rd_err),
      .rd_err_ready   (rd_err_ready),
      .fire_valid     (tmr_fire_valid),
      .fire           (tmr_fire),
      .fire_ready     (tmr_fire_ready),
      .cfg_head_valid (cfg_head_valid),
      .cfg_head       (cfg_head),
      .cfg_pop        (cfg_pop),
      .iss_head_valid (iss_head_valid),
      .iss_head       (iss_head),
      .ack_head_valid (ack_head_valid),
      .ack_head       (ack_head),
      .ack_next       (ack_next),
      .ack_pops       (ack_pops),
      .ack_cancel     (ack_cancel),
      .err_head       (err_head),
      .err_pop        (err_pop),
      .fire_head      (fire_head),
      .fire_pop       (fire_pop),
      .pick           (pick_enable),
      .pipe_empty     (pipe_empty),
      .iss_free       (iss_free),
      .ack_free_lane  (ack_free_lane),
      .entry_avail    (entry_avail),
      .room           (room),
      .cmpl_room      (cmpl_room),
      .ack_stall      (cq_stall),
      .flush_rec_valid(flush_rec_valid),
      .flush_rec_qpn  (flush_rec_qpn),
      .take_cfg       (take_cfg),
      .take_append    (take_append),
      .take_extend    (take_extend),
      .take_live      (take_live),
      .take_other     (take_other),
      .take_rec       (take_rec),
      .take_fire      (take_fire),
      .take_flush     (take_flush),
      .take_ack       (take_ack),
      .take_junk      (take_junk),
      .pick_qpn       (pick_qpn),
      .implied_set    (implied_set),
      .ack_implied    (ack_implied),
      .nak_pass       (nak_pass),
      .rec_cfg        (rec_cfg),
      .rec_err        (rec_err),
      .rec_fire       (rec_fire),
      .rec_nak        (rec_nak),
      .release_hold   (state == ST_RELEASE),
      .hold_valid     (hold_valid),
      .hold           (hold),
      .hold_busy      (hold_busy),
      .hold_held      (hold_held),
      .hold_qpn       (hold_qpn)
  );

  assign flush_rec_ready = take_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) solo <= 1'b0;
    else if (take_cfg || take_rec || take_fire || take_flush) solo <= 1'b1;
    else if (pipe_empty) solo <= 1'b0;
  end


  // queue records completed in this cycle
  logic decide_pop;
  logic finish_pop;
  logic release_pop;

  assign decide_pop = decide_done;
  assign finish_pop = finish_go && fin_job == JOB_ACK && !implied_set;
  assign release_pop = state == ST_RELEASE && rec_nak;
  assign ack_pops = 2'(decide_pop) + 2'(finish_pop) + 2'(take_junk) + 2'(release_pop);

  assign cfg_pop = c_write && c_job == JOB_CONFIG || state == ST_RELEASE && rec_cfg;
  assign err_pop = state == ST_RELEASE && rec_err;
  assign fire_pop = state == ST_DECIDE && job == JOB_FIRE || state == ST_RELEASE && rec_fire;

  // ===========================================================================
  // Interlocks and record fields
  // ===========================================================================

  // stages whose record may still write the row after a new record reads it
  localparam int FLIGHTS = 6;
  localparam logic [FLIGHTS-1:0] FLIGHT_ROW_READ = 6'b111100;

  logic     [FLIGHTS-1:0] flight_valid;
  logic     [FLIGHTS-1:0] iss_match;
  logic     [FLIGHTS-1:0] ack_match;
  logic     [FLIGHTS-1:0] pick_match;
  logic     [  QPN_W-1:0] flight_qpn   [FLIGHTS];
  ack_rec_t               source;
  logic                   iss_clash;
  logic                   ack_clash;
  logic                   back_quiet;
  logic                   pick_nak;
  logic     [        2:0] bound_count;

  // records in flight in A, C, the two slots of B, W and F
  assign flight_valid  = {a_valid, c_valid, b_valid, b1_valid, state != ST_IDLE, fin_valid};
  assign flight_qpn[0] = fin_key;
  assign flight_qpn[1] = row_key;
  assign flight_qpn[2] = b1_qpn;
  assign flight_qpn[3] = b_qpn;
  assign flight_qpn[4] = c_qpn;
  assign flight_qpn[5] = a_qpn;

  for (genvar i = 0; i < FLIGHTS; i++) begin : g_flight
    assign iss_match[i]  = flight_valid[i] && flight_qpn[i] == iss_head.qpn;
    assign ack_match[i]  = flight_valid[i] && flight_qpn[i] == ack_next.qpn;
    assign pick_match[i] = flight_valid[i] && flight_qpn[i] == pick_qpn;
  end

  // An issue record is picked only where its port uses and its row write
  // cannot meet the walk's reads or the finish stage. The test uses registers
  // only, so the walk's stop decision stays off the pick path.
  assign iss_clash = iss_match != '0;
  assign back_quiet = !(state == ST_DECIDE && !walk_skip && !early_sent) && !walk_more
      && !walk_loading && !walk_deciding;
  assign iss_free = back_quiet && !a_entry && !c_extend && !iss_clash;

  // An ACK record may follow one of its QP that is in the walk or finish
  // stage, because the finish stage forwards its row to the younger record.
  // No record waits ahead of the bound stage, so an ACK record is picked only
  // while at most one other is on its way there or in it, for the two slots.
  assign ack_clash = (ack_match & FLIGHT_ROW_READ) != '0;
  assign bound_count = 3'(a_bound) + 3'(c_bound) + 3'(b_valid) + 3'(b1_valid);
  assign ack_free_lane = bound_count <= 3'd1 && !ack_clash;

  // record fields
  assign pick_nak = take_ack && !ack_next.is_rd_rsp && ack_next.syndrome[7:5] != 3'd0;
  assign source = take_ack ? ack_next : ack_head;


  always_comb begin
    pick_rec = '0;
    pick_rec.job = pick_job;
    pick_rec.qpn = pick_qpn;
    pick_rec.check_nak = pick_nak;
    pick_rec.is_rsp = source.is_rd_rsp;
    pick_rec.kind = REC_SEQ;
    pick_rec.psn = source.psn;
    pick_rec.syndrome = source.syndrome;
    pick_rec.idx = err_head.wqe_idx;
    pick_rec.psn_plus = (take_append || take_extend || take_live) ? iss_head.last_psn : source.psn;
    pick_rec.walk_psn = source.psn;
    if (pick_nak) begin
      if (source.syndrome[7:5] == 3'b001) pick_rec.kind = REC_RNR;
      else if (source.syndrome[4:0] == 5'd0) pick_rec.kind = REC_SEQ;
      else pick_rec.kind = REC_FATAL;
    end
    if (take_rec) begin
      if (rec_cfg) pick_rec.kind = (cfg_head.state == QPS_ERROR) ? REC_TO_ERROR : REC_TO_RESET;
      else if (rec_err) pick_rec.kind = REC_RD_ERR;
      else if (rec_fire) pick_rec.kind = REC_TIMEOUT;
      else if (ack_implied) pick_rec.kind = REC_IMPLIED;
      else if (source.syndrome[7:5] == 3'b001) pick_rec.kind = REC_RNR;
      else if (source.syndrome[4:0] == 5'd0) pick_rec.kind = REC_SEQ;
      else pick_rec.kind = REC_FATAL;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{cfg_head_valid, ack_head_valid, ack_head.bth_opcode,
      ack_next.bth_opcode, ack_head.qpn, err_head.qpn, fire_head, source.qpn, source.bth_opcode};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_entry_for_append :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pick_enable && room && iss_head_valid && !entry_avail && !take_cfg
          && (iss_head.kind == ISS_MESSAGE || iss_head.kind == ISS_READ
          || iss_head.kind == ISS_REPLAY && iss_head.wqe_op == 2'(WQE_READ))))
  else $error("lyr_rtx_pick: no tracking entry for an issue record");

  // one record per QP in the pipeline, so no row read misses a write
  a_row_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_row |-> (pick_match & (take_ack ? FLIGHT_ROW_READ : '1)) == '0)
  else $error("lyr_rtx_pick: QP %0d picked with a record of it in the pipeline", pick_qpn);

  a_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cfg || take_rec || take_fire || take_flush |-> pipe_empty)
  else $error("lyr_rtx_pick: record that runs alone picked with the pipeline busy");
`endif

endmodule
