# Timing after global placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_3_place_gp.odb 2_floorplan.sdc
set out $::env(BBP_REPORT_DIR)

# Estimate wires from the placement
estimate_parasitics -placement

# Group paths by kind
set core_registers [all_registers -clock clk]
set sample_registers [all_registers -clock clk_sample]
group_path -name core_reg2reg -from $core_registers -to $core_registers
group_path -name sample_reg2reg -from $sample_registers -to $sample_registers
group_path -name in2reg -from [all_inputs] -to [concat $core_registers $sample_registers]
group_path -name reg2out -from [concat $core_registers $sample_registers] -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]
set groups {core_reg2reg sample_reg2reg in2reg reg2out in2out clk clk_sample}

# List the worst paths
proc report_worst_paths { count args } {
  set seen [dict create]
  foreach path_end [find_timing_paths -path_delay max -group_path_count [expr { 200 * $count }] \
    -endpoint_path_count 1 -sort_by_slack {*}$args] {
    set slack [get_property $path_end slack]
    set start_pin [get_property $path_end startpoint]
    set start [get_full_name $start_pin]
    set end [get_full_name [get_property $path_end endpoint]]
    set key [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
    if { [dict exists $seen $key] || [dict size $seen] >= $count } {
      continue
    }
    dict set seen $key 1

    # Count the cells on a path
    set depth [expr { [get_property $start_pin is_port] ? 0 : -1 }]
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      set is_port [get_property $pin is_port]
      if { !$is_port && [get_property $pin direction] eq "output" } {
        incr depth
      }
    }
    puts [format "path %8.1f ps depth %2d %s -> %s" $slack $depth $start $end]
  }
}

# Report slack per clock and group
proc report_slacks { view } {
  global groups
  puts "place: worst setup slack per clock $view"
  foreach clock {clk clk_sample} {
    set paths [find_timing_paths -path_delay max -to [get_clocks $clock] -group_path_count 1 \
      -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts [format "clock %-15s no paths" $clock]
    } else {
      puts [format "clock %-15s %8.1f ps" $clock [get_property [lindex $paths 0] slack]]
    }
  }
  puts "place: worst setup slack per path group $view"
  foreach group $groups {
    set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts [format "group %-15s no paths" $group]
    } else {
      puts [format "group %-15s %8.1f ps" $group [get_property [lindex $paths 0] slack]]
    }
  }
  report_worst_slack -max -digits 1
  report_tns -digits 1
  puts "place: max slew violations [sta::max_slew_violation_count],\
    max capacitance violations [sta::max_capacitance_violation_count]"

  # List failing register paths
  foreach group {core_reg2reg sample_reg2reg} {
    set failing [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    puts "place: $group has [llength $failing] failing endpoints $view"
    report_worst_paths 40 -path_group $group -slack_max 0
  }
  puts "place: 10 worst register to register paths $view"
  report_worst_paths 10 -path_group core_reg2reg
  puts "place: worst paths of the other groups $view"
  foreach group {sample_reg2reg in2reg reg2out in2out clk clk_sample} {
    puts "place: group $group"
    report_worst_paths 5 -path_group $group
  }
}

# Time the placement
report_slacks "as placed"
report_checks -path_delay max -path_group core_reg2reg -group_path_count 40 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $out/paths_reg2reg.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $out/paths_groups.txt
report_design_area

# Time again after buffering
# Resets and wide enables reach thousands of pins and stay unbuffered until the flow's resize step.
# Its repair_design is run here on the loaded design, which is not written back.
puts "place: running the resize step's repair_design in memory"
set_dont_use $::env(DONT_USE_CELLS)
repair_design_helper
estimate_parasitics -placement
report_slacks "after repair_design"
report_checks -path_delay max -path_group core_reg2reg -group_path_count 40 \
  -endpoint_path_count 1 -fields {fanout} -digits 1 > $out/paths_reg2reg_repaired.txt
report_design_area
