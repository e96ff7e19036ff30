# =============================================================================
# signoff.tcl : routed layout checks and figures
# =============================================================================

# The flow writes 6_final.sdc only once extraction has passed.
source $::env(SCRIPTS_DIR)/load.tcl
if {[file exists $::env(RESULTS_DIR)/6_final.sdc]} {
  load_design 6_final.odb 6_final.sdc
} else {
  load_design 6_final.odb 6_1_fill.sdc
}
source $::env(CORNER_MODES_TCL)

set block        [ord::get_db_block]
set microns      [$block getDbUnitsPerMicron]
set report_path  $::env(SIGNOFF_REPORT)
set report_dir   [file dirname $report_path]
set findings     {}
file delete $report_dir/signoff_failing.rpt
set rows         {}

proc row {name value} {
  lappend ::rows [format "%-30s %s" "$name:" $value]
}

proc finding {text} {
  lappend ::findings $text
}

# =============================================================================
# Cells and area
# =============================================================================

set physical_only [find_physical_only_masters]
set cells  0
set macros 0
set area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical_only} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]

row "cells" $cells
row "macros" $macros
row "cell area (um2)" [format "%.1f" $area]
row "core area (um2)" [format "%.1f" $core_area]
row "utilization (%)" [format "%.1f" [expr {100.0 * $area / $core_area}]]

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
row "unrouted nets" $unrouted
if {$unrouted > 0} {
  finding "$unrouted unrouted nets"
}

# the router's own report, then a check of the final layout
set route_drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $route_drc_file]} {
  set channel [open $route_drc_file r]
  set route_drc [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  row "router DRC violations" $route_drc
  if {$route_drc > 0} {
    finding "$route_drc router DRC violations"
  }
} else {
  row "router DRC violations" "no report"
  finding "no router DRC report in $route_drc_file"
}

set drc_file $report_dir/signoff_drc.rpt
file delete $drc_file
drt::check_drc -output_file $drc_file
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set final_drc [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  row "final DRC violations" $final_drc
  if {$final_drc > 0} {
    finding "$final_drc DRC violations in the final layout"
  }
} else {
  row "final DRC violations" "no report"
  finding "the DRC check of the final layout wrote no report"
}

# =============================================================================
# Timing
# =============================================================================

set_propagated_clock [all_clocks]
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef_file]} {
  read_spef $spef_file
  row "parasitics" "extracted"
} else {
  estimate_parasitics -placement
  row "parasitics" "placement estimate"
  finding "no extracted parasitics in $spef_file"
}

# every port but the clock needs both a minimum and a maximum delay
set ports_file $report_dir/signoff_ports.rpt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set channel [open $ports_file r]
set open_ports 0
foreach {match count} [regexp -all -inline {(\d+) \w+ ports? missing} [read $channel]] {
  incr open_ports $count
}
close $channel
row "ports without both delays" $open_ports
if {$open_ports > 0} {
  finding "$open_ports ports without both a minimum and a maximum delay"
}

# Register to register slack, apart from the ports, tells a fault of the
# port constraints from one of the logic.
proc worst_between_registers {corner min_max} {
  if {[catch {find_timing_paths -from [all_registers] -to [all_registers] -path_delay $min_max \
                  -corner $corner -group_path_count 1} paths]} {
    return "not timed"
  }
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq {}} {
    return "no paths"
  }
  return [format "%.1f" $worst]
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    row "worst $check slack $corner (ps)" [format "%.1f" $slack]
    if {[catch {worst_between_registers $corner $min_max} text]} {
      set text "not timed"
    }
    row "  between registers (ps)" $text
    if {$slack < 0} {
      finding "negative $check slack at $corner"
      report_checks -path_delay $min_max -corner $corner -group_path_count 5 \
          -fields {slew capacitance fanout} >> $report_dir/signoff_failing.rpt
    }
  }
}

# =============================================================================
# Verdict
# =============================================================================

set channel [open $report_path w]
puts $channel "Sign-off of $::env(DESIGN_NAME)"
puts $channel ""
foreach line $rows {
  puts $channel "  $line"
}
puts $channel ""
foreach text $findings {
  puts $channel "fail: $text"
}
if {[llength $findings] == 0} {
  puts $channel "verdict: pass"
} else {
  puts $channel "verdict: fail"
}
close $channel
