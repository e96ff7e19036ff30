# =============================================================================
# rtx_macros.tcl : retransmit unit macros in a row and columns
# =============================================================================

# The seven 2048x39 RAMs (tracking pool and timer deadlines) stand in one row
# along the bottom edge of the core. The 112 register files (QP table, link RAM
# and error index) stand above them in columns, filled bottom to top in that
# order, so that each memory keeps its macros in neighbouring columns. Every
# macro has its pins on its left edge, faces a channel of its own, and has its
# pin edge midway between two M5 supply straps. The logic is placed in the
# channels and in the free corner of the bottom row. The macros are locked.

set block   [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]

# grid
set strap_pitch  5.4
set strap_offset 0.3
set row_height   0.27
set site_width   0.054
set ram_slot     32.4
set file_slot    27.0
set file_gap     2.16
set band_gap     10.8

set core_left   [expr {double([$core xMin]) / $microns}]
set core_bottom [expr {double([$core yMin]) / $microns}]
set core_width  [expr {double([$core dx]) / $microns}]
set core_height [expr {double([$core dy]) / $microns}]

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# The pin edge of a slot lies midway between two straps, with the macro to its
# right and the channel to its left.
proc place_in_slot {inst slot_left slot_width y} {
  global microns core_left core_bottom strap_pitch strap_offset site_width row_height
  set master [$inst getMaster]
  set width  [expr {double([$master getWidth]) / $microns}]
  set span   [expr {ceil($width / $strap_pitch) * $strap_pitch}]
  set left   [expr {$core_left + $strap_offset + \
                    floor(($slot_left - $core_left) / $strap_pitch) * $strap_pitch}]
  set edge   [expr {$left + $slot_width - $span + $strap_pitch / 2.0}]
  set x      [snap [expr {$edge - $core_left}] $site_width]
  set y      [snap [expr {$y - $core_bottom}] $row_height]
  place_macro -macro_name [$inst getName] \
              -location [list [expr {$core_left + $x}] [expr {$core_bottom + $y}]] \
              -orientation R0
  $inst setPlacementStatus LOCKED
}

# macros by memory, in row and column order, found by the memory's own
# instance name wherever the unit holds it
set memories {u_pool u_deadline_ram u_qp_table u_links u_index_ram}
set found [dict create]
foreach memory $memories {
  dict set found $memory {}
}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set owner ""
  foreach memory $memories {
    if {[regexp "(^|\\.)$memory\\.g_macros" $name]} {
      set owner $memory
    }
  }
  if {$owner eq "" || ![regexp {g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> row col]} {
    error "macro $name belongs to no memory of the retransmit unit"
  }
  dict lappend found $owner [list $row $col $inst]
}

set rams  {}
set files {}
foreach memory $memories {
  foreach entry [lsort -integer -index 1 [lsort -integer -index 0 [dict get $found $memory]]] {
    if {[[[lindex $entry 2] getMaster] getName] eq "fakeram7_2048x39"} {
      lappend rams [lindex $entry 2]
    } else {
      lappend files [lindex $entry 2]
    }
  }
}
if {[llength $rams] != 7 || [llength $files] != 112} {
  error "expected 7 RAMs and 112 register files, found [llength $rams] and [llength $files]"
}

# RAM row
if {[llength $rams] * $ram_slot > $core_width} {
  error "the RAM row needs [expr {[llength $rams] * $ram_slot}] um, the core is $core_width um wide"
}
set slot 0
foreach inst $rams {
  place_in_slot $inst [expr {$core_left + $slot * $ram_slot}] $ram_slot $core_bottom
  incr slot
}
set ram_height [expr {double([[[lindex $rams 0] getMaster] getHeight]) / $microns}]

# register file columns
set file_height [expr {double([[[lindex $files 0] getMaster] getHeight]) / $microns}]
set band_bottom [expr {$core_bottom + $ram_height + $band_gap}]
set per_column  [expr {int(($core_bottom + $core_height - $band_bottom) / ($file_height + $file_gap))}]
set columns     [expr {int(ceil(double([llength $files]) / $per_column))}]
if {$per_column < 1 || $columns * $file_slot > $core_width} {
  error "[llength $files] register files do not fit in columns of $per_column above the RAM row"
}
set group_left [expr {$core_left + ($core_width - $columns * $file_slot) / 2.0}]
set index 0
foreach inst $files {
  set column [expr {$index / $per_column}]
  set level  [expr {$index % $per_column}]
  place_in_slot $inst [expr {$group_left + $column * $file_slot}] $file_slot \
      [expr {$band_bottom + $level * ($file_height + $file_gap)}]
  incr index
}
puts "retransmit macros: [llength $rams] RAMs in a row, [llength $files] register files in $columns columns of $per_column"
