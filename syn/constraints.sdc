# Bobr-BBP timing constraints

set core_period 2715
set sample_period 24438

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name clk_sample -period $sample_period [get_ports clk_sample]

# The sample clock only meets the core through the band FIFOs and the reset synchronizer.
set_clock_groups -asynchronous -group {clk} -group {clk_sample}

# Core ports
set core_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "clk_sample" && ![string match "rf_*" $name] \
      && $name ne "rst_sample_n" && $name ne "time_mark_in"} {
    lappend core_inputs $port
  }
}
set_input_delay -clock clk -max [expr {0.4 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {0.4 * $core_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.0}] [all_outputs]

# Sample ports
set sample_inputs [get_ports {rf_i* rf_q* rst_sample_n}]
set_input_delay -clock clk_sample -max [expr {0.4 * $sample_period}] $sample_inputs
set_input_delay -clock clk_sample -min [expr {0.05 * $sample_period}] $sample_inputs

# The time mark is asynchronous and enters through a synchronizer wrapper.
set_false_path -from [get_ports time_mark_in]
