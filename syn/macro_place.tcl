# Small build macro placement

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set gap_x [expr { round(2 * $halo_x * $dbu) }]
set gap_y [expr { round(2 * $halo_y * $dbu) }]
set site [[lindex [$block getRows] 0] getSite]
set row_height [$site getHeight]
set site_width [$site getWidth]
set start_time [clock seconds]

# Leave a routing channel
set channel [expr { $gap_x + round(8 * $dbu) }]

# Name the unit of an instance
# The unit is the path down to the first module instance (u_*), or one level further inside a unit
# listed in split_units.
set split_units [list]
proc unit_of { name } {
  global split_units
  set parts [split $name .]
  if { [llength $parts] < 2 } {
    return ""
  }
  set path [list]
  foreach part [lrange $parts 0 end-1] {
    lappend path $part
    if { [string match u_* $part] } {
      set unit [join $path .]
      if { [lsearch -exact $split_units $unit] < 0 } {
        return $unit
      }
    }
  }
  return [join $path .]
}

# Collect macros per unit
proc collect_macros { } {
  global block gap_x gap_y macro_area macros
  set macros [dict create]
  set macro_area [dict create]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master getType] ne "BLOCK" } {
      continue
    }
    set unit [unit_of [$inst getName]]
    dict lappend macros $unit $inst
    dict incr macro_area $unit [expr { ([$master getWidth] + $gap_x) * \
      wide([$master getHeight] + $gap_y) }]
  }
}
collect_macros

# Split the large units
# A unit holding more than a third of the macro area would otherwise place most of its macros far
# from its logic.
set total_macro_area 0
dict for {unit area} $macro_area {
  incr total_macro_area $area
}
dict for {unit area} $macro_area {
  if { $unit ne "" && 3 * $area > $total_macro_area } {
    lappend split_units $unit
  }
}
if { [llength $split_units] > 0 } {
  collect_macros
}

# Label the named instances
set frontier [list]
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  if { $unit ne "" && [string match *u_* $unit] } {
    set label([$inst getId]) $unit
    lappend frontier $inst
  }
}
set seeded [llength $frontier]

# Spread the unit labels over nets
# Nets with more than 32 pins are skipped, because clocks, resets and wide enables would pull every
# cell into whichever unit reached them first.
set max_fanout 32
while { [llength $frontier] > 0 } {
  set next [list]
  foreach inst $frontier {
    set unit $label([$inst getId])
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net eq "NULL" } {
        continue
      }
      set net_id [$net getId]
      if { [info exists visited($net_id)] } {
        continue
      }
      set visited($net_id) 1
      if { [$net getSigType] in {POWER GROUND CLOCK} } {
        continue
      }
      set iterms [$net getITerms]
      if { [llength $iterms] > $max_fanout } {
        continue
      }
      foreach other $iterms {
        set other_inst [$other getInst]
        set other_id [$other_inst getId]
        if { ![info exists label($other_id)] } {
          set label($other_id) $unit
          lappend next $other_inst
        }
      }
    }
  }
  set frontier $next
}
array unset visited

# Sum cell area per unit
set cell_area [dict create]
set unlabelled 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] eq "BLOCK" } {
    continue
  }
  set area [expr { [$master getWidth] * wide([$master getHeight]) }]
  if { [info exists label([$inst getId])] } {
    dict incr cell_area $label([$inst getId]) $area
  } else {
    incr unlabelled
  }
}
set units [lsort [dict keys $cell_area]]
foreach unit [dict keys $macro_area] {
  if { $unit ni $units } {
    error "macro_place: macros of $unit have no labelled cells"
  }
}
puts "macro_place: [llength $units] units from $seeded named cells, $unlabelled cells unlabelled"

# Count nets between units
set links [dict create]
set port_links [dict create]
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND CLOCK} } {
    continue
  }
  set iterms [$net getITerms]
  if { [llength $iterms] > $max_fanout } {
    continue
  }
  set net_units [list]
  foreach iterm $iterms {
    set id [[$iterm getInst] getId]
    if { [info exists label($id)] && $label($id) ni $net_units } {
      lappend net_units $label($id)
    }
  }
  if { [llength [$net getBTerms]] > 0 } {
    foreach unit $net_units {
      dict incr port_links $unit
    }
  }
  foreach first $net_units {
    foreach second $net_units {
      if { $first ne $second } {
        dict incr links "$first $second"
      }
    }
  }
}
proc link { first second } {
  global links
  return [expr { [dict exists $links "$first $second"] ? [dict get $links "$first $second"] : 0 }]
}

# Weigh each unit
set weights [dict create]
foreach unit $units {
  set weight [expr { [dict get $cell_area $unit] / $::env(PLACE_DENSITY) }]
  if { [dict exists $macro_area $unit] } {
    set weight [expr { $weight + [dict get $macro_area $unit] }]
  }
  dict set weights $unit $weight
}

# Chain the units
# The chain starts at the unit with most nets to the ports. Each next unit is scored on its nets to
# the last unit of the chain and, at half weight, to the one before.
set chain [list]
set best ""
foreach unit $units {
  set count [expr { [dict exists $port_links $unit] ? [dict get $port_links $unit] : 0 }]
  if { $best eq "" || $count > $best_count } {
    set best $unit
    set best_count $count
  }
}
lappend chain $best
set left [lsearch -all -inline -not -exact $units $best]
while { [llength $left] > 0 } {
  set last [lindex $chain end]
  set before [expr { [llength $chain] > 1 ? [lindex $chain end-1] : "" }]
  set best ""
  foreach unit $left {
    set score [expr { [link $last $unit] + ($before eq "" ? 0 : 0.5 * [link $before $unit]) }]
    if { $score == 0 } {
      foreach placed $chain {
        set score [expr { $score + 0.01 * [link $placed $unit] }]
      }
    }
    set score [expr { $score + 1e-12 * [dict get $weights $unit] }]
    if { $best eq "" || $score > $best_score } {
      set best $unit
      set best_score $score
    }
  }
  lappend chain $best
  set left [lsearch -all -inline -not -exact $left $best]
}

# Size each unit's largest macro
set macro_sizes [dict create]
dict for {unit list} $macros {
  set width 0
  set height 0
  foreach inst $list {
    set width [expr { max($width, [[$inst getMaster] getWidth] + $gap_x) }]
    set height [expr { max($height, [[$inst getMaster] getHeight] + $gap_y) }]
  }
  dict set macro_sizes $unit [list $width $height]
}
proc fits { chain width height } {
  global macro_sizes
  foreach unit $chain {
    if { [dict exists $macro_sizes $unit] } {
      lassign [dict get $macro_sizes $unit] need_width need_height
      if { $need_width > $width || $need_height > $height } {
        return 0
      }
    }
  }
  return 1
}

# Cut the core into regions
# Each cut halves the chain by weight across the longer side, so neighbours on the chain stay
# neighbours on the die. The cut nearest the middle that leaves both halves room for their largest
# macros is taken, across the shorter side if the longer one has none.
proc bisect { chain x0 y0 x1 y1 } {
  global weights regions
  if { [llength $chain] == 1 } {
    dict set regions [lindex $chain 0] [list $x0 $y0 $x1 $y1]
    return
  }
  set total 0.0
  foreach unit $chain {
    set total [expr { $total + [dict get $weights $unit] }]
  }
  set across_x [expr { $x1 - $x0 >= $y1 - $y0 }]
  set best ""
  foreach vertical [list $across_x [expr { !$across_x }]] {
    set sum 0.0
    for { set split 1 } { $split < [llength $chain] } { incr split } {
      set sum [expr { $sum + [dict get $weights [lindex $chain [expr { $split - 1 }]]] }]
      set fraction [expr { $sum / $total }]
      set first [lrange $chain 0 [expr { $split - 1 }]]
      set second [lrange $chain $split end]
      if { $vertical } {
        set cut [expr { round($x0 + $fraction * ($x1 - $x0)) }]
        set ok [expr { [fits $first [expr { $cut - $x0 }] [expr { $y1 - $y0 }]] && \
          [fits $second [expr { $x1 - $cut }] [expr { $y1 - $y0 }]] }]
      } else {
        set cut [expr { round($y0 + $fraction * ($y1 - $y0)) }]
        set ok [expr { [fits $first [expr { $x1 - $x0 }] [expr { $cut - $y0 }]] && \
          [fits $second [expr { $x1 - $x0 }] [expr { $y1 - $cut }]] }]
      }
      set score [expr { abs($fraction - 0.5) + ($ok ? 0 : 10) + ($vertical == $across_x ? 0 : 0.25) }]
      if { $best eq "" || $score < [lindex $best 0] } {
        set best [list $score $split $vertical $cut]
      }
    }
  }
  lassign $best score split vertical cut
  set first [lrange $chain 0 [expr { $split - 1 }]]
  set second [lrange $chain $split end]
  if { $vertical } {
    bisect $first $x0 $y0 $cut $y1
    bisect $second $cut $y0 $x1 $y1
  } else {
    bisect $first $x0 $y0 $x1 $cut
    bisect $second $x0 $cut $x1 $y1
  }
}
set regions [dict create]
bisect $chain [$core xMin] [$core yMin] [$core xMax] [$core yMax]

# Snap a coordinate to the step
proc snap_up { value step } {
  return [expr { (($value + $step - 1) / $step) * $step }]
}
proc snap_down { value step } {
  return [expr { ($value / $step) * $step }]
}

# Stack macros in columns
# Each macro is turned so that its pins, on its left edge, face the region's logic. The count of
# macros that stick out is returned.
proc pack { list x0 y0 x1 y1 from_left spacing } {
  global gap_x gap_y site_width row_height
  set column_start [expr { $from_left ? $x0 + $gap_x / 2 : $x1 - $gap_x / 2 }]
  set column_width 0
  set y [expr { $y0 + $gap_y / 2 }]
  set spots [list]
  set outside 0
  foreach macro $list {
    lassign $macro width height name inst
    if { $column_width > 0 && $y + $height + $gap_y / 2 > $y1 } {
      if { $from_left } {
        set column_start [expr { $column_start + $column_width + $spacing }]
      } else {
        set column_start [expr { $column_start - $column_width - $spacing }]
      }
      set column_width 0
      set y [expr { $y0 + $gap_y / 2 }]
    }
    if { $from_left } {
      set x [snap_up $column_start $site_width]
    } else {
      set x [snap_down [expr { $column_start - $width }] $site_width]
    }
    set y_snapped [snap_up $y $row_height]
    lappend spots [list $inst $x $y_snapped [expr { $from_left ? "MY" : "R0" }]]
    if { $x < $x0 || $x + $width > $x1 || $y_snapped + $height > $y1 } {
      incr outside
    }
    set column_width [expr { max($column_width, $width) }]
    set y [expr { $y_snapped + $height + $gap_y }]
  }
  return [list $outside $spots]
}

# Place each unit's macros
# Columns start from the region side nearer the core edge. A routing channel is left between
# columns where the region is wide enough.
set placed 0
set outside 0
foreach unit $chain {
  lassign [dict get $regions $unit] x0 y0 x1 y1
  set region [format "%7.1f %7.1f %7.1f %7.1f" [expr { $x0 / double($dbu) }] \
    [expr { $y0 / double($dbu) }] [expr { $x1 / double($dbu) }] [expr { $y1 / double($dbu) }]]
  if { ![dict exists $macros $unit] } {
    puts [format "macro_place: %-40s region %s, no macros" $unit $region]
    continue
  }
  set from_left [expr { $x0 - [$core xMin] <= [$core xMax] - $x1 }]
  set list [list]
  foreach inst [dict get $macros $unit] {
    set master [$inst getMaster]
    lappend list [list [$master getWidth] [$master getHeight] [$inst getName] $inst]
  }
  set list [lsort -dictionary -index 2 $list]
  set list [lsort -integer -decreasing -index 0 $list]
  set best ""
  foreach spacing [list $channel $gap_x] {
    set result [pack $list $x0 $y0 $x1 $y1 $from_left $spacing]
    if { $best eq "" || [lindex $result 0] < [lindex $best 0] } {
      set best $result
    }
    if { [lindex $best 0] == 0 } {
      break
    }
  }
  foreach spot [lindex $best 1] {
    lassign $spot inst x y orient
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    incr placed
  }
  incr outside [lindex $best 0]
  puts [format "macro_place: %-40s region %s, %d macros from the %s, %d outside" $unit $region \
    [llength $list] [expr { $from_left ? "left" : "right" }] [lindex $best 0]]
}

# Check the macro placement
set boxes [list]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getType] eq "BLOCK" } {
    set box [$inst getBBox]
    if { [$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] || \
      [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax] } {
      error "macro_place: [$inst getName] is placed outside the core"
    }
    lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax] [$inst getName]]
  }
}
set boxes [lsort -integer -index 0 $boxes]
for { set index 0 } { $index < [llength $boxes] } { incr index } {
  lassign [lindex $boxes $index] ax0 ay0 ax1 ay1 a_name
  for { set other [expr { $index + 1 }] } { $other < [llength $boxes] } { incr other } {
    lassign [lindex $boxes $other] bx0 by0 bx1 by1 b_name
    if { $bx0 >= $ax1 } {
      break
    }
    if { $by0 < $ay1 && $ay0 < $by1 } {
      error "macro_place: $a_name overlaps $b_name"
    }
  }
}
puts "macro_place: $placed macros fixed in [dict size $macros] regions, $outside beyond their\
  region, in [expr { [clock seconds] - $start_time }] s"

# Pass the regions to pin placement
set ::bbp_port_regions [dict create]
foreach term [$block getBTerms] {
  set net [$term getNet]
  set votes [dict create]
  if { $net ne "NULL" } {
    foreach iterm [$net getITerms] {
      set id [[$iterm getInst] getId]
      if { [info exists label($id)] } {
        dict incr votes $label($id)
      }
    }
  }
  set unit ""
  dict for {candidate count} $votes {
    if { $unit eq "" || $count > $unit_count } {
      set unit $candidate
      set unit_count $count
    }
  }
  if { $unit eq "" } {
    dict set ::bbp_port_regions [$term getName] [list [$core xMin] [$core yMin] [$core xMax] \
      [$core yMax]]
  } else {
    dict set ::bbp_port_regions [$term getName] [dict get $regions $unit]
  }
}
array unset label
