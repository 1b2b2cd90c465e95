# Small build pin placement

# Place pins by unit region
# The flow's own placement without pins is skipped, because one global placement of the flat small
# build takes over an hour.
if { ![info exists ::bbp_port_regions] } {
  error "pin_place: no unit regions, syn/macro_place.tcl must run first in this step"
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_x0 [$die xMin]
set die_y0 [$die yMin]
set die_x1 [$die xMax]
set die_y1 [$die yMax]
set horizontal_layer [expr { [info exists ::env(IO_PLACER_H)] ? $::env(IO_PLACER_H) : "M4" }]
set vertical_layer [expr { [info exists ::env(IO_PLACER_V)] ? $::env(IO_PLACER_V) : "M5" }]

# Pin pitch and corner clearance
set pitch [expr { round(1.0 * $dbu) }]
set corner [expr { round(10.0 * $dbu) }]

# Aim each pin at its region
set edges [dict create left {} right {} bottom {} top {}]
dict for {name region} $::bbp_port_regions {
  lassign $region x0 y0 x1 y1
  set distances [list [list left [expr { $x0 - $die_x0 }]] [list right [expr { $die_x1 - $x1 }]] \
    [list bottom [expr { $y0 - $die_y0 }]] [list top [expr { $die_y1 - $y1 }]]]
  set edge [lindex [lsort -integer -index 1 $distances] 0 0]
  if { $edge in {left right} } {
    set target [expr { ($y0 + $y1) / 2 }]
  } else {
    set target [expr { ($x0 + $x1) / 2 }]
  }
  dict lappend edges $edge [list $target $name]
}

# Spread the pins of each edge
# Pins that share a target are centred on it in name order, then the row is pushed apart to the
# pitch and back inside the edge.
set placed 0
dict for {edge pins} $edges {
  if { [llength $pins] == 0 } {
    continue
  }
  if { $edge in {left right} } {
    set low [expr { $die_y0 + $corner }]
    set high [expr { $die_y1 - $corner }]
  } else {
    set low [expr { $die_x0 + $corner }]
    set high [expr { $die_x1 - $corner }]
  }
  set step $pitch
  if { ([llength $pins] - 1) * $step > $high - $low } {
    set step [expr { ($high - $low) / ([llength $pins] - 1) }]
  }
  set pins [lsort -dictionary -index 1 $pins]
  set pins [lsort -integer -index 0 $pins]

  # Centre each group
  set positions [list]
  set index 0
  while { $index < [llength $pins] } {
    set target [lindex $pins $index 0]
    set end $index
    while { $end + 1 < [llength $pins] && [lindex $pins [expr { $end + 1 }] 0] == $target } {
      incr end
    }
    set start [expr { $target - ($end - $index) * $step / 2 }]
    for { set pin $index } { $pin <= $end } { incr pin } {
      lappend positions [expr { $start + ($pin - $index) * $step }]
    }
    set index [expr { $end + 1 }]
  }

  # Push the pins apart
  set previous [expr { $low - $step }]
  for { set index 0 } { $index < [llength $positions] } { incr index } {
    set position [expr { max([lindex $positions $index], $previous + $step) }]
    lset positions $index $position
    set previous $position
  }
  set next [expr { $high + $step }]
  for { set index [expr { [llength $positions] - 1 }] } { $index >= 0 } { incr index -1 } {
    set position [expr { min([lindex $positions $index], $next - $step) }]
    lset positions $index $position
    set next $position
  }

  # Place the pins
  foreach pin $pins position $positions {
    set name [lindex $pin 1]
    set along [expr { $position / double($dbu) }]
    switch $edge {
      left { set location [list [expr { $die_x0 / double($dbu) }] $along] }
      right { set location [list [expr { $die_x1 / double($dbu) }] $along] }
      bottom { set location [list $along [expr { $die_y0 / double($dbu) }]] }
      top { set location [list $along [expr { $die_y1 / double($dbu) }]] }
    }
    if { $edge in {left right} } {
      place_pin -pin_name $name -layer $horizontal_layer -location $location \
        -pin_size {0.2 0.048} -force_to_die_boundary
    } else {
      place_pin -pin_name $name -layer $vertical_layer -location $location \
        -pin_size {0.048 0.2} -force_to_die_boundary
    }
    incr placed
  }
  puts "pin_place: [llength $pins] pins on the $edge edge,\
    [format %.2f [expr { $step / double($dbu) }]] um apart at least"
}
puts "pin_place: $placed pins placed next to their units"
