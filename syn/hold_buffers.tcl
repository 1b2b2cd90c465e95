# Hold buffer cap

# Scale the cap with the outputs
# The port budget's hold check with the 40 ps margin costs about 8 buffers an output at the fast
# corner in a unit whose own clock tree is shorter than the port clock's 150 ps (the acquisition
# registers took 1,415 for 177 outputs). The resizer stops with RSZ-0060 once its buffers reach
# 20 % of the instance count, which such a unit with little logic passes, so the cap is raised to
# 12 buffers an output where that is higher. The margin and every check stay as they are.
set block [ord::get_db_block]
set outputs 0
foreach term [$block getBTerms] {
  if { [$term getIoType] eq "OUTPUT" } {
    incr outputs
  }
}
set instances [llength [$block getInsts]]
set ::hold_buffer_percent [expr { min(100, max(20, int(ceil(1200.0 * $outputs / $instances)))) }]
puts "hold_buffers: $outputs outputs, $instances instances, hold buffers capped at\
  $::hold_buffer_percent %"

# Pass the cap to the flow's repair
if { [info procs flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper flow_repair_timing_helper
}
proc repair_timing_helper { args } {
  flow_repair_timing_helper -max_buffer_percent $::hold_buffer_percent {*}$args
}
