// =============================================================================
// lyr_sched_pick.sv : pipelined round-robin find-next-set
// =============================================================================

module lyr_sched_pick #(
    parameter  int WIDTH   = 1024,
    parameter  int GROUP_W = 32,
    localparam int IDX_W   = $clog2(WIDTH),
    localparam int GROUPS  = WIDTH / GROUP_W
) (
    input logic clk,
    input logic rst_n,

    input logic [WIDTH-1:0] request,

    output logic               pick_valid,
    output logic [  IDX_W-1:0] pick_idx,
    output logic [ GROUPS-1:0] pick_group_hot,
    output logic [GROUP_W-1:0] pick_low_hot,
    input  logic               pick_taken
);

  localparam int GRP_W = $clog2(GROUPS);
  localparam int LOW_W = $clog2(GROUP_W);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Lowest set bit, found by a tree that halves the field at each level, so
  // the depth stays at log2 of the width even where synthesis trades speed
  // for area.
  function automatic logic [LOW_W:0] first_low(input logic [GROUP_W-1:0] bits);
    logic [GROUP_W-1:0] found;
    logic [  LOW_W-1:0] index [GROUP_W];
    found = bits;
    for (int i = 0; i < GROUP_W; i++) index[i] = '0;
    for (int level = 0; level < LOW_W; level++) begin
      for (int node = 0; node < (GROUP_W >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | LOW_W'(1 << level);
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  function automatic logic [GRP_W:0] first_group(input logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] found;
    logic [ GRP_W-1:0] index [GROUPS];
    found = bits;
    for (int i = 0; i < GROUPS; i++) index[i] = '0;
    for (int level = 0; level < GRP_W; level++) begin
      for (int node = 0; node < (GROUPS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | GRP_W'(1 << level);
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Lowest set bit as a one-hot, from a prefix OR, so that no decoder follows
  // the search. The top bit stands in when none is set, as the index tree
  // then gives the last index.
  function automatic logic [GROUP_W-1:0] first_low_hot(input logic [GROUP_W-1:0] bits);
    logic [GROUP_W-1:0] below;
    bits[GROUP_W-1] = 1'b1;
    below = bits << 1;
    for (int step = 1; step < GROUP_W; step *= 2) below |= below << step;
    return bits & ~below;
  endfunction

  function automatic logic [GROUPS-1:0] first_group_hot(input logic [GROUPS-1:0] bits);
    logic [GROUPS-1:0] below;
    below = bits << 1;
    for (int step = 1; step < GROUPS; step *= 2) below |= below << step;
    return bits & ~below;
  endfunction

  // request word of a one-hot group, so that each select fans out to one word
  function automatic logic [GROUP_W-1:0] group_word(input logic [WIDTH-1:0] bits,
                                                    input logic [GROUPS-1:0] hot);
    group_word = '0;
    for (int g = 0; g < GROUPS; g++) group_word |= bits[g*GROUP_W+:GROUP_W] & {GROUP_W{hot[g]}};
  endfunction

  // bits strictly above position low
  function automatic logic [GROUP_W-1:0] above(input logic [LOW_W-1:0] low);
    for (int i = 0; i < GROUP_W; i++) above[i] = LOW_W'(i) > low;
  endfunction

  function automatic logic [GROUPS-1:0] groups_above(input logic [GRP_W-1:0] group);
    for (int g = 0; g < GROUPS; g++) groups_above[g] = GRP_W'(g) > group;
  endfunction

  // ===========================================================================
  // Stage 1: group select
  // ===========================================================================

  // round-robin pointer, the last index picked
  logic [ GRP_W-1:0] ptr_group;
  logic [GROUPS-1:0] ptr_group_hot;
  logic [ LOW_W-1:0] ptr_low;
  logic [GROUPS-1:0] group_any;
  logic              own_after;
  logic [   GRP_W:0] later_first;
  logic [   GRP_W:0] any_first;
  logic [ GRP_W-1:0] next_group;
  logic [GROUPS-1:0] next_group_hot;

  logic              s1_valid;
  logic [ GRP_W-1:0] s1_group;
  logic [GROUPS-1:0] s1_group_hot;
  logic              s1_upper;
  logic [ LOW_W-1:0] s1_low;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_any[g] = |request[g*GROUP_W+:GROUP_W];
  end

  assign own_after   = |(group_word(request, ptr_group_hot) & above(ptr_low));

  assign later_first = first_group(group_any & groups_above(ptr_group));
  assign any_first   = first_group(group_any);

  // the one-hot group comes from its own search, not from a decoder
  always_comb begin
    if (own_after) begin
      next_group     = ptr_group;
      next_group_hot = ptr_group_hot;
    end else if (later_first[GRP_W]) begin
      next_group     = later_first[GRP_W-1:0];
      next_group_hot = first_group_hot(group_any & groups_above(ptr_group));
    end else begin
      next_group     = any_first[GRP_W-1:0];
      next_group_hot = first_group_hot(group_any);
    end
  end

  // refreshed every cycle so that a stalled stage 2 sees current requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= 1'b0;
      s1_group     <= '0;
      s1_group_hot <= GROUPS'(1);
      s1_upper     <= 1'b0;
      s1_low       <= '0;
    end else begin
      s1_valid <= any_first[GRP_W];
      if (any_first[GRP_W]) begin
        s1_group     <= next_group;
        s1_group_hot <= next_group_hot;
        s1_upper     <= own_after;
        s1_low       <= ptr_low;
      end
    end
  end

  // ===========================================================================
  // Stage 2: bit select
  // ===========================================================================

  logic [GROUP_W-1:0] s2_word;
  logic [    LOW_W:0] s2_first;
  logic               s2_load;
  logic               s2_found;

  // The index in pick_idx is leaving this cycle but its request bit is still
  // set, so it is masked here to avoid picking it twice.
  always_comb begin
    s2_word = group_word(request, s1_group_hot);
    if (s1_upper) s2_word &= above(s1_low);
    if (pick_valid && pick_idx[IDX_W-1:LOW_W] == s1_group) s2_word &= ~pick_low_hot;
  end

  assign s2_first = first_low(s2_word);
  assign s2_found = s1_valid && s2_first[LOW_W];
  assign s2_load  = !pick_valid || pick_taken;

  // The pick is loaded whether or not one was found, so that its enable
  // carries only the late pick_taken and not the search. The pointer keeps
  // the last real pick, and starts at the last index so that the first pick
  // is the lowest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid     <= 1'b0;
      pick_idx       <= '1;
      pick_group_hot <= {1'b1, {(GROUPS - 1) {1'b0}}};
      pick_low_hot   <= {1'b1, {(GROUP_W - 1) {1'b0}}};
    end else if (s2_load) begin
      pick_valid     <= s2_found;
      pick_idx       <= {s1_group, s2_first[LOW_W-1:0]};
      pick_group_hot <= s1_group_hot;
      pick_low_hot   <= first_low_hot(s2_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_group     <= '1;
      ptr_group_hot <= {1'b1, {(GROUPS - 1) {1'b0}}};
      ptr_low       <= '1;
    end else if (s2_load && s2_found) begin
      ptr_group     <= s1_group;
      ptr_group_hot <= s1_group_hot;
      ptr_low       <= s2_first[LOW_W-1:0];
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
    s1_group, s2_first[LOW_W-1:0]
  }])
  else $error("lyr_sched_pick: picked an index that is not requested");
  a_pick_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_load && s2_found && pick_valid |-> {s1_group, s2_first[LOW_W-1:0]} != pick_idx)
  else $error("lyr_sched_pick: the leaving index was picked again");
  a_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_found |-> (s2_word & ((GROUP_W'(1) << s2_first[LOW_W-1:0]) - 1'b1)) == '0)
  else $error("lyr_sched_pick: a lower requested index was passed over");
  a_group_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s1_group_hot == GROUPS'(1) << s1_group && ptr_group_hot == GROUPS'(1) << ptr_group)
  else $error("lyr_sched_pick: decoded group differs from its index");

  a_pick_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_group_hot == GROUPS'(1) << pick_idx[IDX_W-1:LOW_W]
                   && pick_low_hot == GROUP_W'(1) << pick_idx[LOW_W-1:0])
  else $error("lyr_sched_pick: decoded pick differs from its index");
`endif

endmodule
