# =============================================================================
# corner_modes.tcl : one constraint mode for each timing corner
# =============================================================================

# The step has read its constraints into one mode and the libraries of the
# first corner. Each corner gets a copy of those constraints as a mode of its
# own and a scene with its libraries, so that a virtual clock that follows the
# clock tree takes each corner's own latency.

set constraints [file join $::env(OBJECTS_DIR) corner_modes_[pid].sdc]
write_sdc -no_timestamp $constraints

# libraries
foreach corner $::env(TIMING_CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    if {[lsearch -exact $::env(LIB_FILES) $library] < 0} {
      read_liberty $library
    }
  }
}

# modes and scenes
foreach corner $::env(TIMING_CORNERS) {
  read_sdc -mode $corner $constraints
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}
file delete $constraints

# The flow's reports name the corners from here on.
set ::env(CORNERS) $::env(TIMING_CORNERS)
