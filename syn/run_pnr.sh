#!/usr/bin/env bash
# Small build synthesis and placement
set -euo pipefail
out=${1:-build/pnr}
mkdir -p "$out"
out=$(realpath "$out")
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

# Run the flow's make serially
# Under -j the flow's make runs its two-output synthesis rule twice at once, and asks for
# 2_1_floorplan.sdc before the step that writes it.
flow=(env -u MAKEFLAGS -u MFLAGS make -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/config.mk"
  WORK_HOME="$out" BBP_ROOT="$(pwd)" NUM_CORES="${NUM_CORES:-2}")
results=$out/results/asap7/bbp_small/base

# Run the flow to global placement
echo "pnr: small build up to global placement, log in $out/flow.log"
start=$(date +%s)
TMPDIR=/tmp "${flow[@]}" "$results/3_3_place_gp.odb" >"$out/flow.log" 2>&1 || {
  echo "pnr: flow FAILED after $(($(date +%s) - start)) s"
  tail -n 20 "$out/flow.log"
  exit 1
}
echo "pnr: placed in $(($(date +%s) - start)) s"
grep -E "Chip area|cells$" "$out/reports/asap7/bbp_small/base/synth_stat.txt" | tail -n 2 || true

# Time the placement
echo "pnr: static timing, log in $out/place_timing.log"
TMPDIR=/tmp BBP_REPORT_DIR="$out" "${flow[@]}" run RUN_SCRIPT="$(pwd)/syn/report_place.tcl" \
  RUN_LOG_NAME_STEM=place_timing >"$out/place_timing.out" 2>&1 || {
  echo "pnr: static timing FAILED"
  tail -n 20 "$out/place_timing.out"
  exit 1
}
cp "$out/logs/asap7/bbp_small/base/place_timing.log" "$out/place_timing.log"
grep -E '^(place:|clock|group|path|worst slack|tns)' "$out/place_timing.log"
grep -q '^group core_reg2reg' "$out/place_timing.log" || {
  echo "pnr: timing report incomplete"
  exit 1
}
echo "pnr: reached global placement only; detailed placement, clock tree, routing and the fast" \
  "corner were not run"
