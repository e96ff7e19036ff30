# =============================================================================
# lyr_rnic_tx_synth.sdc : constraints for timing before placement
# =============================================================================

source [file join [file dirname [info script]] lyr_rnic_tx.sdc]

# data pins only
# The reset tree is built during placement, so until then the synchronized
# reset is one unbuffered net to every flop and its recovery checks mean
# nothing. They are timed on the placed design, which uses lyr_rnic_tx.sdc.
set_false_path -to [all_registers -async_pins]
