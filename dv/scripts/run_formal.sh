#!/usr/bin/env bash
# Formal proofs at small sizes
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
passed=0
failed=0

# Proofs, tasks and time limits
# Each limit in seconds is at least three times the task's time on two loaded cores.
runs=(
  "code prove 120" "code reset 120" "code cover 120"
  "afifo order 1200" "afifo resets 1200" "afifo cover_order 600" "afifo cover_resets 600"
  "recfifo admit 600" "recfifo order 1200" "recfifo cover 120"
  "loop_queue prove 180" "loop_queue cover 120"
  "loop_done bound 1800" "loop_done cover 120"
  "lock_done prove 120" "lock_done cover 120"
)

# Run each task
for run in "${runs[@]}"; do
  set -- $run
  name=$1
  task=$2
  limit=$3
  dir=$out/${name}_$task
  echo "formal: $name $task (limit $limit s)"
  start=$(date +%s)
  (cd "$root/dv/formal" && timeout -k 10 "$limit" sby -f -d "$dir" "$name.sby" "$task") \
      >"$dir.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  status=$(grep -oE 'DONE \([A-Z]+' "$dir.log" | tail -n 1 | cut -c7-)
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    status="TIMEOUT"
  fi
  if [ "$status" = "PASS" ] && [ "$code" -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $name $task (${seconds} s of ${limit} s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name $task: ${status:-ERROR} (${seconds} s of ${limit} s, log $dir.log)"
    grep -E 'failed assertion|unreached cover' "$dir.log" | sed 's/^.*summary: */  /' | sort -u
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
