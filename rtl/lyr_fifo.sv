// =============================================================================
// lyr_fifo.sv : synchronous flop FIFO
// =============================================================================

module lyr_fifo #(
    parameter type T     = logic,
    parameter int  DEPTH = 2,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,

    input  logic             in_valid,
    input  T                 in_data,
    output logic             in_ready,

    output logic             out_valid,
    output T                 out_data,
    input  logic             out_ready,

    output logic [CNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T                 mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = (count != CNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign push      = in_valid & in_ready;

  // The pointers wrap at DEPTH. Below a power of two the guard keeps the read
  // inside the array for synthesis, which cannot see that bound.
  if ((DEPTH & (DEPTH - 1)) == 0) begin : g_read_full
    assign out_data = mem[rd_ptr];
  end else begin : g_read_guarded
    assign out_data = (rd_ptr < PTR_W'(DEPTH)) ? mem[rd_ptr] : mem[0];
  end
  assign pop       = out_valid & out_ready;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) mem[wr_ptr] <= in_data;
  end

  // assertions
`ifndef SYNTHESIS
  // The clock may be gated through reset, so the first edge after it has no
  // valid history and only arms the check.
  logic check_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_armed <= 1'b0;
    else check_armed <= 1'b1;
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_armed |-> count == $past(count) + CNT_W'($past(push)) - CNT_W'($past(pop)))
  else $error("lyr_fifo: count out of step");
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("lyr_fifo: count out of range");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("lyr_fifo: out_valid dropped without pop");
`endif

endmodule
