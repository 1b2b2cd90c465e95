#!/usr/bin/env bash
# Unit layout summary
set -euo pipefail

out=${1:?usage: layout_summary.sh <run folder>}
unit=$(basename "$out")
signoff=$out/signoff.log
route_log=$out/logs/asap7/$unit/base/5_2_route.log

# Stop on a missing report
for file in "$signoff" "$route_log" "$out/wall_seconds"; do
  [ -s "$file" ] || {
    echo "summary: $unit report $file missing"
    exit 1
  }
done

# Read one number from a report
field() {
  local value
  value=$(awk "$2" "$1")
  [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || {
    echo "summary: $unit cannot read $3 from $1" >&2
    exit 1
  }
  echo "$value"
}
cells=$(field "$signoff" '/^layout: cells / {print $3}' cells)
macros=$(field "$signoff" '/^layout: macros / {print $3}' macros)
routed=$(field "$signoff" '/^layout: nets routed / {print $4}' "routed nets")
nets=$(field "$signoff" '/^layout: nets routed / {print $6}' nets)
area=$(field "$signoff" '/^Design area / {print $3}' area)
drc=$(field "$route_log" '/Number of violations =/ {count = $NF} END {sub(/\.$/, "", count); print count}' \
  "DRC count")
wall=$(field "$out/wall_seconds" '{print $1}' "wall time")

# Read every corner and check
clocks=$(awk '/^layout: setup WC / {print $4}' "$signoff")
[ -n "$clocks" ] || {
  echo "summary: $unit has no slack section in $signoff"
  exit 1
}
lower() {
  awk -v a="$1" -v b="${2:-$1}" 'BEGIN {print (a < b ? a : b)}'
}
status=0
for check in setup hold; do
  for corner in WC BC; do
    for clock in $clocks; do
      slack=$(field "$signoff" "\$1 == \"layout:\" && \$2 == \"$check\" && \$3 == \"$corner\" &&
        \$4 == \"$clock\" {print \$5}" "$check slack of $clock at $corner")
      echo "summary: $unit $check $corner $clock $slack ps"
      if [ "$(lower "$slack" 0)" != 0 ]; then
        status=1
      fi
      if [ "$check $corner" = "setup WC" ]; then
        setup_worst=$(lower "$slack" "${setup_worst:-}")
      elif [ "$check $corner" = "hold BC" ]; then
        hold_worst=$(lower "$slack" "${hold_worst:-}")
      fi
    done
  done
done

# Check the clock crossing
# A unit with the sample clock must report its bounded crossing both ways at both corners.
if [ -n "$(awk '$1 == "layout:" && $2 == "setup" && $4 == "clk_sample"' "$signoff")" ]; then
  for corner in WC BC; do
    for direction in sample_to_core core_to_sample; do
      slack=$(field "$signoff" "\$1 == \"layout:\" && \$2 == \"crossing\" && \$3 == \"$corner\" &&
        \$4 == \"$direction\" {print \$5}" "crossing slack $direction at $corner")
      echo "summary: $unit crossing $corner $direction $slack ps"
      if [ "$(lower "$slack" 0)" != 0 ]; then
        status=1
      fi
    done
  done
elif ! grep -q '^layout: crossing none$' "$signoff"; then
  echo "summary: $unit has no crossing section in $signoff"
  exit 1
fi

# Check the routing
echo "summary: $unit nets routed $routed of $nets, $drc DRC violations"
if [ "$routed" -ne "$nets" ] || [ "$drc" -ne 0 ]; then
  status=1
fi

# Print one table row
printf '| %s | %s | %s | %s | %s | %s | %s | %s | %s |\n' "$unit" "$cells" "$macros" "$area" \
  "$setup_worst" "$hold_worst" "$drc" "$([ "$routed" -eq "$nets" ] && echo yes || echo no)" \
  "$((wall / 60)) min"
if [ $status -ne 0 ]; then
  echo "summary: $unit FAILED"
  grep '^layout: path' "$signoff" | head -n 20 || true
  exit 1
fi
echo "summary: $unit passed"
