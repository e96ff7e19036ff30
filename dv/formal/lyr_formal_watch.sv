// =============================================================================
// lyr_formal_watch.sv : sequence number of the watched transfer
// =============================================================================

module lyr_formal_watch #(
    parameter int SEQ_W = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [SEQ_W-1:0] pick,
    output logic             armed,
    output logic [SEQ_W-1:0] watch,
    output logic [SEQ_W-1:0] watch_now
);

  // The number is taken from the free input in the first cycle after reset,
  // and watch_now gives it in that cycle too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      watch <= '0;
    end else if (!armed) begin
      armed <= 1'b1;
      watch <= pick;
    end
  end

  assign watch_now = armed ? watch : pick;

endmodule
