#!/usr/bin/env bash
# Small build gate-level runs
set -u
if [ $# -lt 1 ]; then
  echo "usage: dv/gate/run_gate.sh BUILD_DIR [CASE]" >&2
  echo "  NETLIST=FILE takes another netlist than the small build's own synthesis" >&2
  echo "  GATE_STEPS='reset case' picks the runs" >&2
  exit 2
fi
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)
case_file=${2:-$root/dv/gate/gate_l1ca.case}
case "$case_file" in
  */*) ;;
  *) case_file=$root/dv/tests/cases/${case_file%.case}.case ;;
esac
case_name=$(basename "$case_file" .case)
steps=${GATE_STEPS:-reset case}
jobs=${BUILD_JOBS:-2}
out=$build/gate
mkdir -p "$out"
cd "$root"

# Synthesize the small build whole unless a netlist is given
netlist=${NETLIST:-}
if [ -z "$netlist" ]; then
  results=$out/flow/results/asap7/bbp_small/base
  netlist=$results/1_2_yosys.v
  if [ ! -s "$netlist" ]; then
    echo "gate: synthesizing the small build whole, log in $out/synth.log"
    start=$SECONDS
    TMPDIR=/tmp env -u MAKEFLAGS -u MFLAGS make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$out/flow" BBP_ROOT="$root" NUM_CORES="${NUM_CORES:-$(nproc)}" \
      "$netlist" >"$out/synth.log" 2>&1 || {
      echo "gate: FAIL synthesis of the small build after $((SECONDS - start)) s"
      tail -n 20 "$out/synth.log"
      exit 1
    }
  fi
fi
if [ ! -s "$netlist" ]; then
  echo "gate: FAIL no synthesized netlist at $netlist"
  exit 1
fi
echo "gate: netlist $netlist ($(stat -c %s "$netlist") bytes, $(stat -c %y "$netlist" | cut -d. -f1))"
stdcells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=$(ls "$stdcells"/asap7sc7p5t_*_RVT_TT_*.v)
rams=$(ls syn/lib/fake*.sv)
status=0

# Keep 4 GB free for others
memory_limit() {
  local free_kb
  free_kb=$(awk '$1 == "MemAvailable:" {print $2}' /proc/meminfo)
  if [ $((free_kb - 4 * 1024 * 1024)) -lt $((1024 * 1024)) ]; then
    echo "gate: only $((free_kb / 1024)) MB free, less than the 4 GB kept for others and 1 GB" >&2
    echo 1
  else
    echo $((free_kb - 4 * 1024 * 1024))
  fi
}

# Check reset from unknown state
if [[ " $steps " == *" reset "* ]]; then
  limit=$(memory_limit)
  echo "gate: building the reset check in Icarus, memory limit $((limit / 1024)) MB," \
    "log in $out/reset_build.log"
  start=$SECONDS
  if ! (ulimit -v "$limit" && timeout 3600 iverilog -g2012 -o "$out/reset.vvp" \
      -s bbp_gate_reset_tb dv/gate/bbp_gate_reset_tb.v "$netlist" $cells \
      "$stdcells/empty.v" $rams) >"$out/reset_build.log" 2>&1; then
    echo "gate: FAIL reset check did not build"
    tail -n 20 "$out/reset_build.log"
    status=1
  else
    echo "gate: built the reset check in $((SECONDS - start)) s"
    for order in together apart; do
      limit=$(memory_limit)
      echo "gate: reset check, resets $order, memory limit $((limit / 1024)) MB"
      start=$SECONDS
      (ulimit -v "$limit" && exec timeout 3600 /usr/bin/time -f "gate: %e s, %M KB" \
        vvp -n "$out/reset.vvp" "+order=$order") >"$out/reset_$order.log" 2>&1
      echo "gate: exit $?, $((SECONDS - start)) s"
      grep -E '^gate(-reset)?:' "$out/reset_$order.log" | head -n 40
      grep -q '^gate-reset: PASS' "$out/reset_$order.log" || status=1
    done
  fi
fi

# Run a case on the netlist
if [[ " $steps " == *" case "* ]]; then
  # Write the cells as logic
  # Verilator's time grows with the square of the cell instances in one module.
  echo "gate: writing the netlist's cells as logic from the ASAP7 Liberty"
  libraries=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_*.lib* | grep -v FAKE)
  if ! python3 dv/gate/cells_to_logic.py --module bbp_top_gate --check "$out/cells_check.v" \
      "$netlist" "$out/bbp_top_gate.v" $libraries; then
    echo "gate: FAIL the netlist's cells could not be written as logic"
    exit 1
  fi

  # Check the cells against the kit
  # A gate is checked over all its input patterns and a flip-flop over 1,024 single input changes.
  if ! (iverilog -g2012 -o "$out/cells_check.vvp" -s cells_check "$out/cells_check.v" $cells &&
      vvp -n "$out/cells_check.vvp") >"$out/cells_check.log" 2>&1; then
    echo "gate: FAIL the cell check did not run, see $out/cells_check.log"
    exit 1
  fi
  grep '^cells:' "$out/cells_check.log" | head -n 10
  if ! grep -q '^cells: PASS' "$out/cells_check.log"; then
    echo "gate: FAIL cells written as logic differ from the kit models"
    exit 1
  fi
  sed 's/^module bbp_top$/module bbp_top_rtl/' rtl/top/bbp_top.sv >"$out/bbp_top_rtl.sv"
  {
    grep '^-G' rtl/bbp_small.f
    sed "s|^rtl/top/bbp_top.sv|$out/bbp_top_rtl.sv|" rtl/bbp_files.f
    echo "dv/gate/bbp_gate_top.sv"
    echo "$out/bbp_top_gate.v"
    printf '%s\n' $rams
  } >"$out/bbp_small.f"
  dir=$out/top/top_small
  model=()
  for file in dv/model/*.c; do
    [ "$(basename "$file")" = selftest.c ] || model+=("$file")
  done
  mkdir -p "$dir"
  rm -f "$dir/obj/bbp_tb"

  # Build in small pieces
  # Split files, -O1, few jobs and no DFG pass keep the build within the memory left beside the
  # layout runs.
  limit=$(memory_limit)
  echo "gate: building $case_name's testbench on the netlist in Verilator, memory limit" \
    "$((limit / 1024)) MB, log in $dir/build.log"
  start=$SECONDS
  if ! (ulimit -v "$limit" &&
      timeout 10800 /usr/bin/time -f "gate: verilator %e s, %M KB" verilator --cc --exe --main \
        --timing --assert -fno-dfg -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique --timescale 1ps/1fs --coverage-user \
        --output-split 20000 --output-split-cfuncs 2000 -CFLAGS "-I$root/dv/model" \
        --top-module bbp_tb_top -Mdir "$dir/obj" -o bbp_tb -f "$out/bbp_small.f" \
        -f rtl/bbp_sva.f -f dv/tb/files.f "${model[@]}" &&
      timeout 10800 /usr/bin/time -f "gate: make %e s, %M KB" make -C "$dir/obj" \
        -f Vbbp_tb_top.mk -j "$jobs" OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1) \
      >"$dir/build.log" 2>&1; then
    echo "gate: FAIL testbench on the netlist did not build after $((SECONDS - start)) s"
    grep -E '%Error|error:|Killed|gate:' "$dir/build.log" | head -n 20
    rm -f "$dir/obj/bbp_tb"
    status=1
  else
    grep '^gate: ' "$dir/build.log"
    echo "gate: built the testbench in $((SECONDS - start)) s"
  fi

  # Run and judge the case
  if [ -x "$dir/obj/bbp_tb" ]; then
    echo "gate: case $case_name on the netlist, log in $dir/logs/$case_name.log"
    start=$SECONDS
    bash dv/run_top.sh --case "$out/top" "$out/bbp_small.f" "$case_file"
    echo "gate: case ran for $((SECONDS - start)) s"
    bash dv/run_top.sh --report "$out/top" "$out/bbp_small.f" "$case_file" || status=1
    grep -h '^gate:' "$dir/logs/$case_name.log" 2>/dev/null | head -n 12
    grep -q '^gate: netlist outputs equal' "$dir/logs/$case_name.log" 2>/dev/null || status=1
  else
    status=1
  fi
fi

if [ $status -eq 0 ]; then
  echo "gate: PASS"
else
  echo "gate: FAILED"
fi
exit $status
