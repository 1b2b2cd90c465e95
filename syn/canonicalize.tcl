# Layout canonicalization hook

# Elaborate flat with slang
# The slices, the acquisition unit, the loop's record writer and the measurement unit each drive
# their own element of a shared interface array through a port that spans the whole array. Yosys
# sees several drivers on every element, flattening resolves them to x and kept hierarchy fails the
# final check, so the design is elaborated flat by slang instead.
design -reset
source $::env(SCRIPTS_DIR)/synth_stdcells.tcl
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top $::env(DESIGN_NAME)]
lappend slang_args {*}$::env(VERILOG_FILES)
dict for {key value} $::env(VERILOG_TOP_PARAMS) {
  lappend slang_args -G "$key=$value"
}
foreach cell [get_liberty_cell_names] {
  lappend slang_args --blackboxed-module $cell
}
read_slang {*}$slang_args
setattr -unset init
hierarchy -check -top $::env(DESIGN_NAME)

# Map constant tables to mux trees
# The acquisition ROMs elaborate to selector cells of up to 2,049 entries, one per FFT stage, and
# the check pass spends minutes on each. As mux trees they pass check in about two seconds.
set wide_tables [tee -q -s result.string select -list t:\$bmux r:S_WIDTH>=8 %i]
puts "canonicalize: [llength $wide_tables] wide selectors mapped to mux trees"
if { [llength $wide_tables] > 0 } {
  bmuxmap t:\$bmux r:S_WIDTH>=8 %i
  opt_expr
  opt_clean
}
