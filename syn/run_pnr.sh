#!/usr/bin/env bash
# Small build layout, unit by unit
set -euo pipefail

out=${1:-build/pnr}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")

# Every unit of the small build, smallest first
# The acquisition engine is laid out by parts, because whole it is past what routes in 24 GB.
units=(${PNR_UNITS:-rst_sync ring code acq_front acq_regs acq_capture acq_surface acq_reorder
  acq_ctrl meas host acq_accum acq_spectra acq_replica fe sched lock slice loop acq_fft_path})
jobs=${PNR_JOBS:-1}
cores=${NUM_CORES:-$(( $(nproc) > jobs ? $(nproc) / jobs : 1 ))}
echo "pnr: ${#units[@]} units of the small build, $jobs at a time on $cores cores each"

# Lay out one unit
layout_unit() {
  local unit=$1 status=0
  NUM_CORES=$cores bash syn/run_layout.sh "$unit" "$out/$unit" small >"$out/$unit.log" 2>&1 ||
    status=$?
  echo "$status" >"$out/$unit.status"
  echo "pnr: $unit $([ "$status" = 0 ] && echo passed || echo FAILED), log in $out/$unit.log"
}
export -f layout_unit
export out cores
rm -f "$out"/*.status
printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I {} bash -c 'layout_unit {}'

# Summarize every unit
echo "pnr: | Unit | Cells | Macros | Area | Setup, WC (ps) | Hold, BC (ps) | DRC | Routed | Time |"
failed=()
for unit in "${units[@]}"; do
  row=$(grep -m1 "^| $unit |" "$out/$unit.log" || true)
  echo "pnr: ${row:-| $unit | no summary |}"
  if [ "$(cat "$out/$unit.status" 2>/dev/null)" != 0 ] || [ -z "$row" ]; then
    failed+=("$unit")
  fi
done
if [ ${#failed[@]} -gt 0 ]; then
  echo "pnr: FAILED ${failed[*]}"
  for unit in "${failed[@]}"; do
    grep -E '^(layout|summary):' "$out/$unit.log" | tail -n 8 | sed "s/^/pnr: $unit: /"
  done
  exit 1
fi
echo "pnr: every unit routed with no DRC violation and no negative slack at either corner"
