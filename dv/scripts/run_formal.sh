#!/usr/bin/env bash
# Formal proofs at small sizes
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"
passed=0
failed=0

# Proof files and their tasks
runs=(
  "code prove" "code reset" "code cover"
  "afifo order" "afifo resets" "afifo cover_order" "afifo cover_resets"
  "recfifo admit" "recfifo order" "recfifo cover"
  "loop_queue prove" "loop_queue cover"
  "loop_done bound" "loop_done cover"
  "lock_done prove" "lock_done cover"
)

# Run one task and report its verdict
for run in "${runs[@]}"; do
  set -- $run
  name=$1
  task=$2
  dir=$out/${name}_$task
  start=$(date +%s)
  (cd "$root/dv/formal" && timeout "$limit" sby -f -d "$dir" "$name.sby" "$task") \
      >"$dir.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  status=$(grep -oE 'DONE \([A-Z]+' "$dir.log" | tail -n 1 | cut -c7-)
  if [ "$code" -eq 124 ]; then
    status="TIMEOUT"
  fi
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $name $task (${seconds} s)"
  else
    failed=$((failed + 1))
    echo "FAIL $name $task: ${status:-ERROR} (${seconds} s, log $dir.log)"
    grep -E 'failed assertion|unreached cover' "$dir.log" | sed 's/^.*summary: */  /' | sort -u
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
