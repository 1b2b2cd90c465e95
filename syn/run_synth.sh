#!/usr/bin/env bash
# Synthesis and timing of the large build
set -euo pipefail

out=${1:-build/synth}
scope=${SYNTH_SCOPE:-units}
units="acq slice fe ring sched code loop lock meas host"
num_slices=$(sed -n 's/^-GNUM_SLICES=//p' rtl/bbp_large.f)
mkdir -p "$out"

# Synthesize the whole top when asked
if [ "$scope" = top ]; then
  echo "synth: large build as one top, results in $out/top"
  exec bash syn/run_unit_timing.sh top "$out/top" large
fi

# Synthesize every unit on its own
# One slice maps to about 60,000 cells, so the large build comes to over a million, more than
# one Yosys run can take in half an hour on three cores. Every unit is synthesized and timed
# with its large-build parameters instead, and the total counts every slice. Acquisition is
# synthesized whole and started first, because it takes the longest.
echo "synth: large build unit by unit, because the whole top is too large for one run"
status=0
printf '%s\n' $units | xargs -P "${SYNTH_JOBS:-3}" -I{} bash -c \
  'echo "synth: {} started"
   bash syn/run_unit_timing.sh {} "$0/{}" large >"$0/{}.out" 2>&1 || failed=1
   tail -n 1 "$0/{}.out"
   exit ${failed:-0}' "$out" || status=1

# Summarize
echo "synth: summary at the slow corner, slack in ps after buffering and as synthesized"
printf 'synth: %-12s %8s %9s %9s %12s\n' unit cells worst register unbuffered
total=0
for unit in $units; do
  cells=$(awk '$NF == "cells" {print $1; exit}' "$out/$unit/stat.txt" 2>/dev/null || true)
  slack=$(awk '/^worst slack/ {print $NF; exit}' "$out/$unit/sta.log" 2>/dev/null || true)
  reg_slack=$(awk '/^register slack/ {print $NF; exit}' "$out/$unit/sta.log" 2>/dev/null || true)
  raw_slack=$(awk '/^synthesized slack/ {print $NF; exit}' "$out/$unit/sta.log" 2>/dev/null || true)
  printf 'synth: %-12s %8s %9s %9s %12s\n' "$unit" "${cells:-none}" "${slack:-none}" \
    "${reg_slack:-none}" "${raw_slack:-none}"
  copies=1
  [ "$unit" = slice ] && copies=$num_slices
  total=$((total + copies * ${cells:-0}))
done
echo "synth: about $total cells in all, with $num_slices slices"
[ $status -eq 0 ] || echo "synth: some units did not finish"
exit $status
