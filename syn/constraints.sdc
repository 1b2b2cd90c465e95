# Bobr-BBP timing constraints

set core_period 2715

# Time the sample clock at the fastest rate that the band FIFOs serve, one sample every 8 core
# cycles, rather than at the nominal 40.92 MHz.
set sample_period [expr { 8 * $core_period }]

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

# Bound the clock crossing
# Every path between the clocks is held to one core period without clock latency. Data crosses
# only in the front end, through the band FIFOs, their reset synchronizers and the restart sample
# number. A Gray pointer is read at most one step off only while its bits reach their first
# synchronizer flops within one core period of each other, and a FIFO word is popped about two
# core periods after it is written, so the array read keeps a core period of margin. Hold across
# the crossing is meaningless and is not checked. Asynchronous clock groups must not be declared
# here, because they would override these bounds.
set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to [get_clocks clk_sample]
set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk_sample] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks clk_sample]
set_false_path -hold -from [get_clocks clk_sample] -to [get_clocks clk]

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

# Core ports
set_input_delay -clock clk -max [expr { 0.4 * $core_period }] $core_inputs
set_input_delay -clock clk -min [expr { 0.05 * $core_period }] $core_inputs
set_output_delay -clock clk -max [expr { 0.4 * $core_period }] [all_outputs]
set_output_delay -clock clk -min 0.0 [all_outputs]

# Sample ports
set_input_delay -clock clk_sample -max [expr { 0.4 * $sample_period }] $sample_inputs
set_input_delay -clock clk_sample -min [expr { 0.05 * $sample_period }] $sample_inputs

# Load and drive every port
set_load 3.898 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]

# The time mark is asynchronous and enters through a synchronizer, so its delay above only
# keeps the port constrained.
set_false_path -from [get_ports time_mark_in]
