// =============================================================================
// lyr_cmpl_writer.sv : completion queue writes
// =============================================================================

module lyr_cmpl_writer
  import lyr_pkg::*;
#(
    parameter lyr_cfg_t CFG    = LYR_CFG,
    parameter type      cmpl_t = lyr_pkg::cmpl_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic active,

    input  logic  cmpl_valid,
    input  cmpl_t cmpl,
    output logic  cmpl_ready,

    // CQ table
    output logic      [CQN_W-1:0] cq_sel,
    input  cq_state_t             cq_state,
    output logic                  cq_adv_valid,
    output logic      [CQN_W-1:0] cq_adv_cqn,
    output logic                  cq_stall,

    // AXI write, ID 0
    output logic          aw_valid,
    output axi_aw_t       aw,
    input  logic          aw_ready,
    output logic          w_valid,
    output axi_w_t        w,
    input  logic          w_ready,
    input  logic          b_valid,
    input  logic    [1:0] b_resp,
    output logic          b_ready
);

  localparam int IDX_W = WIDX_W;
  localparam int CQE_SHIFT = 5;
  localparam int LOG_SIZE_MAX = 16;
  localparam int AHEAD_W = 3;
  localparam int PENDING_W = 9;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic  head_valid;
  cmpl_t head;
  logic  head_ready;

  lyr_skid #(
      .T(cmpl_t)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmpl_valid),
      .in_data  (cmpl),
      .in_ready (cmpl_ready),
      .out_valid(head_valid),
      .out_data (head),
      .out_ready(head_ready)
  );

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  // capture: CQ state as the registers show it
  logic                    cap_valid;
  cmpl_t                   cap_cmpl;
  logic    [         63:0] cap_base;
  logic    [          4:0] cap_log_size;
  logic    [    IDX_W-1:0] cap_pi;
  logic    [    IDX_W-1:0] cap_ci;
  logic                    cap_phase;
  logic    [  AHEAD_W-1:0] cap_ahead;

  // slot: producer index after the advances still in flight
  logic                    slot_valid;
  cmpl_t                   slot_cmpl;
  logic    [         63:0] slot_base;
  logic    [    IDX_W-1:0] slot_pi;
  logic    [    IDX_W-1:0] slot_ci;
  logic    [    IDX_W-1:0] slot_mask;
  logic                    slot_size_max;
  logic                    slot_phase;

  // issue: full check and write address
  logic                    iss_valid;
  cmpl_t                   iss_cmpl;
  logic    [         31:0] iss_addr_hi;
  logic    [         31:0] iss_addr_hi_inc;
  logic    [         32:0] iss_addr_lo;
  logic    [    IDX_W-1:0] iss_pi;
  logic    [    IDX_W-1:0] iss_ci;
  logic    [    IDX_W-1:0] iss_mask;
  logic                    iss_size_max;
  logic                    iss_phase;

  // output and bookkeeping
  logic                    aw_valid_q;
  axi_aw_t                 aw_q;
  logic                    w_valid_q;
  axi_w_t                  w_q;
  logic                    adv_q;
  logic    [    CQN_W-1:0] adv_cqn_q;
  logic                    stall_q;
  logic    [PENDING_W-1:0] pending_b;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  logic                    iss_full;
  logic                    out_free;
  logic                    iss_go;
  logic                    iss_free;
  logic                    slot_free;
  logic                    cap_free;
  logic                    capture;

  assign out_free   = (~aw_valid_q | aw_ready) & (~w_valid_q | w_ready);
  assign iss_go     = iss_valid & ~iss_full & out_free & ~pending_b[PENDING_W-1];
  assign iss_free   = ~iss_valid | iss_go;
  assign slot_free  = ~slot_valid | iss_free;
  assign cap_free   = ~cap_valid | slot_free;
  assign capture    = head_valid & cap_free & ~stall_q;
  assign head_ready = cap_free & ~stall_q;

  // While a full CQ stalls the issue stage the table is pointed at that CQ,
  // so that the consumer index it waits on is read again every cycle.
  assign cq_sel     = stall_q ? iss_cmpl.cqn : head.cqn;

  // ===========================================================================
  // Capture
  // ===========================================================================

  // The table does not yet show the advances of completions still in the
  // pipeline or in the advance register, so those of the same CQ are counted
  // and added to its producer index in the next stage.
  logic [AHEAD_W-1:0] ahead;

  assign ahead = AHEAD_W'(cap_valid && cap_cmpl.cqn == head.cqn)
      + AHEAD_W'(slot_valid && slot_cmpl.cqn == head.cqn)
      + AHEAD_W'(iss_valid && iss_cmpl.cqn == head.cqn)
      + AHEAD_W'(adv_q && adv_cqn_q == head.cqn);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cap_valid <= 1'b0;
    else if (cap_free) cap_valid <= capture;
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      cap_cmpl     <= head;
      cap_base     <= cq_state.base;
      cap_log_size <= cq_state.log_size;
      cap_pi       <= cq_state.pi;
      cap_ci       <= cq_state.ci;
      cap_phase    <= cq_state.phase;
      cap_ahead    <= ahead;
    end
  end

  // ===========================================================================
  // Slot
  // ===========================================================================

  logic [IDX_W-1:0] cap_mask;
  logic [IDX_W-1:0] cap_pi_next;
  logic [IDX_W-1:0] cap_slot;
  logic             cap_wrapped;

  always_comb begin
    for (int bit_index = 0; bit_index < IDX_W; bit_index++) begin
      cap_mask[bit_index] = (cap_log_size > 5'(bit_index));
    end
  end

  assign cap_pi_next = cap_pi + IDX_W'(cap_ahead);
  assign cap_slot    = cap_pi_next & cap_mask;

  // the ring wrapped inside the advances in flight, at most once since ahead < size
  assign cap_wrapped = (cap_slot < IDX_W'(cap_ahead));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_valid <= 1'b0;
    else if (slot_free) slot_valid <= cap_valid;
  end

  always_ff @(posedge clk) begin
    if (slot_free && cap_valid) begin
      slot_cmpl     <= cap_cmpl;
      slot_base     <= cap_base;
      slot_pi       <= cap_pi_next;
      slot_ci       <= cap_ci;
      slot_mask     <= cap_mask;
      slot_size_max <= (cap_log_size >= 5'(LOG_SIZE_MAX));
      slot_phase    <= cap_phase ^ cap_wrapped;
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  // The base is split so that each add is at most 32 bits; the upper half is
  // incremented in parallel and chosen by the carry at issue.
  logic [IDX_W-1:0] slot_index;
  logic [     31:0] slot_offset;
  logic [IDX_W-1:0] iss_used;

  assign slot_index  = slot_pi & slot_mask;
  assign slot_offset = 32'(slot_index) << CQE_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) iss_valid <= 1'b0;
    else if (iss_free) iss_valid <= slot_valid;
  end

  always_ff @(posedge clk) begin
    if (iss_free && slot_valid) begin
      iss_cmpl        <= slot_cmpl;
      iss_addr_hi     <= slot_base[63:32];
      iss_addr_hi_inc <= slot_base[63:32] + 32'd1;
      iss_addr_lo     <= {1'b0, slot_base[31:0]} + {1'b0, slot_offset};
      iss_pi          <= slot_pi;
      iss_mask        <= slot_mask;
      iss_size_max    <= slot_size_max;
      iss_phase       <= slot_phase;
    end
  end

  // consumer index, read again while stalled on a full CQ
  always_ff @(posedge clk) begin
    if (iss_free && slot_valid) iss_ci <= slot_ci;
    else if (stall_q) iss_ci <= cq_state.ci;
  end

  // A CQ of 2^16 entries holds at most 65,535, because the 16-bit indices
  // cannot tell a full ring of 65,536 from an empty one.
  assign iss_used = iss_pi - iss_ci;
  assign iss_full = iss_size_max ? (iss_used == '1) : |(iss_used & ~iss_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= 1'b0;
    else stall_q <= iss_valid & iss_full;
  end

  assign cq_stall = stall_q;

  // ===========================================================================
  // AXI write and CQ advance
  // ===========================================================================

  cqe_t entry;

  always_comb begin
    entry          = '0;
    entry.wqe_idx  = iss_cmpl.wqe_idx;
    entry.qpn      = 16'(iss_cmpl.qpn);
    entry.opcode   = iss_cmpl.opcode;
    entry.status   = iss_cmpl.status;
    entry.syndrome = iss_cmpl.syndrome;
    entry.phase    = iss_phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      adv_q      <= 1'b0;
      adv_cqn_q  <= '0;
    end else begin
      if (iss_go) aw_valid_q <= 1'b1;
      else if (aw_ready) aw_valid_q <= 1'b0;
      if (iss_go) w_valid_q <= 1'b1;
      else if (w_ready) w_valid_q <= 1'b0;
      adv_q <= iss_go;
      if (iss_go) adv_cqn_q <= iss_cmpl.cqn;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_go) begin
      aw_q.id   <= AXI_ID_CMPL;
      aw_q.addr <= {iss_addr_lo[32] ? iss_addr_hi_inc : iss_addr_hi, iss_addr_lo[31:0]};
      aw_q.len  <= '0;
      w_q.data  <= entry;
      w_q.strb  <= '1;
      w_q.last  <= 1'b1;
    end
  end

  assign aw_valid     = aw_valid_q;
  assign aw           = aw_q;
  assign w_valid      = w_valid_q;
  assign w            = w_q;
  assign cq_adv_valid = adv_q;
  assign cq_adv_cqn   = adv_cqn_q;

  // ===========================================================================
  // Write responses
  // ===========================================================================

  // Responses are counted but not checked, and completions do not wait for
  // them. The count stops new writes at 256 in flight.
  logic b_resp_unused;

  assign b_ready       = 1'b1;
  assign b_resp_unused = ^b_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_b <= '0;
    else pending_b <= pending_b + PENDING_W'(aw_valid_q && aw_ready) - PENDING_W'(b_valid);
  end

  assign active = head_valid | cap_valid | slot_valid | iss_valid | aw_valid_q | w_valid_q | adv_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes
  a_cmpl_held :
  assert property (cmpl_valid && !cmpl_ready |=> cmpl_valid)
  else $error("lyr_cmpl_writer: completion dropped while waiting");
  a_cmpl_stable :
  assert property (cmpl_valid && !cmpl_ready |=> $stable(cmpl))
  else $error("lyr_cmpl_writer: completion changed while waiting");
  a_aw_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw))
  else $error("lyr_cmpl_writer: AW changed while waiting");
  a_w_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable(w))
  else $error("lyr_cmpl_writer: W changed while waiting");

  // invariants
  a_cq_exists :
  assert property (cmpl_valid |-> 32'(cmpl.cqn) < CFG.num_cq)
  else $error("lyr_cmpl_writer: completion for CQ %0d", cmpl.cqn);
  a_no_write_when_full :
  assert property (iss_go |-> !iss_full)
  else $error("lyr_cmpl_writer: CQE written into a full CQ");
  a_stall_has_entry :
  assert property (stall_q |-> iss_valid)
  else $error("lyr_cmpl_writer: stall flag without a completion");
  a_response_expected :
  assert property (b_valid |-> pending_b != '0)
  else $error("lyr_cmpl_writer: write response without a write");
`endif

endmodule
