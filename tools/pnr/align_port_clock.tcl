# =============================================================================
# align_port_clock.tcl : port clock follows the clock tree
# =============================================================================

# The setting is kept in the layout database, so every later step, the final
# report and the sign-off check time the ports against the tree as built. Only
# the port clock follows it. The gate clock of the active output stays at the
# clock's root, where the top's clock gate latches that output.
align_virtual_clocks -follow clk_port
