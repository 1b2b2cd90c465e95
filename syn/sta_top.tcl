# Large build setup timing

set out $::env(STA_OUT)

# Load cells and netlists
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $lef_dir/fake*.lef] {
  read_lef $lef
}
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
puts "sta: [llength [get_cells -hierarchical *]] instances linked"

# Leave out the reset trees
# Each reset is one net from its synchronizer to every register of the build, which the flow
# builds into a tree and times after placement. Buffered before placement it would be judged
# without the tree's real shape, so the resets are not timed here.
set_false_path -from [get_ports {rst_n rst_sample_n}]
set_false_path -from [get_cells {u_core_rst_sync/* u_sample_rst_sync/*}]

# Write each result to the report
set report [open $out/timing.txt w]
proc result { line } {
  puts $line
  puts $::report $line
  flush $::report
}

# Report a set's worst path
proc report_worst { label args } {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if { [llength $paths] == 0 } {
    result [format "%-44s no paths" $label]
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
  result [format "%-44s %9.1f ps depth %2d %s -> %s" $label [get_property $path slack] $depth \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Report the netlist as synthesized
puts "sta: worst setup slack as synthesized"
report_worst "synthesized, all paths"

# Buffer high-fanout nets
# Yosys leaves register outputs with thousands of loads unbuffered, as in syn/sta.tcl, which
# buffers each unit the same way before judging it.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement -buffer_gain 4.0

# Time every clock
puts "sta: worst setup slack per clock after buffering"
foreach clock {clk clk_sample} {
  report_worst "clock $clock" -to [all_registers -clock $clock -data_pins]
}
report_worst "all paths"
set failing 0
set negative 0.0
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0] {
  set slack [get_property $path slack]
  if { $slack < 0 } {
    incr failing
    set negative [expr { $negative + $slack }]
  }
}
result [format "failing endpoints %d" $failing]
result [format "tns %.1f" $negative]

# Time the clock crossing
# Every path between the clocks is bounded by syn/constraints.sdc, so both directions must show one.
puts "sta: worst setup slack across the clock crossing"
foreach {from to} {clk_sample clk clk clk_sample} {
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

# Sort register pins by unit
# A pin belongs to the deepest unit instance on its path, so a split unit keeps only the registers
# of its own logic.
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
    set levels [split [string map {\\ ""} [get_full_name $pin]] /]
    for { set last [expr { [llength $levels] - 3 }] } { $last >= 0 } { incr last -1 } {
      set instance [join [lrange $levels 0 $last] /]
      if { [dict exists $unit_of $instance] } {
        dict lappend $kind [dict get $unit_of $instance] $pin
        break
      }
    }
  }
}

# Time the unit boundaries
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
result "done"
close $report
puts "sta: done"
