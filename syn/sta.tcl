# Slow-corner setup check

set out $::env(STA_OUT)
set name $::env(SYNTH_NAME)
set period $::env(SYNTH_PERIOD)

# Load cells and netlist
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $lef_dir/fake*.lef] {
  read_lef $lef
}
foreach lib [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $name

# Define the clocks
create_clock -name clk -period $period [get_ports clk]
set sample_ports [get_ports -quiet clk_sample]
if { [llength $sample_ports] > 0 } {
  create_clock -name clk_sample -period $::env(SAMPLE_PERIOD) $sample_ports

  # Bound the clock crossing
  # Every path between the clocks is held to one core period, as syn/unit.sdc explains. Clock
  # groups would override the bounds.
  set_max_delay -ignore_clock_latency $period -from [get_clocks clk] -to [get_clocks clk_sample]
  set_max_delay -ignore_clock_latency $period -from [get_clocks clk_sample] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks clk_sample]
  set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk]
}

# Budget the unit ports
# Inputs arrive 30 % of the period after the edge and outputs are due 30 % before the next one, so
# a feedthrough keeps 40 %. Resets are left out until the flow buffers them, and the time mark
# enters through a synchronizer.
set data_inputs [list]
foreach port [all_inputs] {
  set port_name [get_name $port]
  if { ![string match clk* $port_name] && ![string match rst* $port_name] &&
       ![string match rf_* $port_name] } {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk [expr { 0.3 * $period }] $data_inputs
set_output_delay -clock clk [expr { 0.3 * $period }] [all_outputs]
set rf_ports [get_ports -quiet rf_*]
if { [llength $rf_ports] > 0 } {
  set_input_delay -clock clk_sample [expr { 0.4 * $::env(SAMPLE_PERIOD) }] $rf_ports
}
set_false_path -from [get_ports -quiet rst*]
set_false_path -from [get_ports -quiet time_mark_in]
set_load 3.898 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]

# List the worst paths
proc report_worst_paths { count args } {
  set seen [dict create]
  foreach path_end [find_timing_paths -path_delay max -group_path_count [expr { 200 * $count }] \
    -endpoint_path_count 1 -sort_by_slack {*}$args] {
    set slack [get_property $path_end slack]
    set start_pin [get_property $path_end startpoint]
    set start [get_full_name $start_pin]
    set end [get_full_name [get_property $path_end endpoint]]

    # One path per bus pair
    set key [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
    if { [dict exists $seen $key] || [dict size $seen] >= $count } {
      continue
    }
    dict set seen $key 1

    set depth [expr { [get_property $start_pin is_port] ? 0 : -1 }]
    set fanout 0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set is_port [get_property $pin is_port]
      if { $is_port == ([get_property $pin direction] eq "input") } {
        set loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
          -filter "direction == input"]]
        set fanout [expr { max($fanout, $loads) }]
        if { !$is_port } {
          incr depth
        }
      }
    }
    puts [format "path %8.1f ps depth %2d fanout %5d %s -> %s" $slack $depth $fanout $start $end]
  }
}

# Report the netlist as synthesized
puts "sta: as synthesized"
puts [format "synthesized slack %.1f" [sta::worst_slack -max]]

# Buffer high-fanout nets
# Yosys leaves register outputs with thousands of loads unbuffered, which costs nanoseconds that
# the layout flow recovers.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement -buffer_gain 4.0
puts "sta: worst setup slack after buffering"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "sta: worst register to register paths"
set reg_paths [find_timing_paths -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins]]
if { [llength $reg_paths] > 0 } {
  puts [format "register slack %.1f" [get_property [lindex $reg_paths 0] slack]]
}
report_worst_paths 10 -from [all_registers -clock_pins] -to [all_registers -data_pins]
puts "sta: worst paths including ports"
report_worst_paths 10

# Report the clock crossing
# A unit with the sample clock must show bounded paths in both directions, or the check fails.
if { [llength $sample_ports] > 0 } {
  puts "sta: clock crossing bounded to $period ps"
  foreach {from to} {clk_sample clk clk clk_sample} {
    set paths [find_timing_paths -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts "crossing $from -> $to no paths"
      exit 1
    }
    set path [lindex $paths 0]
    puts [format "crossing %s -> %s slack %.1f ps %s -> %s" $from $to \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_worst_paths 10 -from [get_clocks $from] -to [get_clocks $to]
    report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1 -fields {fanout} -digits 1
  }
}
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $out/paths.txt
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 20 -endpoint_path_count 1 -fields {fanout} -digits 1 > $out/paths_reg.txt
