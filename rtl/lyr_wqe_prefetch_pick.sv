// =============================================================================
// lyr_wqe_prefetch_pick.sv : operation pick and stage registers
// =============================================================================

module lyr_wqe_prefetch_pick
  import lyr_pkg::*;
  import lyr_wqe_prefetch_pkg::*;
#(
    parameter type doorbell_t  = lyr_pkg::doorbell_t,
    parameter type ring_cfg_t  = lyr_pkg::ring_cfg_t,
    parameter type fetch_req_t = lyr_pkg::fetch_req_t,
    parameter type release_t   = lyr_pkg::release_t,
    parameter type wqe_flush_t = lyr_pkg::wqe_flush_t
) (
    input logic clk,
    input logic rst_n,

    // fetch completions
    input  logic             done_valid,
    input  logic [FID_W-1:0] done_fid,
    input  logic [QPN_W-1:0] done_qpn,
    output logic             done_ready,

    // releases
    input  logic     rel_valid,
    input  release_t rel,
    input  logic     rel_drain,
    output logic     rel_ready,

    // ring configuration
    input  logic      cfg_valid,
    input  ring_cfg_t cfg,
    input  logic      cfg_busy,
    output logic      cfg_taken,

    // doorbells
    input  logic      db_valid,
    input  doorbell_t db,
    output logic      db_ready,

    // fetch requests and free fetch IDs
    input  logic                   fetch_valid,
    input  fetch_req_t             fetch,
    input  logic                   id_any,
    input  logic       [FID_W-1:0] id_pick,
    output logic                   fetch_ready,

    // slot flush
    input  logic       flush_valid,
    input  wqe_flush_t flush,
    input  logic       flush_busy,
    output logic       flush_taken,

    // release records voided by a drop
    input logic drain_void,

    // ring table write in stage 3
    input logic ram_write,

    // picked operation and its stages
    output logic [QPN_W-1:0] s0_qpn,
    output logic             s1_valid,
    output op_e              s1_kind,
    output logic [QPN_W-1:0] s1_qpn,
    output logic             s2_valid,
    output op_t              s2_op,
    output logic             s2_rel,
    output logic             s3_valid,
    output logic [QPN_W-1:0] s3_qpn,
    output logic [FID_W-1:0] s3_fid,

    // stage 3 commit by kind
    output logic is_fetch,
    output logic is_db,
    output logic is_cfg,
    output logic is_rel,
    output logic is_seg_rel,
    output logic is_drain_rel,
    output logic is_done
);

  // ===========================================================================
  // Sources
  // ===========================================================================

  logic [OP_SOURCES-1:0] src_valid;
  logic [OP_SOURCES-1:0] src_ram;
  logic [     QPN_W-1:0] src_qpn   [OP_SOURCES];
  logic [OP_SOURCES-1:0] src_elig;
  logic [OP_SOURCES-1:0] grant;
  logic [           2:0] rr_ptr;
  logic [           2:0] pick;
  logic                  pick_any;
  op_t                   s0_op;

  assign src_valid[OP_DONE] = done_valid;
  assign src_valid[OP_REL] = rel_valid;
  assign src_valid[OP_CFG] = cfg_valid & ~cfg_busy;
  assign src_valid[OP_DB] = db_valid;
  assign src_valid[OP_FETCH] = fetch_valid & id_any;
  assign src_valid[OP_FLUSH] = flush_valid & ~flush_busy;

  assign src_ram = OP_SOURCES'(1 << OP_CFG) | OP_SOURCES'(1 << OP_DB) | OP_SOURCES'(1 << OP_FETCH)
      | OP_SOURCES'(1 << OP_FLUSH);

  assign src_qpn[OP_DONE] = done_qpn;
  assign src_qpn[OP_REL] = rel.qpn;
  assign src_qpn[OP_CFG] = cfg.qpn;
  assign src_qpn[OP_DB] = db.qpn;
  assign src_qpn[OP_FETCH] = fetch.qpn;
  assign src_qpn[OP_FLUSH] = flush.qpn;

  // ===========================================================================
  // QP hazard
  // ===========================================================================

  // An operation waits while an earlier one of its QP is in stage 1 or 2, so its view and its ring
  // entry already hold that operation's commit. Ring reads are issued here and writes in stage 3, so a
  // ring operation also waits out a stage-3 write.
  // The compare takes its own copies of the stage 1 and 2 QP numbers, loaded every cycle and
  // valid with their stage. The stage registers also drive the slot and wait queries, and their
  // load would otherwise sit in front of the pick.
  logic [QPN_W-1:0] s1_qpn_copy;
  logic [QPN_W-1:0] s2_qpn_copy;

  always_ff @(posedge clk) begin
    s1_qpn_copy <= s0_op.qpn;
    s2_qpn_copy <= s1_qpn_copy;
  end

  always_comb begin
    for (int s = 0; s < OP_SOURCES; s++) begin
      src_elig[s] = src_valid[s] & ~(s1_valid & (s1_qpn_copy == src_qpn[s]))
          & ~(s2_valid & (s2_qpn_copy == src_qpn[s])) & ~(src_ram[s] & ram_write);
    end
  end

  // ===========================================================================
  // Round robin
  // ===========================================================================

  always_comb begin
    pick_any = 1'b0;
    pick     = '0;
    for (int s = OP_SOURCES - 1; s >= 0; s--) begin
      if (src_elig[s]) begin
        pick_any = 1'b1;
        pick     = 3'(s);
      end
    end
    for (int s = OP_SOURCES - 1; s >= 0; s--) begin
      if (src_elig[s] && 3'(s) >= rr_ptr) pick = 3'(s);
    end
    grant = pick_any ? OP_SOURCES'(1 << pick) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_ptr <= '0;
    else if (pick_any) rr_ptr <= (pick == 3'(OP_SOURCES - 1)) ? '0 : pick + 1'b1;
  end

  assign done_ready  = grant[OP_DONE];
  assign rel_ready   = grant[OP_REL];
  assign cfg_taken   = grant[OP_CFG];
  assign db_ready    = grant[OP_DB];
  assign fetch_ready = grant[OP_FETCH];
  assign flush_taken = grant[OP_FLUSH];

  // ===========================================================================
  // Picked operation
  // ===========================================================================

  always_comb begin
    s0_op      = '0;
    s0_op.kind = op_e'(pick);
    for (int k = 0; k < OP_SOURCES; k++) begin
      if (grant[k]) s0_op.qpn = src_qpn[k];
    end
    unique case (pick)
      OP_CFG:   s0_op.idx = cfg.start_idx;
      OP_FLUSH: s0_op.idx = flush.idx;
      default:  s0_op.idx = db.pi;
    endcase
    s0_op.base     = cfg.base;
    s0_op.log_size = cfg.log_size;
    s0_op.fid      = (pick == OP_DONE) ? done_fid : id_pick;
    s0_op.drain    = (pick == OP_REL) & rel_drain;
  end

  assign s0_qpn = s0_op.qpn;

  // the mode is read from the held flush in stage 3
  logic unused_flush_mode;
  assign unused_flush_mode = ^flush.mode;

  // ===========================================================================
  // Stages 1 to 3
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= pick_any;
      s2_valid <= s1_valid;
    end
  end

  op_t s1_op;

  always_ff @(posedge clk) begin
    if (pick_any) s1_op <= s0_op;
    if (s1_valid) s2_op <= s1_op;
  end

  assign s1_kind = s1_op.kind;
  assign s1_qpn  = s1_op.qpn;

  // a release whose record was voided by a later drop frees nothing
  logic s2_skip;
  op_e  s3_kind;
  logic s3_op_drain;
  logic s3_skip;

  assign s2_skip = s2_op.drain & drain_void;
  assign s2_rel  = (s2_op.kind == OP_REL) & ~s2_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_kind <= s2_op.kind;
      s3_qpn  <= s2_op.qpn;
      s3_fid  <= s2_op.fid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_op_drain <= 1'b0;
      s3_skip     <= 1'b0;
    end else begin
      s3_op_drain <= s2_op.drain;
      s3_skip     <= s2_skip;
    end
  end

  assign is_fetch     = s3_valid & (s3_kind == OP_FETCH);
  assign is_db        = s3_valid & (s3_kind == OP_DB);
  assign is_cfg       = s3_valid & (s3_kind == OP_CFG);
  assign is_rel       = s3_valid & (s3_kind == OP_REL) & ~s3_skip;
  assign is_seg_rel   = is_rel & ~s3_op_drain;
  assign is_drain_rel = s3_valid & (s3_kind == OP_REL) & s3_op_drain;
  assign is_done      = s3_valid & (s3_kind == OP_DONE);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_stage_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_valid || s1_qpn_copy == s1_op.qpn) && (!s2_valid || s2_qpn_copy == s2_op.qpn))
  else $error("lyr_wqe_prefetch_pick: stage QP copies differ from the stages");
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("lyr_wqe_prefetch_pick: more than one source granted");
`endif

endmodule
