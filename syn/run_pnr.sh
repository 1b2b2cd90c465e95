#!/usr/bin/env bash
# Run the OpenROAD flow on the small build
set -euo pipefail
out=${1:-build/pnr}
mkdir -p "$out"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
echo "pnr: small build, results in $out"
TMPDIR=/tmp make -C "$FLOW_HOME" DESIGN_CONFIG="$(pwd)/syn/config.mk" \
  WORK_HOME="$(realpath "$out")" NUM_CORES="${NUM_CORES:-2}" BBP_ROOT="$(pwd)" \
  2>&1 | tee "$out/flow.log" | grep -E '^\[(INFO|ERROR)\] (Running|Finished)|Error' || true
grep -q "Elapsed time" "$out/flow.log" || { echo "pnr: flow did not finish"; exit 1; }
