// =============================================================================
// lyr_seg_retire.sv : headers, issue records and check-in
// =============================================================================

module lyr_seg_retire
  import lyr_pkg::*;
  import lyr_seg_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // Decide and walk records of the same packet
    input  logic       sd_valid,
    input  side_t      sd,
    output logic       sd_ready,
    input  logic       done_valid,
    input  walk_done_t done,
    output logic       done_ready,

    // check-ins decided without the walk
    input  logic     early_valid,
    input  checkin_t early,
    output logic     early_ready,

    // header builder
    output logic      hdr_valid,
    output hdr_desc_t hdr,
    input  logic      hdr_ready,

    // issue records
    output logic       iss_valid,
    output issue_rec_t iss,
    input  logic       iss_ready,

    // QP context check-in
    output logic     qpc_ci_valid,
    output qpc_req_t qpc_ci,
    input  logic     qpc_ci_ready,

    // end of the packet for the prefetch unit or the scheduler
    output logic                 release_valid,
    output release_t             rel,
    input  logic                 release_ready,
    output logic                 checkin_valid,
    output logic     [QPN_W-1:0] checkin_qpn
);

  localparam int SEND_W = $bits(send_state_t);

  // ===========================================================================
  // Join
  // ===========================================================================

  logic      hdr_in_ready;
  logic      iss_in_ready;
  logic      ci_in_ready;
  logic      go;
  hdr_desc_t hdr_in;
  checkin_t  ci_in;

  assign go = sd_valid && done_valid && (!sd.emit_hdr || hdr_in_ready)
      && (!sd.emit_iss || iss_in_ready) && (!sd.checkin || ci_in_ready);

  assign sd_ready = go;
  assign done_ready = go;

  always_comb begin
    hdr_in         = sd.hdr;
    hdr_in.bubbles = done.reads;

    ci_in          = '0;
    ci_in.qpn      = sd.iss.qpn;
    ci_in.ended    = sd.ended;
    ci_in.state    = sd.next;

    // a packet that ends exactly on an SGE end starts the next one at offset 0
    if (sd.walk_pos) begin
      if ((done.left == '0) && !done.open) begin
        ci_in.state.sge_idx = done.index + 1'b1;
        ci_in.state.sge_ofs = '0;
      end else begin
        ci_in.state.sge_idx = done.index;
        ci_in.state.sge_ofs = LEN_W'(sub_prefix(done.length, done.left));
      end
    end
  end

  logic [1:0] hdr_count_unused;

  lyr_fifo #(
      .T    (hdr_desc_t),
      .DEPTH(2)
  ) u_hdr_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go && sd.emit_hdr),
      .in_data  (hdr_in),
      .in_ready (hdr_in_ready),
      .out_valid(hdr_valid),
      .out_data (hdr),
      .out_ready(hdr_ready),
      .count    (hdr_count_unused)
  );

  logic [1:0] iss_count_unused;

  lyr_fifo #(
      .T    (issue_rec_t),
      .DEPTH(2)
  ) u_iss_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go && sd.emit_iss),
      .in_data  (sd.iss),
      .in_ready (iss_in_ready),
      .out_valid(iss_valid),
      .out_data (iss),
      .out_ready(iss_ready),
      .count    (iss_count_unused)
  );

  // ===========================================================================
  // Check-in, then release or busy clear
  // ===========================================================================

  logic           ci_valid;
  checkin_t       ci;
  logic           ci_pop;
  logic           note_valid;
  logic           note_ended;
  logic           note_free;

  logic     [1:0] ci_count_unused;

  lyr_fifo #(
      .T    (checkin_t),
      .DEPTH(2)
  ) u_checkin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go && sd.checkin),
      .in_data  (ci_in),
      .in_ready (ci_in_ready),
      .out_valid(ci_valid),
      .out_data (ci),
      .out_ready(ci_pop),
      .count    (ci_count_unused)
  );

  // Late and early check-ins take turns, and one offered stays until it is taken. The
  // scheduler may grant the QP again as soon as it hears of the packet, so it hears only
  // after the store has taken the new send state.
  logic     early_turn;
  logic     ci_locked;
  logic     ci_locked_early;
  logic     pick_early;
  logic     ci_live;
  logic     early_live;
  logic     ci_taken;
  logic     taken_q;
  logic     taken_early_q;
  checkin_t ci_out;

  // The store's ready settles late in the cycle, so a check-in it takes leaves its queue one
  // cycle later and the ready reaches only a few flops. The queue taken from sits out that
  // cycle, which holds each queue to one check-in every two cycles.
  assign ci_live      = ci_valid && !(taken_q && !taken_early_q);
  assign early_live   = early_valid && !(taken_q && taken_early_q);
  assign ci_pop       = taken_q && !taken_early_q;
  assign early_ready  = taken_q && taken_early_q;

  assign note_free    = !note_valid || !note_ended || release_ready;
  assign pick_early   = ci_locked ? ci_locked_early : early_live && (!ci_live || early_turn);
  assign ci_out       = pick_early ? early : ci;
  assign qpc_ci_valid = (ci_live || early_live) && note_free;
  assign ci_taken     = qpc_ci_valid && qpc_ci_ready;

  always_comb begin
    qpc_ci                        = '0;
    qpc_ci.op                     = QPC_CHECKIN;
    qpc_ci.qpn                    = ci_out.qpn;
    qpc_ci.wdata[QPC_W-1-:SEND_W] = ci_out.state;
  end

  // The note fields follow the check-in on offer and are read only once note_valid is set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid      <= 1'b0;
      note_ended      <= 1'b0;
      checkin_qpn     <= '0;
      early_turn      <= 1'b0;
      ci_locked       <= 1'b0;
      ci_locked_early <= 1'b0;
      taken_q         <= 1'b0;
      taken_early_q   <= 1'b0;
    end else begin
      ci_locked       <= qpc_ci_valid && !qpc_ci_ready;
      ci_locked_early <= pick_early;
      taken_q         <= ci_taken;
      taken_early_q   <= pick_early;
      if (ci_taken) note_valid <= 1'b1;
      else if (note_free) note_valid <= 1'b0;
      if (qpc_ci_valid) begin
        note_ended  <= ci_out.ended;
        checkin_qpn <= ci_out.qpn;
      end
      if (ci_taken) early_turn <= !pick_early;
    end
  end

  assign release_valid = note_valid && note_ended;
  assign rel.qpn = checkin_qpn;
  assign checkin_valid = note_valid && !note_ended;

  assign busy = sd_valid || done_valid || hdr_valid || iss_valid || ci_valid || early_valid
      || note_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ci_hold :
  assert property (@(posedge clk) disable iff (!rst_n) qpc_ci_valid && !qpc_ci_ready |=>
      qpc_ci_valid && $stable(
      qpc_ci
  ))
  else $error("lyr_seg_retire: check-in withdrawn");
  a_taken_pop :
  assert property (@(posedge clk) disable iff (!rst_n) taken_q |->
      (taken_early_q ? early_valid : ci_valid))
  else $error("lyr_seg_retire: check-in taken from an empty queue");
  a_release_hold :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=>
      release_valid && $stable(
      rel
  ))
  else $error("lyr_seg_retire: release withdrawn");
  a_checkin_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) checkin_valid |=> !checkin_valid || $past(
      qpc_ci_valid && qpc_ci_ready
  ))
  else $error("lyr_seg_retire: busy clear repeated");
`endif

endmodule
