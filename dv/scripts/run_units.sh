#!/usr/bin/env bash
# Unit testbench runner
set -u
mode=all
case "${1:-}" in
  --one) mode=one; shift ;;
  --report) mode=report; shift ;;
esac
out=$1
seed=$2
shift 2
mkdir -p "$out"
jobs=${JOBS:-$(nproc)}
passed=0
failed=0
failures=()

# Add coverage when asked
flags=(--cc --exe --main --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2)
if [ -n "${UNIT_COVERAGE:-}" ]; then
  flags+=(--coverage-line --coverage-user)
fi

# Compile at mixed optimization
# The build takes longer than the run in most testbenches. The run-time library is built at -O3,
# where GCC unrolls the mask loop of the assertion-control query that every assertion makes each
# cycle.
optimize=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O3)

# Share the caller's job pool
compile() {
  if [[ "${MAKEFLAGS:-}" == *jobserver-auth* ]]; then
    make -C "$1" -f "$2" "${optimize[@]}"
  else
    make -C "$1" -f "$2" -j "${BUILD_JOBS:-2}" "${optimize[@]}"
  fi
}

# Build and run one testbench
run_one() {
  local list=$1
  local name
  name=$(basename "$list" .f)
  local dir=$out/$name
  local top=${name/#long_/tb_}
  local coverage=()
  mkdir -p "$dir"
  rm -f "$dir/result" "$dir/coverage.dat"
  if [ -n "${UNIT_COVERAGE:-}" ]; then
    coverage=("+verilator+coverage+file+$(cd "$dir" && pwd)/coverage.dat")
  fi
  local start=$SECONDS
  if ! { verilator "${flags[@]}" --top-module "$top" -Mdir "$dir/obj" -o "$name" -f "$list" &&
      compile "$dir/obj" "V$top.mk"; } >"$dir/build.log" 2>&1; then
    echo "build failed" >"$dir/result"
    echo "units: $name build failed after $((SECONDS - start)) s"
    return
  fi
  local built=$SECONDS
  (cd "$dir" && timeout "${UNIT_TIMEOUT:-900}" "./obj/$name" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      "${coverage[@]}" >run.log 2>&1)
  echo "exit $?" >"$dir/result"
  echo "units: $name $(cat "$dir/result"), build $((built - start)) s, run $((SECONDS - built)) s"
}

# Run one testbench for make
if [ "$mode" = one ]; then
  run_one "$1"
  exit 0
fi

# Run every testbench
if [ "$mode" = all ]; then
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
fi

# Collect the verdicts
for list in "$@"; do
  name=$(basename "$list" .f)
  dir=$out/$name
  result=$(cat "$dir/result" 2>/dev/null || echo "no result")
  closing=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$dir/run.log" 2>/dev/null | tail -n 1)
  if [ "$result" = "exit 0" ] && [ -n "$closing" ] && echo "$closing" | grep -qE '(^|: )[1-9][0-9]* passed, 0 failed'; then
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
