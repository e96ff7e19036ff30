// =============================================================================
// lyr_sched_pick.sv : pipelined round-robin find-next-set
// =============================================================================

module lyr_sched_pick #(
    parameter  int WIDTH   = 1024,
    parameter  int GROUP_W = 32,
    localparam int IDX_W   = $clog2(WIDTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [WIDTH-1:0] request,

    output logic             pick_valid,
    output logic [IDX_W-1:0] pick_idx,
    input  logic             pick_taken
);

  localparam int GROUPS = WIDTH / GROUP_W;
  localparam int GRP_W = $clog2(GROUPS);
  localparam int LOW_W = $clog2(GROUP_W);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LOW_W-1:0] first_low(input logic [GROUP_W-1:0] bits);
    first_low = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) first_low = LOW_W'(i);
    end
  endfunction

  function automatic logic [GRP_W-1:0] first_group(input logic [GROUPS-1:0] bits);
    first_group = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (bits[i]) first_group = GRP_W'(i);
    end
  endfunction

  // bits strictly above position low
  function automatic logic [GROUP_W-1:0] above(input logic [LOW_W-1:0] low);
    above = {GROUP_W{1'b1}} << low;
    above = above << 1;
  endfunction

  // ===========================================================================
  // Stage 1: group select
  // ===========================================================================

  logic [ IDX_W-1:0] pointer;
  logic [ GRP_W-1:0] ptr_group;
  logic [ LOW_W-1:0] ptr_low;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_after;
  logic              after_found;

  logic              s1_valid;
  logic [ GRP_W-1:0] s1_group;
  logic              s1_upper;
  logic [ LOW_W-1:0] s1_low;

  assign ptr_group = pointer[IDX_W-1:LOW_W];
  assign ptr_low   = pointer[LOW_W-1:0];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |request[g*GROUP_W+:GROUP_W];
      if (GRP_W'(g) == ptr_group) group_after[g] = |(request[g*GROUP_W+:GROUP_W] & above(ptr_low));
      else group_after[g] = (GRP_W'(g) > ptr_group) && group_any[g];
    end
  end

  assign after_found = |group_after;

  // refreshed every cycle so that a stalled stage 2 sees current requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_group <= '0;
      s1_upper <= 1'b0;
      s1_low   <= '0;
    end else begin
      s1_valid <= |group_any;
      if (|group_any) begin
        s1_group <= after_found ? first_group(group_after) : first_group(group_any);
        s1_upper <= after_found && first_group(group_after) == ptr_group;
        s1_low   <= ptr_low;
      end
    end
  end

  // ===========================================================================
  // Stage 2: bit select
  // ===========================================================================

  logic [GROUP_W-1:0] s2_word;
  logic               s2_load;
  logic               s2_found;

  // The index in pick_idx is leaving this cycle but its request bit is still
  // set, so it is masked here to avoid picking it twice.
  always_comb begin
    s2_word = request[s1_group*GROUP_W+:GROUP_W];
    if (s1_upper) s2_word &= above(s1_low);
    if (pick_valid && pick_idx[IDX_W-1:LOW_W] == s1_group) begin
      s2_word[pick_idx[LOW_W-1:0]] = 1'b0;
    end
  end

  assign s2_found = s1_valid && |s2_word;
  assign s2_load  = !pick_valid || pick_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_idx   <= '0;
      pointer    <= {IDX_W{1'b1}};
    end else if (s2_load) begin
      pick_valid <= s2_found;
      if (s2_found) begin
        pick_idx <= {s1_group, first_low(s2_word)};
        pointer  <= {s1_group, first_low(s2_word)};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % GROUP_W == 0 && GROUPS > 1)
    else $fatal(1, "lyr_sched_pick: WIDTH must be a multiple of GROUP_W");
  end

  a_pick_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid && !pick_taken |=> pick_valid && $stable(
      pick_idx
  ))
  else $error("lyr_sched_pick: pick changed before it was taken");
  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s2_load && s2_found |-> request[{
    s1_group, first_low(s2_word)
  }])
  else $error("lyr_sched_pick: picked an index that is not requested");
  a_pick_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_load && s2_found && pick_valid |-> {s1_group, first_low(
      s2_word
  )} != pick_idx)
  else $error("lyr_sched_pick: the leaving index was picked again");
`endif

endmodule
