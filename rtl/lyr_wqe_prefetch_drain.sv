// =============================================================================
// lyr_wqe_prefetch_drain.sv : flush records of QPs in flush mode
// =============================================================================

module lyr_wqe_prefetch_drain
  import lyr_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      flush_rec_t = lyr_pkg::flush_rec_t,
    localparam int       SLOTS       = CFG.wqe_slots,
    localparam int       SL_W        = $clog2(SLOTS)
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    // slot state
    input logic [ SLOTS-1:0] slot_live,
    input logic [ SLOTS-1:0] slot_head,
    input logic [ SLOTS-1:0] slot_announced,
    input logic [ SLOTS-1:0] slot_drain,
    input logic [ QPN_W-1:0] slot_qpn      [SLOTS],
    input logic [WIDX_W-1:0] slot_idx      [SLOTS],
    input logic [       2:0] slot_cnt      [SLOTS],
    input logic [       1:0] slot_op       [SLOTS],

    // drop committed in stage 3
    input logic             drop_en,
    input logic [QPN_W-1:0] drop_qpn,

    // release of the recorded WQE through the pipeline
    output logic             rel_valid,
    output logic [QPN_W-1:0] rel_qpn,
    input  logic             rel_ready,
    input  logic             rel_done,
    output logic             rel_void,

    // records
    output logic       flush_rec_valid,
    output flush_rec_t flush_rec,
    input  logic       flush_rec_ready
);

  localparam int GROUP = 16;
  localparam int GROUPS = (SLOTS + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP);

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_RECORD  = 2'd1,
    ST_RELEASE = 2'd2,
    ST_WAIT    = 2'd3
  } state_e;

  // ===========================================================================
  // Candidate search
  // ===========================================================================

  // a complete head WQE of a QP in flush mode is announced like any other
  logic [SLOTS-1:0] candidate;
  logic [GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] group_pick[GROUPS];
  logic candidate_any;
  logic [SL_W-1:0] candidate_slot;

  assign candidate = slot_live & slot_head & slot_announced & slot_drain;

  always_comb begin
    candidate_any  = 1'b0;
    candidate_slot = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]  = 1'b0;
      group_pick[g] = '0;
      for (int b = GROUP - 1; b >= 0; b--) begin
        if (g * GROUP + b < SLOTS && candidate[g*GROUP+b]) begin
          group_any[g]  = 1'b1;
          group_pick[g] = GROUP_W'(b);
        end
      end
    end
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        candidate_any  = 1'b1;
        candidate_slot = SL_W'(g * GROUP) | SL_W'(group_pick[g]);
      end
    end
  end

  // The search is registered ahead of the load. The load checks the slot again, because a
  // release or drop at the last commit may have taken it away.
  logic            candidate_q;
  logic [SL_W-1:0] candidate_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q      <= 1'b0;
      candidate_slot_q <= '0;
    end else begin
      candidate_q      <= candidate_any;
      candidate_slot_q <= candidate_slot;
    end
  end

  // ===========================================================================
  // Record and release
  // ===========================================================================

  state_e             state;
  logic               load;
  logic   [QPN_W-1:0] load_qpn;
  logic               void_hit;

  assign load     = (state == ST_IDLE) & candidate_q & candidate[candidate_slot_q];
  assign load_qpn = slot_qpn[candidate_slot_q];

  // A drop of the QP after the load voids the release, so the slots of a refetch are kept. The
  // record itself is already offered and is still delivered.
  assign void_hit = drop_en & (drop_qpn == ((state == ST_IDLE) ? load_qpn : flush_rec.qpn));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ST_IDLE;
      rel_void <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE:   if (load) state <= ST_RECORD;
        ST_RECORD: if (flush_rec_ready) state <= (rel_void || void_hit) ? ST_IDLE : ST_RELEASE;
        ST_RELEASE: begin
          if (rel_void) state <= ST_IDLE;
          else if (rel_ready) state <= ST_WAIT;
        end
        ST_WAIT:   if (rel_done) state <= ST_IDLE;
        default:   state <= ST_IDLE;
      endcase

      if (state == ST_IDLE) rel_void <= load & void_hit;
      else rel_void <= rel_void | void_hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_rec <= '0;
    end else if (load) begin
      flush_rec         <= '0;
      flush_rec.qpn     <= load_qpn;
      flush_rec.wqe_idx <= slot_idx[candidate_slot_q];
      flush_rec.slots   <= slot_cnt[candidate_slot_q];
      flush_rec.wqe_op  <= slot_op[candidate_slot_q];
    end
  end

  assign flush_rec_valid = state == ST_RECORD;
  assign rel_valid       = (state == ST_RELEASE) & ~rel_void;
  assign rel_qpn         = flush_rec.qpn;

  assign active          = (state != ST_IDLE) | candidate_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_rec_valid && !flush_rec_ready |=> flush_rec_valid && $stable(
      flush_rec
  ))
  else $error("lyr_wqe_prefetch_drain: flush record changed under backpressure");
  a_rec_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_rec_valid |-> flush_rec.slots != 3'd0 && flush_rec.slots <= 3'd4 && flush_rec.wqe_op <= 2'd2)
  else $error("lyr_wqe_prefetch_drain: flush record fields out of range");
  a_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) rel_done |-> state == ST_WAIT)
  else $error("lyr_wqe_prefetch_drain: drain release committed with none requested");
`endif

endmodule
