// =============================================================================
// lyr_rtx_mem.sv : retransmit memories, port sharing and free list
// =============================================================================

module lyr_rtx_mem
  import lyr_pkg::*;
  import lyr_rtx_pkg::*;
#(
    parameter  lyr_cfg_t CFG         = LYR_CFG,
    parameter  type      row_t       = logic,
    parameter  type      entry_t     = logic,
    parameter  type      issue_rec_t = lyr_pkg::issue_rec_t,
    localparam int       NUM_QP      = CFG.num_qp,
    localparam int       ENTRIES     = CFG.track_entries,
    localparam int       PTR_W       = $clog2(CFG.track_entries),
    localparam int       CNT_W       = $clog2(CFG.track_entries + 1)
) (
    input logic clk,
    input logic rst_n,

    // pick stage
    input logic                   take_row,
    input logic       [QPN_W-1:0] pick_qpn,
    input logic                   take_append,
    input logic                   take_extend,
    input issue_rec_t             iss_head,

    // row stage
    input logic                   c_write,
    input logic                   c_entry,
    input logic                   c_extend,
    input logic       [QPN_W-1:0] c_qpn,
    input issue_rec_t             c_iss,
    input logic       [PTR_W-1:0] alloc_ptr,
    input logic                   alloc_popped,
    input logic                   list_was_empty,
    input row_t                   row_update,
    input logic                   flush_write,
    input logic                   flush_clear,

    // walk stage and recovery
    input state_e             state,
    input logic   [QPN_W-1:0] row_key,
    input logic               fire_write,
    input row_t               row_fired,
    input logic               walk_read,
    input logic   [PTR_W-1:0] walk_addr,
    input logic               search_read,
    input logic   [PTR_W-1:0] search_addr,
    input row_t               row_trunc,
    input entry_t             head_entry,
    input logic               trunc_reopen,
    input logic               chain_any,
    input logic   [PTR_W-1:0] chain_start,
    input logic   [CNT_W-1:0] chain_count,

    // finish stage
    input logic             finish_go,
    input logic [QPN_W-1:0] fin_key,
    input row_t             row_q,
    input row_t             row_finish,
    input logic             retired_any,
    input logic [PTR_W-1:0] chain_last,
    input logic [CNT_W-1:0] retired_cnt,

    // read data and free entries
    output row_t               row_rdata,
    output entry_t             pool_rdata,
    output logic   [PTR_W-1:0] link_rdata,
    output logic               pop_read,
    output logic   [PTR_W-1:0] alloc_next,
    output logic               entry_avail,
    output logic               mem_busy
);

  logic               row_re;
  logic   [QPN_W-1:0] row_raddr;
  logic               row_we;
  logic   [QPN_W-1:0] row_waddr;
  row_t               row_wdata;

  logic               pool_ce;
  logic               pool_we;
  logic   [PTR_W-1:0] pool_addr;
  entry_t             pool_wdata;

  logic               link_re;
  logic   [PTR_W-1:0] link_raddr;
  logic               link_we;
  logic   [PTR_W-1:0] link_waddr;
  logic   [PTR_W-1:0] link_wdata;

  // free list, threaded through the link RAM
  logic   [PTR_W-1:0] free_head;
  logic   [PTR_W-1:0] free_tail;
  logic   [CNT_W-1:0] free_len;
  logic   [CNT_W-1:0] fresh;  // entries never handed out yet

  // Every memory registers its commands ahead of the macro pins, so a read
  // returns its data two cycles after the command. A read sees every write
  // commanded before it or in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_busy <= 1'b0;
    else mem_busy <= row_we || link_we || pool_ce;
  end

  // An issue record and an ACK record each read and write a row, so the
  // table and the links take one read and one write per cycle.
  lyr_ram_1r1w #(
      .DEPTH (NUM_QP),
      .WIDTH ($bits(row_t)),
      .STAGED(1'b1)
  ) u_qp_table (
      .clk  (clk),
      .re   (row_re),
      .raddr(row_raddr),
      .rdata(row_rdata),
      .we   (row_we),
      .waddr(row_waddr),
      .wdata(row_wdata)
  );

  lyr_ram_1p #(
      .DEPTH (ENTRIES),
      .WIDTH ($bits(entry_t)),
      .STAGED(1'b1)
  ) u_pool (
      .clk  (clk),
      .ce   (pool_ce),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  lyr_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (PTR_W),
      .STAGED(1'b1)
  ) u_links (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // ===========================================================================
  // Port sharing
  // ===========================================================================

  logic tail_link;
  logic head_read;
  logic pop_landing;
  logic pop_last;
  logic last_a;
  logic last_c;
  logic appended;
  logic truncated;

  assign pop_read  = (take_append || take_extend) && free_len != '0;
  assign tail_link = c_entry && !list_was_empty;
  assign head_read = state == ST_HEAD && !row_q.empty;

  always_comb begin
    row_re    = take_row;
    row_raddr = pick_qpn;
    row_we    = 1'b0;
    row_waddr = c_qpn;
    row_wdata = row_update;

    pool_ce    = 1'b0;
    pool_we    = 1'b0;
    pool_addr  = walk_addr;
    pool_wdata = '0;

    link_re    = 1'b0;
    link_raddr = walk_addr;
    link_we    = 1'b0;
    link_waddr = free_tail;
    link_wdata = row_q.head;

    // row update of an issue or configuration record, and the tail link
    if (c_write) begin
      row_we    = 1'b1;
      row_waddr = c_qpn;
      row_wdata = row_update;
    end
    if (tail_link) begin
      link_we    = 1'b1;
      link_waddr = row_rdata.tail;
      link_wdata = alloc_ptr;
    end
    if (c_extend) begin
      pool_ce             = 1'b1;
      pool_we             = 1'b1;
      pool_addr           = alloc_ptr;
      pool_wdata.head     = row_rdata.tail_entry;
      pool_wdata.last_psn = c_iss.last_psn;
      pool_wdata.done     = c_iss.done;
    end

    // end of an RNR wait
    if (fire_write) begin
      row_we    = 1'b1;
      row_waddr = row_key;
      row_wdata = row_fired;
    end

    // follow the list
    if (walk_read) begin
      pool_ce = 1'b1;
      link_re = 1'b1;
    end
    if (search_read) begin
      pool_ce    = 1'b1;
      pool_addr  = search_addr;
      link_re    = 1'b1;
      link_raddr = search_addr;
    end

    // head entry of a recovery, none for an empty list
    if (head_read) begin
      pool_ce    = 1'b1;
      pool_addr  = row_q.head;
      link_re    = 1'b1;
      link_raddr = row_q.head;
    end

    // truncate the list after the rewind point, or give all of it back
    if (state == ST_TRUNC) begin
      row_we    = 1'b1;
      row_waddr = row_key;
      row_wdata = row_trunc;
      if (chain_any && free_len != '0) begin
        link_we    = 1'b1;
        link_waddr = free_tail;
        link_wdata = chain_start;
      end
      if (trunc_reopen) begin
        pool_ce             = 1'b1;
        pool_we             = 1'b1;
        pool_addr           = row_q.head;
        pool_wdata.head     = head_entry.head;
        pool_wdata.last_psn = row_q.una - 1'b1;
        pool_wdata.done     = 1'b0;
      end
    end

    // write back the head and append the retired chain to the free list
    if (finish_go) begin
      row_we    = 1'b1;
      row_waddr = fin_key;
      row_wdata = row_finish;
      if (retired_any && free_len != '0) begin
        link_we    = 1'b1;
        link_waddr = free_tail;
        link_wdata = row_q.head;
      end
    end

    // A flush record writes its row back whatever the row holds, so that the
    // write selects carry no compare of the read data. Flush records run
    // alone, so the write meets no other update of the row. Only the cause
    // bit can change, cleared when the record completes the cause WQE.
    if (flush_write) begin
      row_we                          = 1'b1;
      row_waddr                       = c_qpn;
      row_wdata                       = row_rdata;
      row_wdata.mode.fail.cause.valid = row_rdata.mode.fail.cause.valid && !flush_clear;
    end

    // Take an entry off the free list and write it. The pick's decisions come
    // late in the cycle, so they select last, which the port assertions allow.
    if (pop_read) begin
      link_re    = 1'b1;
      link_raddr = alloc_next;
    end
    if (take_append) begin
      pool_ce                   = 1'b1;
      pool_we                   = 1'b1;
      pool_addr                 = alloc_next;
      pool_wdata.head.wqe_idx   = iss_head.wqe_idx;
      pool_wdata.head.slots     = iss_head.slots;
      pool_wdata.head.op        = iss_head.wqe_op;
      pool_wdata.head.first_psn = iss_head.first_psn;
      pool_wdata.last_psn       = iss_head.last_psn;
      pool_wdata.done           = iss_head.done;
    end
  end

  // ===========================================================================
  // Free list
  // ===========================================================================

  // Retired chains are appended at the tail, so the finish stage never meets
  // the head that an issue record in flight is about to replace. A pop of the
  // last entry leaves the head to the next append.
  assign entry_avail = free_len != '0 || fresh != CNT_W'(ENTRIES);
  assign appended    = finish_go && retired_any;
  assign truncated   = state == ST_TRUNC && chain_any;
  assign pop_last    = free_len == CNT_W'(1) && !appended;
  assign pop_landing = c_entry && alloc_popped && !last_c;
  assign alloc_next  = (free_len == '0) ? PTR_W'(fresh) : (pop_landing ? link_rdata : free_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= '0;
      free_tail <= '0;
      free_len  <= '0;
      fresh     <= '0;
      last_a    <= 1'b0;
      last_c    <= 1'b0;
    end else begin
      last_a <= pop_read && pop_last;
      last_c <= last_a;
      free_len <= free_len - CNT_W'(pop_read) + (appended ? retired_cnt : '0)
          + (truncated ? chain_count : '0);
      if ((take_append || take_extend) && free_len == '0) fresh <= fresh + 1'b1;

      if (appended && free_len == '0) free_head <= row_q.head;
      else if (truncated && free_len == '0) free_head <= chain_start;
      else if (pop_landing) free_head <= link_rdata;

      if (appended) free_tail <= chain_last;
      if (truncated) free_tail <= row_q.tail;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{iss_head, c_iss, head_entry, row_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fresh <= CNT_W'(ENTRIES) && free_len <= fresh)
  else $error("lyr_rtx_mem: free list count out of range");

  a_row_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {c_write, flush_write, fire_write, state == ST_TRUNC, finish_go}
  ))
  else $error("lyr_rtx_mem: two QP table writes in one cycle");

  a_pool_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        take_append,
        c_extend,
        walk_read,
        search_read,
        state == ST_HEAD,
        state == ST_TRUNC && trunc_reopen
      }
  ))
  else $error("lyr_rtx_mem: two pool accesses in one cycle");

  a_link_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pop_read, walk_read, search_read, state == ST_HEAD}
  ))
  else $error("lyr_rtx_mem: two link reads in one cycle");

  a_link_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tail_link, state == ST_TRUNC && chain_any, finish_go && retired_any}
  ))
  else $error("lyr_rtx_mem: two link writes in one cycle");

  a_empty_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_HEAD && row_q.empty |-> !pool_ce && !link_re)
  else $error("lyr_rtx_mem: head entry of QP %0d read from an empty list", row_key);

  logic pop_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_a <= 1'b0;
    else pop_a <= pop_read;
  end

  a_free_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_read |-> !pop_a && !truncated && !(appended && c_entry))
  else $error("lyr_rtx_mem: free-list pop meets another free-list update");
`endif

endmodule
