# Routed unit sign-off report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set block [ord::get_db_block]

# Count cells, macros and nets
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] eq "BLOCK" } {
    incr macros
  } elseif { ![$master isFiller] && ![string match TAPCELL* [$master getName]] } {
    incr cells
  }
}
set nets 0
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts "layout: cells $cells"
puts "layout: macros $macros"
puts "layout: nets routed $routed of $nets"
report_design_area

# List the worst paths
proc report_worst_paths { count args } {
  foreach path_end [find_timing_paths -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack {*}$args] {
    set start_pin [get_property $path_end startpoint]
    set depth [expr { [get_property $start_pin is_port] ? 0 : -1 }]
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if { ![get_property $pin is_port] && [get_property $pin direction] eq "output" } {
        incr depth
      }
    }
    puts [format "layout: path %8.1f ps depth %2d %s -> %s" [get_property $path_end slack] \
      $depth [get_full_name $start_pin] [get_full_name [get_property $path_end endpoint]]]
  }
}

# Report slack per corner and clock
foreach corner_name $::env(CORNERS) {
  foreach check {setup hold} delay {max min} {
    foreach clock [all_clocks] {
      set clock_name [get_name $clock]
      set paths [find_timing_paths -path_delay $delay -corner $corner_name -to $clock \
        -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        puts "layout: $check $corner_name $clock_name none"
        continue
      }
      set slack [get_property [lindex $paths 0] slack]
      puts [format "layout: %s %s %s %.1f" $check $corner_name $clock_name $slack]
      if { $slack < 0 } {
        report_worst_paths 10 -path_delay $delay -corner $corner_name -to $clock -slack_max 0
      }
    }
  }
}

# Report the clock crossing
# Every path between the clocks is bounded by syn/unit.sdc, so a unit with the sample clock must
# show both directions at every corner.
if { [llength [get_clocks -quiet clk_sample]] == 0 } {
  puts "layout: crossing none"
} else {
  set core_clocks [get_clocks {clk clk_port}]
  foreach corner_name $::env(CORNERS) {
    foreach direction {sample_to_core core_to_sample} {
      if { $direction eq "sample_to_core" } {
        set from [get_clocks clk_sample]
        set to $core_clocks
      } else {
        set from $core_clocks
        set to [get_clocks clk_sample]
      }
      set paths [find_timing_paths -path_delay max -corner $corner_name -from $from -to $to \
        -group_path_count 1 -sort_by_slack]
      if { [llength $paths] == 0 } {
        puts "layout: crossing $corner_name $direction none"
        continue
      }
      puts [format "layout: crossing %s %s %.1f" $corner_name $direction \
        [get_property [lindex $paths 0] slack]]
      report_worst_paths 10 -path_delay max -corner $corner_name -from $from -to $to
      report_checks -path_delay max -corner $corner_name -from $from -to $to -digits 1
    }
  }
}
