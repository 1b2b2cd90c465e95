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

# Write the cells as plain logic for Verilator
# Verilator does not take the kit's UDP cell models, so Yosys writes each cell from its Liberty
# function. The cells are kept as modules, because inlining 600,000 of them takes Verilator far
# more memory than the machine has.
echo "gate: writing cell models for Verilator, log in $out/cells.log"
read_libs=""
for lib in $(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_*.lib* | grep -v FAKE); do
  read_libs="$read_libs read_liberty -ignore_miss_func $lib;"
done
if ! TMPDIR=/tmp yosys -q -l "$out/cells.log" -p "$read_libs write_verilog -noattr $out/cells.v" \
    >/dev/null 2>&1; then
  echo "gate: FAIL cell models could not be written"
  exit 1
fi
sed -i 's|^\(module .*);\)$|\1 /*verilator no_inline_module*/|' "$out/cells.v"
sed 's/^module bbp_top(/module bbp_top_gate(/' "$netlist" >"$out/bbp_top_gate.v"

# Run one top-level case on the netlist, with an RTL copy for the monitored links
sed 's/^module bbp_top$/module bbp_top_rtl/' rtl/top/bbp_top.sv >"$out/bbp_top_rtl.sv"
{
  grep '^-G' rtl/bbp_small.f
  sed "s|^rtl/top/bbp_top.sv|$out/bbp_top_rtl.sv|" rtl/bbp_files.f
  echo "dv/gate/bbp_gate_top.sv"
  echo "$out/bbp_top_gate.v"
  echo "$out/cells.v"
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
