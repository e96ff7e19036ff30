# =============================================================================
# hold_repair.tcl : hold repair after the clock tree, without a buffer cap
# =============================================================================

# The 50 ps clock uncertainty counts against hold too, so nearly every flop that
# another flop or a port feeds directly needs a hold buffer. The flow's repair
# stops at buffers for 20 % of the cells, so hold is repaired again here with no
# cap, to the same margin, and the cells are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
