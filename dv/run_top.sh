#!/usr/bin/env bash
# Top-level testbench runner
set -u
mode=all
case "${1:-}" in
  --list | --build | --case | --report) mode=${1#--}; shift ;;
esac
if [ $# -lt 2 ]; then
  echo "usage: dv/run_top.sh [--list|--build|--case|--report] OUT_DIR FILE_LIST [CASE ...]" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
out=$1
if [ "$mode" != list ]; then
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
fi
list=$(cd "$(dirname "$2")" && pwd)/$(basename "$2")
shift 2
build=$(basename "$list" .f)
build=${build#bbp_}
dir=$out/top_$build
jobs=${JOBS:-$(( ($(nproc) + 1) / 2 ))}

# Pick the cases
# With no case named, every case of this build and suite runs, longest time limit first.
suite=${SUITE:-ci}
cases=()
for file in "$@"; do
  case "$file" in
    */*) cases+=("$file") ;;
    *) cases+=("$root/dv/tests/cases/${file%.case}.case") ;;
  esac
done
if [ ${#cases[@]} -eq 0 ]; then
  for file in "$root"/dv/tests/cases/*.case; do
    grep -qE "^build +$build *$" "$file" || continue
    case_suite=$(awk '$1 == "suite" {print $2}' "$file")
    if [ "${case_suite:-ci}" = "$suite" ]; then
      echo "$(awk '$1 == "timeout_s" {print $2}' "$file") $file"
    fi
  done | sort -k1,1nr -k2 >"${TMPDIR:-/tmp}/cases_$$"
  while read -r _ file; do cases+=("$file"); done <"${TMPDIR:-/tmp}/cases_$$"
  rm -f "${TMPDIR:-/tmp}/cases_$$"
fi
if [ "$mode" = list ]; then
  for file in "${cases[@]}"; do basename "$file" .case; done
  exit 0
fi

# Share the caller's job pool
make_jobs=(-j "${BUILD_JOBS:-4}")
if [[ "${MAKEFLAGS:-}" == *jobserver-auth* ]]; then make_jobs=(); fi

# Build the harness
build_harness() {
  local sva=()
  if [ -f "$root/rtl/bbp_sva.f" ]; then sva=(-f rtl/bbp_sva.f); fi
  local model=()
  local file
  for file in "$root"/dv/model/*.c; do
    [ "$(basename "$file")" = selftest.c ] || model+=("$file")
  done

  # Measure lines only where asked
  # Line coverage slows every case, so it goes only into the builds named in LINE_COVERAGE and only
  # into the top level. The unit testbenches measure every other file.
  local coverage=(--coverage-user)
  if [[ " ${LINE_COVERAGE:-} " == *" $build "* ]]; then
    coverage+=(--coverage-line dv/tb/bbp_tb_coverage.vlt)
  fi
  mkdir -p "$dir"
  echo "top: building $build in $dir (${coverage[*]})"
  local start=$SECONDS

  # Compile at mixed optimization
  # At -O2 one 3 MB file of the large build takes longer than the whole build at -O1, and the cases
  # ran no slower at -O1. The run-time library is built at -O3 to unroll the assertion-control
  # query.
  if ! (cd "$root" && timeout 5400 verilator --cc --exe --main --timing --assert -Wall -Wno-fatal \
      --x-assign unique --x-initial unique --timescale 1ps/1fs "${coverage[@]}" -O2 \
      -CFLAGS "-I$root/dv/model" --top-module bbp_tb_top -Mdir "$dir/obj" -o bbp_tb \
      -f "$list" "${sva[@]}" -f dv/tb/files.f "${model[@]}" &&
      timeout 5400 make -C "$dir/obj" -f Vbbp_tb_top.mk "${make_jobs[@]}" \
        OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O3) \
      >"$dir/build.log" 2>&1; then
    echo "top: build $build failed after $((SECONDS - start)) s, see $dir/build.log"
    tail -n 20 "$dir/build.log"
    rm -f "$dir/obj/bbp_tb"
    return 1
  fi
  echo "top: built $build in $((SECONDS - start)) s"
}

# Run one case
run_case() {
  local file=$1
  local name
  name=$(basename "$file" .case)
  mkdir -p "$dir/logs" "$dir/cov"
  rm -f "$dir/logs/$name.log" "$dir/logs/$name.exit" "$dir/cov/$name.dat"
  if ! grep -qE "^build +$build *$" "$file"; then
    echo "top: $name is not a case of build $build"
    echo "1" >"$dir/logs/$name.exit"
    return
  fi
  if [ ! -x "$dir/obj/bbp_tb" ]; then
    echo "top: $name not run, build $build has no binary"
    echo "none" >"$dir/logs/$name.exit"
    return
  fi
  local seed
  seed=$(awk '$1 == "seed" {print $2}' "$file")
  local limit
  limit=$(awk '$1 == "timeout_s" {print $2}' "$file")
  local args=()
  while read -r key value; do
    case "$key" in
      ""|\#*|timeout_s|suite) ;;
      *) args+=("+$key=$value") ;;
    esac
  done <"$file"
  echo "top: starting $build $name"
  local start=$SECONDS
  timeout "${limit:-900}" "$dir/obj/bbp_tb" +verilator+rand+reset+2 "+verilator+seed+${seed:-1}" \
      "+case=$name" "${args[@]}" "+verilator+coverage+file+$dir/cov/$name.dat" \
      >"$dir/logs/$name.log" 2>&1
  local code=$?
  echo "$code" >"$dir/logs/$name.exit"
  echo "top: finished $build $name, exit $code, $((SECONDS - start)) s"
}

# Judge every case
report() {
  local passed=0
  local failed=0
  local unexpected=0
  local file name code closing
  echo "top: build $build, suite $suite, ${#cases[@]} cases"
  for file in "${cases[@]}"; do
    name=$(basename "$file" .case)
    code=$(cat "$dir/logs/$name.exit" 2>/dev/null || echo "none")
    closing=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/logs/$name.log" 2>/dev/null | tail -n 1)
    if [ "$code" = "0" ] && echo "$closing" | grep -qE '^[1-9][0-9]* passed, 0 failed$'; then
      echo "PASS $name: $closing"
      passed=$((passed + 1))
    else
      if grep -qE "^$name( |$)" "$root/dv/known_failures.txt" 2>/dev/null; then
        echo "FAIL $name (known issue): exit $code, ${closing:-no closing line} (log $dir/logs/$name.log)"
      else
        echo "FAIL $name: exit $code, ${closing:-no closing line} (log $dir/logs/$name.log)"
        unexpected=$((unexpected + 1))
      fi
      grep -E 'FAIL|watchdog|Assertion|%Error|%Fatal' "$dir/logs/$name.log" 2>/dev/null | head -n 5 |
        sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
  echo "$passed passed, $failed failed"
  [ "$unexpected" -eq 0 ]
}

# Serve the Makefile's single steps
case "$mode" in
  build) build_harness; exit ;;
  case) run_case "${cases[0]}"; exit 0 ;;
  report) report; exit ;;
esac

# Build and run the cases
echo "top: build $build, suite $suite, ${#cases[@]} cases, $jobs jobs"
if [ ${#cases[@]} -eq 0 ]; then
  echo "0 passed, 0 failed"
  exit 0
fi
build_harness
running=0
for file in "${cases[@]}"; do
  run_case "$file" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
report
