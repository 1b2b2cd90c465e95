#!/usr/bin/env bash
# Build the top-level testbench for one file list and run test cases on it
set -u
if [ $# -lt 2 ]; then
  echo "usage: dv/run_top.sh OUT_DIR FILE_LIST [CASE ...]" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
list=$(cd "$(dirname "$2")" && pwd)/$(basename "$2")
shift 2
build=$(basename "$list" .f)
build=${build#bbp_}
dir=$out/top_$build
mkdir -p "$dir/logs"
rm -f "$dir"/logs/*.log "$dir"/logs/*.exit
jobs=${JOBS:-$(( ($(nproc) + 1) / 2 ))}

# Take every case of this build and suite when none is named; the default suite is "ci"
suite=${SUITE:-ci}
cases=("$@")
if [ ${#cases[@]} -eq 0 ]; then
  for file in "$root"/dv/tests/cases/*.case; do
    grep -qE "^build +$build *$" "$file" || continue
    case_suite=$(awk '$1 == "suite" {print $2}' "$file")
    if [ "${case_suite:-ci}" = "$suite" ]; then cases+=("$file"); fi
  done
fi
echo "top: build $build, suite $suite, ${#cases[@]} cases, $jobs jobs"
if [ ${#cases[@]} -eq 0 ]; then
  echo "0 passed, 0 failed"
  exit 0
fi

# Build the harness with the model and, where they exist, the bound checkers
sva=()
if [ -f "$root/rtl/bbp_sva.f" ]; then sva=(-f rtl/bbp_sva.f); fi
model=()
for file in "$root"/dv/model/*.c; do
  case "$(basename "$file")" in
    selftest.c) ;;
    *) model+=("$file") ;;
  esac
done
echo "top: building in $dir"
if ! (cd "$root" && timeout 5400 verilator --binary --timing --assert -Wall -Wno-fatal \
    --x-assign unique --x-initial unique --timescale 1ps/1fs -O2 -CFLAGS -O2 \
    -CFLAGS "-I$root/dv/model" -j "${BUILD_JOBS:-4}" --top-module bbp_tb_top -Mdir "$dir/obj" -o bbp_tb \
    -f "$list" "${sva[@]}" -f dv/tb/files.f "${model[@]}") >"$dir/build.log" 2>&1; then
  echo "top: build failed, see $dir/build.log"
  tail -n 20 "$dir/build.log"
  echo "0 passed, ${#cases[@]} failed"
  exit 1
fi

# Run one case from its key and value lines
run_case() {
  local file=$1
  local name
  name=$(basename "$file" .case)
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
  timeout "${limit:-900}" "$dir/obj/bbp_tb" +verilator+rand+reset+2 "+verilator+seed+${seed:-1}" \
      "+case=$name" "${args[@]}" >"$dir/logs/$name.log" 2>&1
  echo "$?" >"$dir/logs/$name.exit"
}

# Start the cases a few at a time
running=0
for file in "${cases[@]}"; do
  name=$(basename "$file" .case)
  if ! grep -qE "^build +$build *$" "$file"; then
    echo "top: $name is not a case of build $build"
    echo "1" >"$dir/logs/$name.exit"
    continue
  fi
  echo "top: starting $name"
  run_case "$file" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Judge every case by its exit code and closing line
passed=0
failed=0
unexpected=0
for file in "${cases[@]}"; do
  name=$(basename "$file" .case)
  code=$(cat "$dir/logs/$name.exit" 2>/dev/null || echo "none")
  closing=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$dir/logs/$name.log" 2>/dev/null | tail -n 1)
  if [ "$code" = "0" ] && echo "$closing" | grep -qE ' 0 failed$'; then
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
