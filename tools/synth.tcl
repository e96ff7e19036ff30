# =============================================================================
# synth.tcl : full-design synthesis and timing reports
# =============================================================================

# =============================================================================
# Helpers
# =============================================================================

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

proc read_file_list {path} {
  set channel [open $path r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

# The mapped netlist is seen flat. A kept unit prefixes its cells with
# "instance/", and a block inside it with "instance/u_block.".
proc unit_of {name} {
  set slash [string first "/" $name]
  if {$slash > 0} {
    set instance [string range $name 0 [expr {$slash - 1}]]
    if {[dict exists $::unit_module $instance]} {
      return $instance
    }
  }
  return "top"
}

proc block_of {name} {
  set unit [unit_of $name]
  if {$unit eq "top"} {
    return "top"
  }
  set rest [string range $name [string length "$unit/"] end]
  if {[regexp {^(u_[A-Za-z0-9_]+)\.} $rest -> block]} {
    return "$unit/$block"
  }
  return $unit
}

proc bump {dict_name key field amount} {
  upvar $dict_name table
  dict set table $key $field [expr {[dict get $table $key $field] + $amount}]
}

proc keep_worst {dict_name key slack pin} {
  upvar $dict_name table
  if {![dict exists $table $key worst] || $slack < [dict get $table $key worst]} {
    dict set table $key worst $slack
    dict set table $key worst_pin $pin
  }
}

proc macro_text {names} {
  if {[llength $names] == 0} {
    return "-"
  }
  set counts [dict create]
  foreach name $names {
    dict incr counts $name
  }
  set parts {}
  foreach name [lsort [dict keys $counts]] {
    lappend parts "[dict get $counts $name] x $name"
  }
  return [join $parts ", "]
}

proc slack_text {table key} {
  if {[dict exists $table $key worst]} {
    return [format "%.1f" [dict get $table $key worst]]
  }
  return "-"
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# =============================================================================
# Settings
# =============================================================================

set top        [setting SYNTH_TOP]
set file_lists [setting SYNTH_FILELISTS]
set defines    [setting SYNTH_DEFINES]
set cell_libs  [setting SYNTH_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set lefs       [setting SYNTH_LEFS]
set wire_rc    [setting SYNTH_WIRE_RC]
set dont_use   [setting SYNTH_DONT_USE]
set units      [expr {[info exists ::env(SYNTH_UNITS)] ? [string trim $::env(SYNTH_UNITS)] : ""}]
set reset      [setting SYNTH_RESET]
set sdc        [setting SYNTH_SDC]
set threads    [setting SYNTH_THREADS]
set out_dir    [setting SYNTH_OUT]
set path_count [setting SYNTH_PATHS]

file mkdir $out_dir

# =============================================================================
# Libraries
# =============================================================================

# The macro libraries count time in ns and the cells in ps. The first library
# read sets the units, so the macros are read last.
foreach lib $cell_libs {
  read_liberty $lib
}
foreach lib $macro_libs {
  read_liberty $lib
}
set_dont_use $dont_use

# wires
foreach lef $lefs {
  read_lef $lef
}
flow_source $wire_rc

# =============================================================================
# Design
# =============================================================================

set sources {}
foreach file_list $file_lists {
  lappend sources {*}[read_file_list $file_list]
}

set define_args {}
foreach define $defines {
  lappend define_args -define $define
}

read_rtl -top $top {*}$define_args $sources
if {[llength $units] > 0} {
  set_keep_hierarchy $units
}
set_reset_inputs $reset
set_thread_count $threads
read_sdc $sdc

# unit instances, found before the hierarchy is mapped. A unit synthesized
# alone keeps no modules.
set unit_module [dict create]
if {[llength $units] > 0} {
  foreach cell [get_cells -filter {is_hierarchical == true} *] {
    set module [get_property $cell ref_name]
    if {$module in $units} {
      dict set unit_module [get_full_name $cell] $module
    }
  }
}
foreach module $units {
  if {$module ni [dict values $unit_module]} {
    error "synth.tcl: no instance of $module under $top"
  }
}

# =============================================================================
# Synthesis
# =============================================================================

# stages for the equivalence checker, when asked for
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file mkdir $::env(SYNTH_STAGES)
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out_dir/$top.v

# =============================================================================
# Tool reports
# =============================================================================

report_results                                       > $out_dir/results.rpt
report_estimate -path_count 4                        > $out_dir/estimate.rpt
report_checks -path_count $path_count                > $out_dir/paths.rpt
report_checks -path_count $path_count -format end    > $out_dir/endpoints.rpt
report_cell_usage                                    > $out_dir/cells.rpt
report_memories                                      > $out_dir/memories.rpt

# =============================================================================
# Unit and block figures
# =============================================================================

set unit_keys [concat [lsort [dict keys $unit_module]] top]
set unit_stats [dict create]
foreach unit $unit_keys {
  dict set unit_stats $unit cells 0
  dict set unit_stats $unit area 0.0
  dict set unit_stats $unit endpoints 0
  dict set unit_stats $unit failing 0
}

# cells, area and macros
set unit_macros [dict create]
set memory_macros [dict create]
set total_cells 0
set total_area 0.0
foreach cell [get_cells -hierarchical *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  bump unit_stats $unit cells 1
  bump unit_stats $unit area $area
  incr total_cells
  set total_area [expr {$total_area + $area}]
  if {[get_property $cell is_macro]} {
    set kind [get_property $cell ref_name]
    dict lappend unit_macros $unit $kind
    regsub {\.g_macros\..*$} [get_full_name $cell] "" memory
    dict lappend memory_macros $memory $kind
  }
}

# macros of each RAM wrapper
set channel [open $out_dir/macros.rpt w]
puts $channel [format "%-36s %s" memory macros]
foreach memory [lsort [dict keys $memory_macros]] {
  puts $channel [format "%-36s %s" $memory [macro_text [dict get $memory_macros $memory]]]
}
close $channel

# endpoint slack, setup only
set block_stats [dict create]
set failing_rows {}
set endpoints [concat [all_registers -data_pins] [all_outputs]]
set total_endpoints 0
set total_failing 0
set worst_netlist 1e30
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of $name]
  set block [block_of $name]
  if {![dict exists $block_stats $block]} {
    dict set block_stats $block [dict create endpoints 0 failing 0]
  }
  bump unit_stats $unit endpoints 1
  bump block_stats $block endpoints 1
  keep_worst unit_stats $unit $slack $pin
  keep_worst block_stats $block $slack $pin
  incr total_endpoints
  if {$slack < 0} {
    lappend failing_rows [list $slack $name]
    bump unit_stats $unit failing 1
    bump block_stats $block failing 1
    incr total_failing
  }
  if {$slack < $worst_netlist} {
    set worst_netlist $slack
  }
}

# clock gating checks, at the readers of the clock gate latches
set worst_gating 1e30
set worst_gating_pin "-"
foreach latch_output [all_registers -level_sensitive -output_pins] {
  foreach net [get_nets -of_objects $latch_output] {
    foreach pin [get_pins -of_objects $net -filter {direction == input}] {
      set slack [get_property $pin slack_max]
      if {$slack < $worst_gating} {
        set worst_gating $slack
        set worst_gating_pin [get_full_name $pin]
      }
    }
  }
}

# units
set channel [open $out_dir/units.rpt w]
puts $channel [format "%-10s %-18s %8s %11s %10s %8s %9s  %s" \
    instance module cells area_um2 worst_ps failing endpoints macros]
foreach unit $unit_keys {
  set module [expr {$unit eq "top" ? $top : [dict get $unit_module $unit]}]
  puts $channel [format "%-10s %-18s %8d %11.1f %10s %8d %9d  %s" \
      $unit $module \
      [dict get $unit_stats $unit cells] \
      [dict get $unit_stats $unit area] \
      [slack_text $unit_stats $unit] \
      [dict get $unit_stats $unit failing] \
      [dict get $unit_stats $unit endpoints] \
      [macro_text [expr {[dict exists $unit_macros $unit] ? [dict get $unit_macros $unit] : {}}]]]
}
puts $channel [format "%-10s %-18s %8d %11.1f %10.1f %8d %9d" \
    total "" $total_cells $total_area $worst_netlist $total_failing $total_endpoints]
close $channel

# worst path of each unit
set channel [open $out_dir/unit_paths.rpt w]
close $channel
foreach unit $unit_keys {
  if {[dict exists $unit_stats $unit worst_pin]} {
    report_checks -to [dict get $unit_stats $unit worst_pin] >> $out_dir/unit_paths.rpt
  }
}

# blocks, worst first
set block_rows {}
dict for {block stats} $block_stats {
  lappend block_rows [list $block [dict get $stats worst] [dict get $stats failing] \
      [dict get $stats endpoints]]
}
set channel [open $out_dir/blocks.rpt w]
puts $channel [format "%-28s %10s %8s %9s" block worst_ps failing endpoints]
foreach row [lsort -real -index 1 $block_rows] {
  lassign $row block worst failing count
  puts $channel [format "%-28s %10.1f %8d %9d" $block $worst $failing $count]
}
close $channel

# failing endpoints, worst first
set channel [open $out_dir/failing.rpt w]
puts $channel [format "%10s  %s" slack_ps endpoint]
foreach row [lsort -real -index 0 $failing_rows] {
  puts $channel [format "%10.1f  %s" {*}$row]
}
close $channel

# worst path of each failing block
set channel [open $out_dir/block_paths.rpt w]
close $channel
foreach row [lsort -real -index 1 $block_rows] {
  lassign $row block worst
  if {$worst < 0} {
    report_checks -to [dict get $block_stats $block worst_pin] >> $out_dir/block_paths.rpt
  }
}

# =============================================================================
# Summary
# =============================================================================

# The estimate counts wires, the clock tree and the buffers that placement
# adds. Its worst path is the slack that synthesis built for.
set worst_estimate 1e30
foreach {match slack} [regexp -all -inline {is needed at [-0-9.]+, slack (-?[0-9.]+)} \
    [read_text $out_dir/estimate.rpt]] {
  if {$slack < $worst_estimate} {
    set worst_estimate $slack
  }
}

set period [get_property [lindex [all_clocks] 0] period]

set channel [open $out_dir/summary.rpt w]
puts $channel "Synthesis of $top at a $period ps clock"
puts $channel ""
puts $channel "Timing"
puts $channel [format "  %-46s %10.1f ps" "worst setup slack, layout estimate" $worst_estimate]
puts $channel [format "  %-46s %10.1f ps" "worst setup slack, netlist before repair" $worst_netlist]
puts $channel [format "  %-46s %10d of %d" "failing endpoints, netlist before repair" \
    $total_failing $total_endpoints]
if {$worst_gating < 1e29} {
  puts $channel [format "  %-46s %10.1f ps, at %s" "worst clock gating check, netlist" \
      $worst_gating $worst_gating_pin]
} else {
  puts $channel [format "  %-46s %10s" "worst clock gating check, netlist" "not timed"]
}
puts $channel ""
puts $channel "Latest paths, layout estimate"
foreach {match from to slack} [regexp -all -inline \
    {Path from (\S+) to (\S+): starts at [-0-9.]+, arrives at [-0-9.]+, is needed at [-0-9.]+, slack (-?[0-9.]+)} \
    [read_text $out_dir/estimate.rpt]] {
  puts $channel [format "  %10.1f  %s" $slack $from]
  puts $channel [format "  %10s  -> %s" "" $to]
}
puts $channel ""
puts $channel "Units (netlist before repair)"
foreach line [split [string trimright [read_text $out_dir/units.rpt]] "\n"] {
  puts $channel "  $line"
}
puts $channel ""
puts $channel "Worst $path_count paths (netlist before repair)"
set paths_text [read_text $out_dir/paths.rpt]
set found 0
foreach {match endpoint slack startpoint} [regexp -all -inline \
    {Endpoint (\S+), slack (-?[0-9.]+)\nStartpoint (\S+),} $paths_text] {
  puts $channel [format "  %10.1f  %s" $slack $startpoint]
  puts $channel [format "  %10s  -> %s" "" $endpoint]
  incr found
}
if {$found == 0} {
  puts $channel "  none"
}
close $channel
