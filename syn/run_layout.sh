#!/usr/bin/env bash
# Layout of one unit of the large build
set -euo pipefail

unit=${1:?usage: run_layout.sh <unit> [out]}
out=${2:-build/layout/$unit}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/unit.mk" WORK_HOME="$out" UNIT="$unit"
  BBP_ROOT="$(pwd)" BBP_UNIT_DIR="$out" NUM_CORES="${NUM_CORES:-2}")
start=$(date +%s)

# Cut the unit from the large top and map it
bash syn/run_unit_timing.sh "$unit" "$out/synth" large

# Hold back when the run would leave too little memory
# Routing took about 18 GB for 60,000 cells, so the need is scaled from that with 2 GB on top,
# and 4 GB must stay free for the other jobs on the machine.
cells=$(awk '$NF == "cells" {print $1; exit}' "$out/synth/stat.txt")
need=$((2 + cells * 18 / 60000 + 4))
free=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
if [ "$free" -lt "$need" ]; then
  echo "layout: $unit needs about $need GB with the reserve, only $free GB available"
  exit 1
fi

# Run the stock flow to the final layout
echo "layout: $unit flow with $cells cells, log in $out/flow.log"
TMPDIR=/tmp "${flow[@]}" finish >"$out/flow.log" 2>&1 || {
  echo "layout: $unit flow FAILED after $(($(date +%s) - start)) s"
  tail -n 20 "$out/flow.log"
  exit 1
}
echo "layout: $unit finished in $(($(date +%s) - start)) s"

# Time both corners on the extracted parasitics
echo "layout: $unit sign-off report"
TMPDIR=/tmp "${flow[@]}" run RUN_SCRIPT="$(pwd)/syn/layout_report.tcl" \
  RUN_LOG_NAME_STEM=signoff >"$out/signoff.out" 2>&1 || {
  echo "layout: $unit sign-off report FAILED"
  tail -n 20 "$out/signoff.out"
  exit 1
}
cp "$out/logs/asap7/$unit/base/signoff.log" "$out/signoff.log"
echo "$(($(date +%s) - start))" >"$out/wall_seconds"
bash syn/layout_summary.sh "$out"
