# Canonicalization hook of the layout flow

# Map constant tables to mux trees
# The acquisition ROMs elaborate to selector cells with up to 2,049 entries of 32 bits. Yosys's
# check pass spends minutes on each such cell, and the unit has one per FFT stage, so the whole
# unit never left the coarse steps. As mux trees the tables pass check in about two seconds.
set wide_tables [tee -q -s result.string select -list t:\$bmux r:S_WIDTH>=8 %i]
puts "canonicalize: [llength $wide_tables] wide selectors mapped to mux trees"
if { [llength $wide_tables] > 0 } {
  bmuxmap t:\$bmux r:S_WIDTH>=8 %i
  opt_expr
  opt_clean
}
