`verilator_config
// =============================================================================
// lyr_rnic_tx.vlt : lint waivers for the shipped builds
// =============================================================================

// Assertions name the reset in disable iff, which reads it as a level. No
// synthesized logic uses a reset synchronously, so both the unit reset port
// and the synchronizer flop that drives it at the top are waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*lyr_rst_sync.sv" -match "*u_rst_sync.sync_q'"

// The check-in client of the QP context store gets no response, so its
// response valid is left unconnected at the top.
lint_off -rule UNUSEDSIGNAL -file "*lyr_rnic_tx.sv" -match "*'qpc_rsp_valid'*"
