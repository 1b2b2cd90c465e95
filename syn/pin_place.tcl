# Pin placement before global placement

# Spread the pins evenly over the left and right edges, in name order so every bus stays
# together, before global placement. The flow then skips its placement without pins, because one
# global placement of the flat small build takes about 25 minutes on three threads. The top and
# bottom edges are lined with macros.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set layer [expr { [info exists ::env(IO_PLACER_H)] ? $::env(IO_PLACER_H) : "M4" }]
set names [list]
foreach term [$block getBTerms] {
  lappend names [$term getName]
}
set names [lsort -dictionary $names]
set per_side [expr { ([llength $names] + 1) / 2 }]
set height [expr { ([$die yMax] - [$die yMin]) / double($dbu) }]
set pitch [expr { $height / ($per_side + 1) }]
set index 0
foreach name $names {
  set side [expr { $index < $per_side ? "left" : "right" }]
  set slot [expr { $index % $per_side + 1 }]
  set x [expr { $side eq "left" ? [$die xMin] / double($dbu) : [$die xMax] / double($dbu) }]
  set y [expr { [$die yMin] / double($dbu) + $slot * $pitch }]
  place_pin -pin_name $name -layer $layer -location [list $x $y] -pin_size {0.2 0.048} \
    -force_to_die_boundary
  incr index
}
puts "pin_place: [llength $names] pins placed on the left and right edges,\
  [format %.1f $pitch] um apart"
