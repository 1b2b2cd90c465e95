# Unit timing constraints

set core_period 2715
set sample_period 24438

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

  # The clocks have no phase relation. Data crosses only through the band FIFOs and the reset
  # synchronizers, whose gray pointers and two-flop stages make the crossing safe by design.
  set_clock_groups -asynchronous -group {clk clk_port} -group {clk_sample}
}

# Split the inputs by clock
set core_inputs [list]
set sample_inputs [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if { $name eq "clk" || $name eq "clk_sample" } {
    continue
  }
  if { [string match "rf_*" $name] || $name eq "rst_sample_n" } {
    lappend sample_inputs $port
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

# The time mark is asynchronous and enters through a synchronizer, so its delay above only
# keeps the port constrained.
set time_mark_ports [get_ports -quiet time_mark_in]
if { [llength $time_mark_ports] > 0 } {
  set_false_path -from $time_mark_ports
}
