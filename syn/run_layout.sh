#!/usr/bin/env bash
# Layout of one unit
set -euo pipefail

unit=${1:?usage: run_layout.sh <unit> [out] [build]}
out=${2:-build/layout/$unit}
build=${3:-small}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")

# Run the flow's make serially
# Under -j the flow's make asks for 2_1_floorplan.sdc before the step that writes it and stops.
flow=(env -u MAKEFLAGS -u MFLAGS make -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/unit.mk"
  WORK_HOME="$out" UNIT="$unit" BBP_ROOT="$(pwd)" BBP_UNIT_DIR="$out" NUM_CORES="${NUM_CORES:-2}")
start=$(date +%s)

# Cut out and map the unit
bash syn/run_unit_timing.sh "$unit" "$out/synth" "$build"

# Size a square core
# The cells take 40 % of a strip across the core that the macros and their halos leave free. The
# macros are counted in shelves as wide as the core rather than by area alone, because cells that
# fitted by area did not fit beside the tall RAMs of the code store and the capture buffer. The
# strip is also kept at least a third as tall as the cells would be wide in it, because the macro
# placer shapes cell clusters no flatter than 1 to 3 and found no solution for the capture buffer
# with a strip 12 um tall. The perimeter gives every pin three tracks of 48 nm, because at one
# track the measurement unit's 4,778 pins congested the core edges.
halo=10
lef_dir=$FLOW_HOME/platforms/asap7/lef
side=$(awk -v lef_dir="$lef_dir" -v halo=$halo -v utilization=0.40 -v pin_pitch=0.144 '
  function shelves(side,   index_, copy, x, shelf, used) {
    x = 0
    shelf = 0
    used = 0
    for (index_ = 1; index_ <= types; index_++) {
      for (copy = 0; copy < count[order[index_]]; copy++) {
        if (width[order[index_]] > side) {
          return side + 1
        }
        if (x + width[order[index_]] > side) {
          used += shelf
          x = 0
          shelf = 0
        }
        x += width[order[index_]]
        shelf = height[order[index_]] > shelf ? height[order[index_]] : shelf
      }
    }
    return used + shelf
  }
  / port bits$/ { pins = $1 }
  NF == 3 && $NF ~ /_ASAP7_/ { cell_area += $2 }
  NF == 3 && $NF ~ /^fake/ {
    lef = lef_dir "/" $NF ".lef"
    types++
    count[types] = $1
    while ((getline line < lef) > 0) {
      if (line ~ /^ *SIZE /) {
        split(line, size, " ")
        width[types] = size[2] + 2 * halo
        height[types] = size[4] + 2 * halo
      }
    }
    close(lef)
    macro_area += $1 * width[types] * height[types]
  }
  END {
    # Order the macro types by height
    for (type = 1; type <= types; type++) {
      order[type] = type
      for (place = type; place > 1 && height[order[place - 1]] < height[order[place]]; place--) {
        swap = order[place]
        order[place] = order[place - 1]
        order[place - 1] = swap
      }
    }

    # Grow the side until the cells fit beside the shelves
    need = cell_area / utilization
    side = int(sqrt(need + macro_area)) + 1
    side = side > pins * pin_pitch / 4 ? side : int(pins * pin_pitch / 4) + 1
    while ((strip = side - shelves(side)) * side < need || 3 * strip * strip < need) {
      side++
    }
    printf "%d\n", side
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
echo "layout: $unit core $side um by $side um in the $build build"

# Check free memory
# Routing took about 18 GB for 60,000 cells, so the need is scaled from that with 2 GB added and 4
# GB left for other jobs. It is never below 10 GB, because detailed routing of the ring bank's
# 2,560 cells peaked at 9.4 GB. A run stopped before routing (LAYOUT_STOP) is not held back.
cells=$(awk '$NF == "cells" {print $1; exit}' "$out/synth/stat.txt")
need=$((2 + cells * 18 / 60000))
need=$(((need < 10 ? 10 : need) + 4))
free=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
if [ -z "${LAYOUT_STOP:-}" ] && [ "$free" -lt "$need" ]; then
  echo "layout: $unit needs about $need GB with the reserve, only $free GB available"
  exit 1
fi

# Run the stock flow
if [ -z "${LAYOUT_RESUME:-}" ]; then
  rm -rf "$out/logs" "$out/objects" "$out/reports" "$out/results"
fi
echo "layout: $unit flow with $cells cells, log in $out/flow.log"
TMPDIR=/tmp "${flow[@]}" "${LAYOUT_STOP:-finish}" >"$out/flow.log" 2>&1 || {
  echo "layout: $unit flow FAILED after $(($(date +%s) - start)) s"
  tail -n 20 "$out/flow.log"
  exit 1
}

# Stop early if asked
# The run then has no sign-off report and fails.
if [ -n "${LAYOUT_STOP:-}" ]; then
  echo "layout: $unit stopped after $LAYOUT_STOP in $(($(date +%s) - start)) s, not signed off"
  exit 1
fi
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
