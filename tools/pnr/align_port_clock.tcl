# =============================================================================
# align_port_clock.tcl : port clock follows the clock tree
# =============================================================================

# The setting is kept in the layout database, so every later step, the final
# report and the sign-off check time the ports against the tree as built.
align_virtual_clocks -follow
