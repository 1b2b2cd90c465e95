`verilator_config

// Count top-level lines only
// The unit testbenches measure every other RTL file, and counting it again slows every top-level
// case.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/acq/*"
coverage_off -file "*rtl/code/*"
coverage_off -file "*rtl/fe/*"
coverage_off -file "*rtl/host/*"
coverage_off -file "*rtl/lib/*"
coverage_off -file "*rtl/lock/*"
coverage_off -file "*rtl/loop/*"
coverage_off -file "*rtl/meas/*"
coverage_off -file "*rtl/pkg/*"
coverage_off -file "*rtl/ring/*"
coverage_off -file "*rtl/sched/*"
coverage_off -file "*rtl/slice/*"
