# Unit timing constraints

set core_period 2715

# Time the sample clock at the fastest rate that the band FIFOs serve, one sample every 8 core
# cycles, rather than at the nominal 40.92 MHz.
set sample_period [expr { 8 * $core_period }]

# Clocks
create_clock -name clk -period $core_period [get_ports clk]

# Time the core ports against a virtual copy of the core clock with 150 ps of source latency.
# At the top both ends of a port sit at the leaves of one tree, and 150 ps is about the insertion
# delay of a unit's own tree in these runs. Against the ideal edge, every input hold check would
# carry the whole tree and the flow would run out of hold buffers.
create_clock -name clk_port -period $core_period
set_clock_latency -source 150 [get_clocks clk_port]

set sample_clock_ports [get_ports -quiet clk_sample]
if { [llength $sample_clock_ports] > 0 } {
  create_clock -name clk_sample -period $sample_period $sample_clock_ports

  # Bound the clock crossing
  # Every path between the clocks is held to one core period without clock latency. Data crosses
  # only in the front end, through the band FIFOs, their reset synchronizers and the restart
  # sample number. A Gray pointer is read at most one step off only while its bits reach their
  # first synchronizer flops within one core period of each other, and a FIFO word is popped
  # about two core periods after it is written, so the array read keeps a core period of margin.
  # Hold across the crossing is meaningless and is not checked. Asynchronous clock groups must
  # not be declared here, because they would override these bounds.
  set core_clocks [get_clocks {clk clk_port}]
  set_max_delay -ignore_clock_latency $core_period -from $core_clocks -to [get_clocks clk_sample]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk_sample] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks clk_sample]
  set_false_path -hold -from [get_clocks clk_sample] -to $core_clocks
}

# Split the inputs by clock
set core_inputs [list]
set sample_inputs [list]
set sample_reset [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { $name eq "clk" || $name eq "clk_sample" } {
    continue
  }
  if { [string match "rf_*" $name] } {
    lappend sample_inputs $port
  } elseif { $name eq "rst_sample_n" } {
    set sample_reset $port
  } else {
    lappend core_inputs $port
  }
}

# Budget the ports between units
# A path between two units gets 30 % of the period in the driving unit and 65 % in the
# receiving one, and the remaining 5 % covers the wire between their edges. The driving side
# gets less because the units register their outputs next to the source. On the fast corner the
# driver holds its output for 2 % of the period after the edge, and the receiver counts on
# exactly that. A path from an input straight to an output has no share of its own and fails.
set_input_delay -clock clk_port -max [expr { 0.35 * $core_period }] $core_inputs
set_input_delay -clock clk_port -min [expr { 0.02 * $core_period }] $core_inputs
set_output_delay -clock clk_port -max [expr { 0.70 * $core_period }] [all_outputs]
set_output_delay -clock clk_port -min [expr { -0.02 * $core_period }] [all_outputs]

# Budget the RF interface as the top does
if { [llength $sample_inputs] > 0 } {
  set_input_delay -clock clk_sample -max [expr { 0.4 * $sample_period }] $sample_inputs
  set_input_delay -clock clk_sample -min [expr { 0.05 * $sample_period }] $sample_inputs
}

# Budget the sample reset as a unit input
# At the top it comes from a register of the sample reset synchronizer, not from the RF chip, and
# it crosses into the core clock inside the band FIFOs, where the RF budget would exceed the
# crossing bound.
if { [llength $sample_reset] > 0 } {
  set_input_delay -clock clk_sample -max [expr { 0.35 * $core_period }] $sample_reset
  set_input_delay -clock clk_sample -min [expr { 0.02 * $core_period }] $sample_reset
}

# Load and drive every port
set_load 3.898 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]

# The time mark is asynchronous and enters through a synchronizer, so its delay above only
# keeps the port constrained.
set time_mark_ports [get_ports -quiet time_mark_in]
if { [llength $time_mark_ports] > 0 } {
  set_false_path -from $time_mark_ports
}
