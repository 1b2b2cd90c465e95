# Bobr-BBP timing constraints

set core_period 2715
set sample_period 24438

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

# The two clocks have no phase relation. Data crosses only through the band FIFOs and the reset
# synchronizers, whose gray pointers and two-flop stages make the crossing safe by design.
set_clock_groups -asynchronous -group {clk} -group {clk_sample}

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

# The time mark is asynchronous and enters through a synchronizer, so its delay above only
# keeps the port constrained.
set_false_path -from [get_ports time_mark_in]
