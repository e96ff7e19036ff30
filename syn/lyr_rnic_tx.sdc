# =============================================================================
# lyr_rnic_tx.sdc : timing constraints, 575 MHz core clock
# =============================================================================

# clock, in the library's time unit (ps)
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

# port clock
# Port delays count from a virtual clock of the same period. The neighbouring
# blocks are clocked by a tree like this one, so after the clock tree is built
# the layout gives this clock the tree's latency at each corner, and a port
# delay stays a share of the cycle between their registers and ours. Before
# that both clocks are ideal and time alike.
create_clock -name clk_port -period $clk_period

set_clock_uncertainty 50 [all_clocks]

# port budgets
# Inputs arrive up to 40 % into the cycle from the neighbouring block's flops,
# and outputs leave 40 % of the cycle for the receiver.
set in_max  [expr {$clk_period * 0.40}]
set in_min  20
set out_max [expr {$clk_period * 0.40}]
set out_min 20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_max  -clock clk_port $data_inputs
set_input_delay  -min $in_min  -clock clk_port $data_inputs
set_output_delay -max $out_max -clock clk_port [all_outputs]
set_output_delay -min $out_min -clock clk_port [all_outputs]

# reset
# The reset is asynchronous and released through the synchronizer, so its
# input path is not timed against the clock.
set_false_path -from [get_ports rst_n]
