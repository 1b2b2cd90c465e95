#!/usr/bin/env bash
# Gate-level runs of the small build's synthesized netlist
set -u
if [ $# -lt 1 ]; then
  echo "usage: dv/gate/run_gate.sh BUILD_DIR [CASE]" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(cd "$1" && pwd)
case_name=${2:-smoke_small}
out=$build/gate
mkdir -p "$out"
cd "$root"

# Take the netlist that make pnr synthesized
results=$build/pnr/results/asap7/bbp_small/base
netlist=""
for name in 1_synth.v 1_2_yosys.v; do
  if [ -s "$results/$name" ]; then
    netlist=$results/$name
    break
  fi
done
if [ -z "$netlist" ]; then
  echo "gate: FAIL no synthesized netlist in $results, run make pnr first"
  exit 1
fi
echo "gate: netlist $netlist"
stdcells=$FLOW_HOME/platforms/asap7/verilog/stdcell
rams=$(ls syn/lib/fake*.sv)
status=0

# Start the netlist from unknown values in Icarus and release each reset
echo "gate: building the reset check in Icarus, log in $out/reset_build.log"
if ! timeout 3600 iverilog -g2012 -o "$out/reset.vvp" -s bbp_gate_reset_tb \
    dv/gate/bbp_gate_reset_tb.v "$netlist" "$stdcells"/*RVT*.v "$stdcells/empty.v" $rams \
    >"$out/reset_build.log" 2>&1; then
  echo "gate: FAIL reset check did not build"
  tail -n 20 "$out/reset_build.log"
  status=1
else
  for order in together apart; do
    echo "gate: reset check, resets $order"
    timeout 3600 vvp -n "$out/reset.vvp" "+order=$order" >"$out/reset_$order.log" 2>&1
    grep '^gate-reset:' "$out/reset_$order.log" | head -n 20
    grep -q '^gate-reset: PASS' "$out/reset_$order.log" || status=1
  done
fi

# Map the cells to plain logic for Verilator
# Verilator does not take the kit's UDP cell models, so Yosys reads the cell functions from
# Liberty, flattens the netlist and writes it as logic under the name bbp_top_gate.
echo "gate: flattening the netlist for Verilator, log in $out/flatten.log"
libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_*.lib* | grep -v -e FAKE)
macro_libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib)
lib_args=""
for lib in $libs; do
  lib_args="$lib_args read_liberty -ignore_miss_func $lib;"
done
for lib in $macro_libs; do
  lib_args="$lib_args read_liberty -lib $lib;"
done
if ! TMPDIR=/tmp timeout 3600 yosys -q -l "$out/flatten.log" -p "$lib_args read_verilog $netlist;
    hierarchy -top bbp_top; flatten; rename bbp_top bbp_top_gate; opt_clean;
    write_verilog -noattr -selected $out/bbp_top_gate.v" >/dev/null 2>&1; then
  echo "gate: FAIL netlist could not be flattened"
  tail -n 5 "$out/flatten.log"
  exit 1
fi

# Run one top-level case on the netlist, with an RTL copy for the monitored links
sed 's/^module bbp_top$/module bbp_top_rtl/' rtl/top/bbp_top.sv >"$out/bbp_top_rtl.sv"
{
  grep '^-G' rtl/bbp_small.f
  sed "s|^rtl/top/bbp_top.sv|$out/bbp_top_rtl.sv|" rtl/bbp_files.f
  echo "dv/gate/bbp_gate_top.sv"
  echo "$out/bbp_top_gate.v"
  printf '%s\n' $rams
} >"$out/bbp_small.f"
echo "gate: case $case_name on the netlist"
BUILD_JOBS=${BUILD_JOBS:-2} bash dv/run_top.sh "$out/top" "$out/bbp_small.f" \
  "dv/tests/cases/$case_name.case" || status=1
grep -h '^gate:' "$out/top/top_small/logs/$case_name.log" 2>/dev/null | head -n 12
grep -q '^gate: netlist outputs equal' "$out/top/top_small/logs/$case_name.log" 2>/dev/null ||
  status=1

if [ $status -eq 0 ]; then
  echo "gate: PASS"
else
  echo "gate: FAILED"
fi
exit $status
