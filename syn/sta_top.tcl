# Large build setup timing

set out $::env(STA_OUT)

# Load cells and netlists
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
set units [dict create]
set pairs [list]
set file [open $out/boundaries.txt]
foreach line [split [read $file] "\n"] {
  switch [lindex $line 0] {
    unit { dict set units [lindex $line 1] [lrange $line 2 end] }
    pair { lappend pairs [lrange $line 1 2] }
  }
}
close $file
foreach unit [dict keys $units] {
  read_verilog $out/$unit/netlist.v
}
read_verilog $out/top.v
link_design bbp_top
read_sdc $::env(SDC_FILE)

# Leave out the reset trees
# Each reset is one unbuffered net before placement. The flow buffers and times the resets after
# placement.
set_false_path -from [get_ports {rst_n rst_sample_n}]
set_false_path -from [get_cells {u_core_rst_sync/* u_sample_rst_sync/*}]

# Report a set's worst path
proc report_worst { label args } {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if { [llength $paths] == 0 } {
    puts [format "%-40s no paths" $label]
    return
  }
  set path [lindex $paths 0]
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
      incr depth
    }
  }
  puts [format "%-40s %9.1f ps depth %2d %s -> %s" $label [get_property $path slack] $depth \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Time every clock
puts "sta: worst setup slack per clock"
foreach clock {clk clk_sample} {
  set registers [all_registers -clock $clock -data_pins]
  report_worst "clock $clock" -to $registers
}
report_worst "all paths"
report_tns -digits 1
set failing [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0]
puts "sta: [llength $failing] failing endpoints"

# Time the clock crossing
# Every path between the clocks is bounded by syn/constraints.sdc, so both directions must show one.
puts "sta: worst setup slack across the clock crossing"
foreach {from to} {clk_sample clk clk clk_sample} {
  if { [llength [find_timing_paths -path_delay max -from [get_clocks $from] \
      -to [get_clocks $to]]] == 0 } {
    puts "crossing $from -> $to no paths"
    exit 1
  }
  report_worst "crossing $from -> $to" -from [get_clocks $from] -to [get_clocks $to]
}

# Time every port group
puts "sta: worst setup slack per port group"
foreach group {s_axil m_axi rf irq pps_out time_mark_in} {
  set inputs [get_ports -quiet ${group}* -filter "direction == input"]
  set outputs [get_ports -quiet ${group}* -filter "direction == output"]
  if { [llength $inputs] > 0 } {
    report_worst "ports $group in" -from $inputs
  }
  if { [llength $outputs] > 0 } {
    report_worst "ports $group out" -to $outputs
  }
}

# Time the unit boundaries
# Register pins are sorted by the unit named first in their path.
puts "sta: worst setup slack per unit boundary"
set unit_of [dict create]
dict for {unit instances} $units {
  foreach instance $instances {
    dict set unit_of $instance $unit
  }
}
set clock_pins [dict create]
set data_pins [dict create]
foreach {kind pins} [list clock_pins [all_registers -clock_pins] data_pins [all_registers -data_pins]] {
  foreach pin $pins {
    set instance [lindex [split [get_full_name $pin] /] 0]
    if { [dict exists $unit_of $instance] } {
      dict lappend $kind [dict get $unit_of $instance] $pin
    }
  }
}
foreach pair $pairs {
  lassign $pair from to
  if { $from eq "bbp_rst_sync" || ![dict exists $clock_pins $from] ||
       ![dict exists $data_pins $to] } {
    continue
  }
  report_worst "boundary $from -> $to" -from [dict get $clock_pins $from] \
    -to [dict get $data_pins $to]
}

# Keep the worst paths
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $out/paths.txt
puts "sta: done"
