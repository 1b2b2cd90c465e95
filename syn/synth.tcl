# ASAP7 synthesis

yosys -import

set out $::env(SYNTH_OUT)
set unit $::env(SYNTH_MODULE)
set name $::env(SYNTH_NAME)
set period $::env(SYNTH_PERIOD)
set libs $::env(SYNTH_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read cells as black boxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs {*}$macro_libs

# Elaborate the whole top
# A unit is cut from the flat top so that it keeps its large-build parameters. Several units drive
# their own element of a shared interface array, and flattening kept hierarchy turns those elements
# into x. A hierarchical run reads the design that syn/elab_units.py elaborated once.
if { [info exists ::env(SYNTH_RTLIL)] } {
  read_rtlil $::env(SYNTH_RTLIL)
} else {
  set slang_args [list -D SYNTHESIS --ignore-assertions --top bbp_top -f $::env(SYNTH_FILE_LIST)]
  if { $unit ne "bbp_top" } {
    lappend slang_args --keep-hierarchy
  }
  foreach lib $macro_libs {
    lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
  }
  read_slang {*}$slang_args
}
setattr -unset init

# Keep only the requested unit
puts "synth: top module $unit"
hierarchy -check -top $unit

# Keep a split unit's children as black boxes
# Each child takes the name of its definition, which its own netlist carries, and identical
# instances share one box.
if { [info exists ::env(SYNTH_CHILDREN)] && $::env(SYNTH_CHILDREN) ne "" } {
  set boxes [list]
  foreach child $::env(SYNTH_CHILDREN) {
    set definition [lindex [split $child "\$"] 0]
    chtype -map $child $definition
    if { $definition ni $boxes } {
      yosys rename $child $definition
      blackbox $definition
      lappend boxes $definition
    }
  }
  hierarchy -check -top $unit
  puts "synth: children kept as black boxes: $boxes"
}
if { $unit ne $name } {
  yosys rename -top $name
}

# Run synth without its check pass
# The check pass did not finish in ten minutes on the acquisition FFT, so the mapped netlist is
# checked at the end instead.
hierarchy -check -top $name
yosys proc

# Map constant tables to mux trees
# The acquisition ROMs elaborate to selector cells of up to 2,049 entries, on which the coarse
# passes spend minutes each.
bmuxmap t:\$bmux r:S_WIDTH>=8 %i
opt_expr
opt_clean
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
alumacc
share
opt
memory -nomap
opt_clean

# Map generic logic
set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
synth -top $name -run fine:check -noabc -extra-map $extra_map
yosys rename -wire
chformal -remove
delete t:\$print
opt -purge

# Map to the cell library
set lib_args [list]
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# Report and write the netlist
set macro_lib_args [list]
foreach lib $macro_libs {
  lappend macro_lib_args -liberty $lib
}
tee -o $out/stat.txt stat {*}$lib_args {*}$macro_lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/netlist.v
