#!/usr/bin/env bash
# Layout of one large-build unit
set -euo pipefail

unit=${1:?usage: run_layout.sh <unit> [out]}
out=${2:-build/layout/$unit}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")

# Run the flow's make serially
# Under -j the flow's make asks for 2_1_floorplan.sdc before the step that writes it and stops.
flow=(env -u MAKEFLAGS -u MFLAGS make -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/unit.mk"
  WORK_HOME="$out" UNIT="$unit" BBP_ROOT="$(pwd)" BBP_UNIT_DIR="$out" NUM_CORES="${NUM_CORES:-2}")
start=$(date +%s)

# Cut out and map the unit
bash syn/run_unit_timing.sh "$unit" "$out/synth" large

# Size a square core
# The cells take 40 % of the area left beside the macros and their halos. The perimeter gives every
# pin three tracks of 48 nm, because at one track the measurement unit's 4,778 pins congested the
# core edges.
halo=10
lef_dir=$FLOW_HOME/platforms/asap7/lef
side=$(awk -v lef_dir="$lef_dir" -v halo=$halo -v utilization=0.40 -v pin_pitch=0.144 '
  / port bits$/ { pins = $1 }
  $NF ~ /^fake/ && NF == 3 {
    lef = lef_dir "/" $NF ".lef"
    while ((getline line < lef) > 0) {
      if (line ~ /^ *SIZE /) {
        split(line, size, " ")
        width = size[2] + 2 * halo
        height = size[4] + 2 * halo
      }
    }
    close(lef)
    macros += $1
    macro_area += $1 * width * height
    cut += $1 * (width - 2 * halo) * (height - 2 * halo)
    longest = width > longest ? width : longest
    longest = height > longest ? height : longest
  }
  /Chip area for module/ { area = $NF }
  END {
    side = sqrt((area - cut) / utilization + macro_area)
    side = side > longest + 2 ? side : longest + 2
    side = side > pins * pin_pitch / 4 ? side : pins * pin_pitch / 4
    printf "%d\n", side + 1
  }' "$out/synth/stat.txt")
[[ $side =~ ^[0-9]+$ ]] || {
  echo "layout: $unit core size not found from $out/synth/stat.txt"
  exit 1
}
margin=2
cat >"$out/floorplan.mk" <<END
export CORE_AREA = $margin $margin $((side + margin)) $((side + margin))
export DIE_AREA = 0 0 $((side + 2 * margin)) $((side + 2 * margin))
export MACRO_PLACE_HALO = $halo $halo
END
echo "layout: $unit core $side um by $side um"

# Check free memory
# Routing took about 18 GB for 60,000 cells, so the need is scaled from that with 2 GB added and 4
# GB left for other jobs. It is never below 10 GB, because detailed routing of the ring bank's
# 2,560 cells peaked at 9.4 GB.
cells=$(awk '$NF == "cells" {print $1; exit}' "$out/synth/stat.txt")
need=$((2 + cells * 18 / 60000))
need=$(((need < 10 ? 10 : need) + 4))
free=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
if [ "$free" -lt "$need" ]; then
  echo "layout: $unit needs about $need GB with the reserve, only $free GB available"
  exit 1
fi

# Run the stock flow
if [ -z "${LAYOUT_RESUME:-}" ]; then
  rm -rf "$out/logs" "$out/objects" "$out/reports" "$out/results"
fi
echo "layout: $unit flow with $cells cells, log in $out/flow.log"
TMPDIR=/tmp "${flow[@]}" finish >"$out/flow.log" 2>&1 || {
  echo "layout: $unit flow FAILED after $(($(date +%s) - start)) s"
  tail -n 20 "$out/flow.log"
  exit 1
}
echo "layout: $unit finished in $(($(date +%s) - start)) s"

# Time both corners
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
