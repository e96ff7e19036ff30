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
    input logic             fin_valid,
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
    output logic               table_we,
    output logic               links_we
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
  logic   [CNT_W-1:0] free_len;
  logic   [CNT_W-1:0] fresh;  // entries never handed out yet

  // The write commands of the table and the links are registered, so the
  // macro pins are loaded by a flop and wire only. A read of a word whose
  // write still waits in that register returns the registered data, so both
  // memories behave as if written in the cycle of the command. The address
  // compare is made after the read, from flops, to keep it off the pick path.
  logic   [QPN_W-1:0] table_waddr;
  row_t               table_wdata;
  row_t               table_rdata;
  logic   [QPN_W-1:0] table_raddr;
  logic               table_landed;
  logic   [QPN_W-1:0] table_landed_addr;
  row_t               table_landed_data;

  logic   [PTR_W-1:0] links_waddr;
  logic   [PTR_W-1:0] links_wdata;
  logic   [PTR_W-1:0] links_rdata;
  logic   [PTR_W-1:0] links_raddr;
  logic               links_landed;
  logic   [PTR_W-1:0] links_landed_addr;
  logic   [PTR_W-1:0] links_landed_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_we     <= 1'b0;
      table_landed <= 1'b0;
      links_we     <= 1'b0;
      links_landed <= 1'b0;
    end else begin
      table_we <= row_we;
      links_we <= link_we;
      if (row_re) table_landed <= table_we;
      if (link_re) links_landed <= links_we;
    end
  end

  always_ff @(posedge clk) begin
    if (row_we) begin
      table_waddr <= row_waddr;
      table_wdata <= row_wdata;
    end
    if (link_we) begin
      links_waddr <= link_waddr;
      links_wdata <= link_wdata;
    end
    if (row_re) begin
      table_raddr       <= row_raddr;
      table_landed_addr <= table_waddr;
      table_landed_data <= table_wdata;
    end
    if (link_re) begin
      links_raddr       <= link_raddr;
      links_landed_addr <= links_waddr;
      links_landed_data <= links_wdata;
    end
  end

  assign row_rdata = (table_landed && table_landed_addr == table_raddr) ? table_landed_data
      : table_rdata;
  assign link_rdata = (links_landed && links_landed_addr == links_raddr) ? links_landed_data
      : links_rdata;

  // An issue record and an ACK record each read and write a row, so the
  // table and the links take one read and one write per cycle.
  lyr_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH($bits(row_t))
  ) u_qp_table (
      .clk  (clk),
      .re   (row_re),
      .raddr(row_raddr),
      .rdata(table_rdata),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata)
  );

  lyr_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_pool (
      .clk  (clk),
      .ce   (pool_ce),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  lyr_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(PTR_W)
  ) u_links (
      .clk  (clk),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(links_rdata),
      .we   (links_we),
      .waddr(links_waddr),
      .wdata(links_wdata)
  );

  // ===========================================================================
  // Port sharing
  // ===========================================================================

  logic tail_link;

  assign pop_read  = (take_append || take_extend) && free_len != '0;
  assign tail_link = c_entry && !list_was_empty;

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
    link_waddr = chain_last;
    link_wdata = free_head;

    // take an entry off the free list and write it
    if (pop_read) begin
      link_re    = 1'b1;
      link_raddr = free_head;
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

    // a flush record consumes the error cause
    if (flush_write) begin
      row_we                          = 1'b1;
      row_waddr                       = c_qpn;
      row_wdata                       = row_rdata;
      row_wdata.mode.fail.cause.valid = 1'b0;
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

    // head entry of a recovery
    if (state == ST_HEAD) begin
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
      if (chain_any) begin
        link_we    = 1'b1;
        link_waddr = row_q.tail;
        link_wdata = free_head;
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

    // write back the head and splice the retired chain onto the free list
    if (finish_go) begin
      row_we    = 1'b1;
      row_waddr = fin_key;
      row_wdata = row_finish;
      if (retired_any) begin
        link_we    = 1'b1;
        link_waddr = chain_last;
        link_wdata = free_head;
      end
    end
  end

  // ===========================================================================
  // Free list
  // ===========================================================================

  assign entry_avail = free_len != '0 || fresh != CNT_W'(ENTRIES);
  assign alloc_next  = (free_len != '0) ? free_head : PTR_W'(fresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= '0;
      free_len  <= '0;
      fresh     <= '0;
    end else begin
      if (take_append || take_extend) begin
        if (free_len != '0) free_len <= free_len - 1'b1;
        else fresh <= fresh + 1'b1;
      end
      if (c_entry && alloc_popped) free_head <= link_rdata;
      if (finish_go && retired_any) begin
        free_head <= row_q.head;
        free_len  <= free_len + retired_cnt;
      end
      if (state == ST_TRUNC && chain_any) begin
        free_head <= chain_start;
        free_len  <= free_len + chain_count;
      end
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

  a_free_list_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_append || take_extend) |-> !c_entry && !finish_go && !fin_valid)
  else $error("lyr_rtx_mem: free-list pop meets another free-list update");
`endif

endmodule
