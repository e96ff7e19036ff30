# =============================================================================
# macro_place.tcl : reorder buffer register files in two tiers
# =============================================================================

# The 24 register files of the reorder buffer have 210 M4 pins packed along
# 19 um of one long edge. They are placed in two tiers along the bottom of the core,
# one bank a tier, each with a channel on its pin side and its pin edge midway
# between the M5 supply straps. The macros are locked, so the macro placer
# arranges the other macros around them.

set block   [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]

# grid
set strap_pitch  5.4
set strap_offset 0.3
set row_height   0.27
set site_width   0.054
set tier_gap     2.16
set per_tier     12

set core_left   [expr {double([$core xMin]) / $microns}]
set core_bottom [expr {double([$core yMin]) / $microns}]
set core_width  [expr {double([$core dx]) / $microns}]

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# macros by bank
set rob_macros {}
foreach inst [$block getInsts] {
  if {[regexp {^(?:u_dma\.)?u_rob\.g_bank\\?\[(\d+)\\?\]\..*g_row\\?\[(\d+)\\?\]\..*g_col\\?\[(\d+)\\?\]\..*u_macro$} \
         [$inst getName] -> bank row col]} {
    lappend rob_macros [list $bank $row $col $inst]
  }
}
if {[llength $rob_macros] != 2 * $per_tier} {
  error "expected [expr {2 * $per_tier}] reorder buffer macros, found [llength $rob_macros]"
}

# slots
set slot_width [expr {floor($core_width / $per_tier / $strap_pitch) * $strap_pitch}]
set group_left [expr {$core_left + ($core_width - $per_tier * $slot_width) / 2.0}]
set group_left [expr {$core_left + $strap_offset + \
                      floor(($group_left - $core_left) / $strap_pitch) * $strap_pitch}]

foreach entry $rob_macros {
  lassign $entry bank row col inst
  set master     [$inst getMaster]
  set width      [expr {double([$master getWidth]) / $microns}]
  set height     [expr {double([$master getHeight]) / $microns}]
  set slot       [expr {$row * 4 + $col}]

  # Pins face left, into the channel of the slot, and the pin edge lies
  # halfway between two M5 straps so that each pin can drop a via.
  set span       [expr {ceil($width / $strap_pitch) * $strap_pitch}]
  set pin_edge   [expr {$group_left + ($slot + 1) * $slot_width - $span + $strap_pitch / 2.0}]
  set x          [snap [expr {$pin_edge - $core_left}] $site_width]
  set y          [snap [expr {$bank * ($height + $tier_gap)}] $row_height]
  place_macro -macro_name [$inst getName] \
              -location [list [expr {$core_left + $x}] [expr {$core_bottom + $y}]] \
              -orientation R0
  $inst setPlacementStatus LOCKED
}
