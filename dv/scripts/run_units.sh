#!/usr/bin/env bash
# Build and run unit testbenches, one Verilator build per file list
set -u
out=$1
seed=$2
shift 2
mkdir -p "$out"
jobs=${JOBS:-$(nproc)}
passed=0
failed=0
failures=()

# Build one testbench in its own folder, then run it
run_one() {
  local list=$1
  local name
  name=$(basename "$list" .f)
  local dir=$out/$name
  local top=${name/#long_/tb_}
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wall -Wno-fatal \
      --x-assign unique --x-initial unique -O2 -CFLAGS -O2 -j 2 \
      --top-module "$top" -Mdir "$dir/obj" -o "$name" -f "$list" \
      >"$dir/build.log" 2>&1; then
    echo "build failed" >"$dir/result"
    return
  fi
  (cd "$dir" && timeout "${UNIT_TIMEOUT:-900}" "./obj/$name" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      >run.log 2>&1)
  echo "exit $?" >"$dir/result"
}

# Start every testbench, a few at a time
echo "units: $# testbenches, $jobs jobs"
running=0
for list in "$@"; do
  run_one "$list" &
  running=$((running + 1))
  if [ "$running" -ge "$(( (jobs + 1) / 2 ))" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Collect each verdict from its closing line and exit code
for list in "$@"; do
  name=$(basename "$list" .f)
  dir=$out/$name
  result=$(cat "$dir/result" 2>/dev/null || echo "no result")
  closing=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$dir/run.log" 2>/dev/null | tail -n 1)
  if [ "$result" = "exit 0" ] && [ -n "$closing" ] && echo "$closing" | grep -qE ' 0 failed'; then
    echo "PASS $name: $closing"
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -qE "^$name( |$)" dv/known_failures.txt 2>/dev/null; then
      echo "FAIL $name (known issue): ${result}; ${closing:-no closing line} (logs in $dir)"
    else
      echo "FAIL $name: ${result}; ${closing:-no closing line} (logs in $dir)"
      failures+=("$name")
    fi
  fi
done

echo "units: $passed passed, $failed failed"
if [ "${#failures[@]}" -gt 0 ]; then
  echo "units: unexpected failures: ${failures[*]}"
  exit 1
fi
