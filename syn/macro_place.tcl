# Macro placement of the small build

# Pack the macros in shelves along the bottom and top edges of the core, tallest first, and fix
# them there. The automatic macro placer partitions the flat netlist of about 590,000 cells
# and had not placed a macro after 20 minutes, so it is skipped once every macro is fixed.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [$core yMin]
set core_top [$core yMax]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr { round(2 * $halo_x * $dbu) }]
set gap_y [expr { round(2 * $halo_y * $dbu) }]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

# Collect the macros, tallest first, then by name so each unit's macros sit together
set macros [list]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] eq "BLOCK" } {
    lappend macros [list [$master getHeight] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# Round a coordinate up to a multiple of the step
proc snap_up { value step } {
  return [expr { (($value + $step - 1) / $step) * $step }]
}

# Fill shelves, alternating between the bottom and the top edge
set bottom_line [expr { $core_bottom + $gap_y / 2 }]
set top_line [expr { $core_top - $gap_y / 2 }]
set side bottom
set x [expr { $core_left + $gap_x / 2 }]
set shelf_height 0
set placed 0
foreach macro $macros {
  lassign $macro height name inst
  set width [[$inst getMaster] getWidth]
  if { $x + $width > $core_right - $gap_x / 2 } {
    if { $side eq "bottom" } {
      set bottom_line [expr { $bottom_line + $shelf_height + $gap_y }]
      set side top
    } else {
      set top_line [expr { $top_line - $shelf_height - $gap_y }]
      set side bottom
    }
    set x [expr { $core_left + $gap_x / 2 }]
    set shelf_height 0
  }
  if { $shelf_height == 0 } {
    set shelf_height $height
  }
  set x [snap_up $x $site_width]
  if { $side eq "bottom" } {
    set y [snap_up $bottom_line $row_height]
  } else {
    set y [expr { (($top_line - $height) / $row_height) * $row_height }]
  }
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  set x [expr { $x + $width + $gap_x }]
  incr placed
}
puts "macro_place: $placed macros fixed in shelves, bottom edge to\
  [format %.1f [expr { ($bottom_line - $core_bottom) / double($dbu) }]] um,\
  top edge from [format %.1f [expr { ($top_line - $core_bottom) / double($dbu) }]] um"
