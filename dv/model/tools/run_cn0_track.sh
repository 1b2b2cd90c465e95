#!/usr/bin/env bash
# Model C/N0 readings
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
dir=${BUILD:-$root/build}/cn0_track
mkdir -p "$dir"

# Build the driver
echo "cn0_track: building in $dir"
model=()
for file in "$root"/dv/model/*.c; do
  [ "$(basename "$file")" = selftest.c ] || model+=("$file")
done
cc -std=c11 -O2 -Wall -I"$root/dv/model" -o "$dir/cn0_track" "$root/dv/model/tools/cn0_track.c" \
  "${model[@]}" -lm

# Run the seeds
# The hand-off's seed runs with and without the data half and the band limit, then other seeds
# follow.
runs=("seed=4103" "seed=4103 share=1.0" "seed=4103 share=1.0 cutoff=0")
for seed in ${SEEDS:-1 2 3 4 5 6 7 8 9 10}; do runs+=("seed=$seed"); done
for run in "${runs[@]}"; do
  echo "cn0_track: running $run"
  # shellcheck disable=SC2086
  "$dir/cn0_track" $run | tee "$dir/${run// /_}.log" | grep '^cn0_track: [0-9a]'
done
