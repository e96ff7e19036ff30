// =============================================================================
// lyr_rtx_walk.sv : retirement walk over one QP's tracking list
// =============================================================================

module lyr_rtx_walk
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG        = LYR_CFG,
    parameter  type      entry_t    = logic,
    parameter  type      head_t     = logic,
    parameter  int       CMPL_DEPTH = 4,
    localparam int       PTR_W      = $clog2(CFG.track_entries),
    localparam int       CNT_W      = $clog2(CFG.track_entries + 1),
    localparam int       CMPL_CNT_W = $clog2(CMPL_DEPTH + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic busy,

    // record, relative to the oldest unacknowledged PSN
    output logic             can_start,
    input  logic             start,
    output logic             can_resume,
    input  logic             resume,
    input  logic             early,
    input  logic [PTR_W-1:0] early_head,
    input  logic [PTR_W-1:0] early_tail,
    input  logic             port_free,
    output logic             more,
    output logic             loading,
    output logic             deciding,
    input  logic             is_rsp,
    input  logic [PTR_W-1:0] list_head,
    input  logic [PTR_W-1:0] list_tail,
    input  logic [PSN_W-1:0] una,
    input  logic [PSN_W-1:0] una_minus_one,
    input  logic [PSN_W-1:0] psn_plus,
    input  logic [PSN_W-1:0] rel_psn,
    input  logic [PSN_W-1:0] rel_psn_plus,

    // pool and link reads
    output logic               read,
    output logic   [PTR_W-1:0] read_addr,
    input  entry_t             pool_rdata,
    input  logic   [PTR_W-1:0] link_rdata,

    // retired entries
    input  logic  [CMPL_CNT_W-1:0] cmpl_count,
    output logic                   retire,
    output logic                   retire_done,
    output head_t                  retire_entry,

    // result, valid from the cycle after stop
    output logic             stop,
    output logic             implied,
    output logic             bad_rsp,
    output logic [PSN_W-1:0] rel_una,
    output logic [PSN_W-1:0] una_new,
    output logic             retired_any,
    output logic [CNT_W-1:0] retired_cnt,
    output logic             read_freed,
    output logic [PTR_W-1:0] chain_last,
    output logic [PTR_W-1:0] new_head,
    output logic             new_empty
);

  localparam logic [1:0] OP_READ = 2'(WQE_READ);

  typedef struct packed {
    logic             valid;
    logic [PTR_W-1:0] ptr;
    logic             tail;
  } stage1_t;

  typedef struct packed {
    logic             valid;
    logic             early;
    logic [PTR_W-1:0] ptr;
    logic             tail;
  } stage0_t;

  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic [PTR_W-1:0] next;
    logic             tail;
    head_t            head;
    logic             done;
    logic [PSN_W-1:0] rel_last;
    logic [PSN_W-1:0] rel_last_plus;
    logic [PSN_W-1:0] last_plus;
  } stage2_t;

  logic                walk_on;
  stage0_t             w0;
  stage1_t             w1;
  logic                w2_valid;
  stage2_t             w2;
  logic                pend_valid;
  logic    [PTR_W-1:0] pend_ptr;

  // ===========================================================================
  // Decision on the entry in stage 2
  // ===========================================================================

  logic                entry_read;
  logic                spent;
  logic                covered;
  logic                at_last;
  logic                expected;
  logic                retire_here;
  logic                carry_on;
  logic                implied_here;
  logic                bad_here;
  logic    [PSN_W-1:0] rel_una_next;
  logic    [PSN_W-1:0] una_next;

  // A Read request rewound inside its range keeps only responses already
  // received, so it is spent and leaves the list when the walk reaches it.
  assign entry_read = w2.head.op == OP_READ;
  assign spent      = entry_read && w2.rel_last_plus == '0;
  assign covered    = w2.rel_last <= rel_psn;
  assign at_last    = w2.rel_last == rel_psn;
  assign expected   = rel_psn == rel_una;

  always_comb begin
    retire_here  = 1'b0;
    carry_on     = 1'b0;
    implied_here = 1'b0;
    bad_here     = 1'b0;
    rel_una_next = rel_una;
    una_next     = una_new;
    if (!entry_read) begin
      if (covered) begin
        rel_una_next = w2.rel_last_plus;
        una_next     = w2.last_plus;
        retire_here  = w2.done;
        carry_on     = w2.done && !w2.tail && !at_last;
      end else if (!is_rsp) begin
        rel_una_next = rel_psn_plus;
        una_next     = psn_plus;
      end else begin
        bad_here = 1'b1;
      end
    end else if (spent) begin
      retire_here = 1'b1;
      carry_on    = !w2.tail;
    end else if (is_rsp && expected) begin
      rel_una_next = rel_psn_plus;
      una_next     = psn_plus;
      retire_here  = at_last;
    end else begin
      implied_here = 1'b1;
    end
  end

  assign stop         = w2_valid && !carry_on;
  assign retire       = w2_valid && retire_here;
  assign retire_done  = w2.done;
  assign retire_entry = w2.head;
  assign implied      = w2_valid && implied_here;
  assign bad_rsp      = w2_valid && bad_here;

  // ===========================================================================
  // List reads
  // ===========================================================================

  logic [CMPL_CNT_W:0] cmpl_load;
  logic                room;
  logic                next_ready;
  logic                cmpl_free;

  // A read is issued only while every entry in flight has a completion slot.
  // Reads take two cycles, one in the RAM's command register and one in the
  // macro, so the entries of a list are read every other cycle.
  assign cmpl_load  = (CMPL_CNT_W + 1)'(cmpl_count) + (CMPL_CNT_W + 1)'(w0.valid)
      + (CMPL_CNT_W + 1)'(w1.valid) + (CMPL_CNT_W + 1)'(w2_valid);
  assign room = cmpl_load < (CMPL_CNT_W + 1)'(CMPL_DEPTH);
  assign next_ready = w1.valid && !w1.tail;
  assign cmpl_free = cmpl_count < CMPL_CNT_W'(CMPL_DEPTH);
  assign can_start = !busy && cmpl_free;

  // The head entry of the record that enters the walk stage is read as it
  // enters, and the walk takes that read over if it goes ahead.
  assign can_resume = w0.valid && w0.early && !walk_on && !w1.valid && !w2_valid && cmpl_free;

  always_comb begin
    read      = 1'b0;
    read_addr = pend_ptr;
    if (early) begin
      read      = 1'b1;
      read_addr = early_head;
    end else if (start) begin
      read      = 1'b1;
      read_addr = list_head;
    end else if (walk_on && !stop && room && port_free && (next_ready || pend_valid)) begin
      read = 1'b1;
      if (next_ready) read_addr = link_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_on    <= 1'b0;
      w0         <= '0;
      w1         <= '0;
      pend_valid <= 1'b0;
      pend_ptr   <= '0;
    end else begin
      if (start || resume) walk_on <= 1'b1;
      else if (stop) walk_on <= 1'b0;

      w0.valid <= read;
      w0.early <= early;
      w0.ptr   <= read_addr;
      w0.tail  <= read_addr == (early ? early_tail : list_tail);

      w1.valid <= w0.valid && (walk_on && !stop || resume);
      w1.ptr   <= w0.ptr;
      w1.tail  <= w0.tail;

      // the next pointer waits here while the completion queue has no room
      if (stop) begin
        pend_valid <= 1'b0;
      end else if (next_ready && !read) begin
        pend_valid <= 1'b1;
        pend_ptr   <= link_rdata;
      end else if (read) begin
        pend_valid <= 1'b0;
      end
    end
  end

  // Positions are taken relative to the oldest unacknowledged PSN, so every
  // comparison in stage 2 is a plain unsigned one across the 2^24 wrap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
    end else begin
      w2_valid <= w1.valid && walk_on && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (w1.valid) begin
      w2.ptr           <= w1.ptr;
      w2.next          <= link_rdata;
      w2.tail          <= w1.tail;
      w2.head          <= pool_rdata.head;
      w2.done          <= pool_rdata.done;
      w2.rel_last      <= psn_minus(pool_rdata.last_psn, una, 1'b0);
      w2.rel_last_plus <= psn_minus(pool_rdata.last_psn, una_minus_one, 1'b0);
      w2.last_plus     <= pool_rdata.last_psn + 1'b1;
    end
  end

  // ===========================================================================
  // Running result
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_una     <= '0;
      una_new     <= '0;
      retired_any <= 1'b0;
      retired_cnt <= '0;
      read_freed  <= 1'b0;
      chain_last  <= '0;
      new_head    <= '0;
      new_empty   <= 1'b0;
    end else if (start || resume) begin
      rel_una     <= '0;
      una_new     <= una;
      retired_any <= 1'b0;
      retired_cnt <= '0;
      read_freed  <= 1'b0;
    end else if (w2_valid) begin
      rel_una <= rel_una_next;
      una_new <= una_next;
      if (retire_here) begin
        retired_any <= 1'b1;
        retired_cnt <= retired_cnt + 1'b1;
        if (entry_read && !spent) read_freed <= 1'b1;
        // The tail's link word is never written, so a list that empties keeps
        // its retired tail as the head, which no step reads while it is empty.
        chain_last <= w2.ptr;
        new_head   <= w2.tail ? w2.ptr : w2.next;
        new_empty  <= w2.tail;
      end
    end
  end

  assign busy = walk_on || w0.valid || w1.valid || w2_valid;

  // from registers only, for the issue pick
  assign more = walk_on && (next_ready || pend_valid);
  assign loading = w1.valid;
  assign deciding = w2_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> can_start && port_free && !pend_valid)
  else $error("lyr_rtx_walk: walk started with reads in flight");

  a_resume_alone :
  assert property (@(posedge clk) disable iff (!rst_n) resume |-> can_resume && !start && !early)
  else $error("lyr_rtx_walk: early read taken over with another read");

  a_early_alone :
  assert property (@(posedge clk) disable iff (!rst_n) early |-> !start && (!walk_on || stop))
  else $error("lyr_rtx_walk: early read issued during a walk");

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> cmpl_count < CMPL_CNT_W'(CMPL_DEPTH))
  else $error("lyr_rtx_walk: retirement without a completion slot");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(next_ready && pend_valid))
  else $error("lyr_rtx_walk: two next pointers at once");

  a_head_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      w2_valid && retire_here && w2.tail |=> new_head == chain_last && new_empty)
  else $error("lyr_rtx_walk: emptied list took its head from the tail's link word");

  a_tail_stops :
  assert property (@(posedge clk) disable iff (!rst_n) w2_valid && w2.tail |-> stop)
  else $error("lyr_rtx_walk: walk continued past the tail");
`endif

endmodule
