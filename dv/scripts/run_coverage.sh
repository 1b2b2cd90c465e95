#!/usr/bin/env bash
# RTL coverage from the unit testbenches and the top-level cases
set -u

# Take the output folder and options
root=$(cd "$(dirname "$0")/../.." && pwd)
out=build/coverage
top=yes
for arg in "$@"; do
  case "$arg" in
    --no-top) top=no ;;
    *) out=$arg ;;
  esac
done

# Clear old data and set the build flags
cd "$root" || exit 1
mkdir -p "$out/data"
rm -f "$out"/data/*.dat
out=$(cd "$out" && pwd)
slots=${JOBS:-3}
seed=${SEED:-1}
flags=(--binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique
  --coverage-line --coverage-user -O2 -CFLAGS -O2 -j 1)

# Wait for a free job slot
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
}

# Pick a test's closing line from its log
closing() {
  grep -E '[0-9]+ passed, [0-9]+ failed' "$1" 2>/dev/null | tail -n 1 | grep . ||
    echo "no closing line"
}

# Build one unit testbench with coverage and run it on its fixed seed
run_unit() {
  local list=$1
  local name
  name=$(basename "$list" .f)
  local dir=$out/$name
  mkdir -p "$dir"
  if ! timeout 1800 verilator "${flags[@]}" --top-module "$name" -Mdir "$dir/obj" -o "$name" \
      -f "$list" >"$dir/build.log" 2>&1; then
    echo "coverage: $name build failed (see $dir/build.log)"
    return
  fi
  (cd "$dir" && timeout 1800 "./obj/$name" +verilator+rand+reset+2 "+verilator+seed+$seed" \
      "+verilator+coverage+file+$out/data/$name.dat" >run.log 2>&1)
  echo "coverage: $name exit $?, $(closing "$dir/run.log")"
}

# Build the top-level harness on the one-band build
build_top() {
  local model=()
  local file
  for file in dv/model/*.c; do
    [ "$(basename "$file")" = selftest.c ] || model+=("$file")
  done
  mkdir -p "$out/top/logs"
  rm -f "$out/top/obj/bbp_tb"
  if ! timeout 2400 verilator "${flags[@]}" --timescale 1ps/1fs -CFLAGS "-I$root/dv/model" \
      --top-module bbp_tb_top -Mdir "$out/top/obj" -o bbp_tb -f rtl/bbp_one.f -f rtl/bbp_sva.f \
      -f dv/tb/files.f "${model[@]}" >"$out/top/build.log" 2>&1; then
    echo "coverage: top-level build failed (see $out/top/build.log)"
    return
  fi
  echo "coverage: top-level harness built"
}

# Run one top-level case from its key and value lines
run_case() {
  local file=$1
  local name
  name=$(basename "$file" .case)
  local args=()
  local key value
  while read -r key value; do
    case "$key" in
      "" | \#* | timeout_s | suite) ;;
      *) args+=("+$key=$value") ;;
    esac
  done <"$file"
  local limit
  limit=$(awk '$1 == "timeout_s" {print $2}' "$file")
  local case_seed
  case_seed=$(awk '$1 == "seed" {print $2}' "$file")
  timeout "${TOP_TIMEOUT:-${limit:-900}}" "$out/top/obj/bbp_tb" +verilator+rand+reset+2 \
    "+verilator+seed+${case_seed:-1}" "+case=$name" "${args[@]}" \
    "+verilator+coverage+file+$out/data/top_$name.dat" >"$out/top/logs/$name.log" 2>&1
  echo "coverage: top-level $name exit $?, $(closing "$out/top/logs/$name.log")"
}

# Build the harness while the unit testbenches run
lists=(dv/units/*/tb_*.f)
echo "coverage: ${#lists[@]} unit testbenches, $slots jobs, seed $seed, top level: $top"
if [ "$top" = yes ]; then
  echo "coverage: building the top-level harness"
  build_top &
fi
for list in "${lists[@]}"; do
  throttle
  echo "coverage: starting $(basename "$list" .f)"
  run_unit "$list" &
done
wait

# Run the top-level cases of the one-band build, or those named in TOP_CASES
if [ "$top" = yes ] && [ -x "$out/top/obj/bbp_tb" ]; then
  for file in dv/tests/cases/*.case; do
    grep -qE '^build +one *$' "$file" || continue
    grep -qE '^suite +long *$' "$file" && continue
    name=$(basename "$file" .case)
    if [ -n "${TOP_CASES:-}" ] && ! [[ " $TOP_CASES " == *" $name "* ]]; then continue; fi
    throttle
    echo "coverage: starting top-level $name"
    run_case "$file" &
  done
  wait
fi

# Merge the data and annotate the sources
data=("$out"/data/*.dat)
if [ ! -e "${data[0]}" ]; then
  echo "coverage FAIL: no run wrote coverage data"
  exit 1
fi

# Add the cover data that the top-level CI runs wrote on every build
shopt -s nullglob
top_data=("${TOP_BUILD:-build/top}"/top_*/cov/*.dat)
shopt -u nullglob
echo "coverage: merging ${#data[@]} data files and ${#top_data[@]} from the top-level runs"
verilator_coverage --write "$out/merged.dat" "${data[@]}" "${top_data[@]}" >"$out/merge.log" 2>&1
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1

# List the RTL compiled by runs that wrote data and the RTL that must be measured
for file in "${data[@]}"; do
  name=$(basename "$file" .dat)
  case "$name" in
    top_*) cat "$out"/top/obj/*__ver.d ;;
    *) cat "$out/$name"/obj/*__ver.d ;;
  esac
done | tr ' ' '\n' | sed "s|^$root/||" | grep -E '^rtl/.*\.sv$' | sort -u >"$out/built.txt"
grep -hE '^rtl/.*\.sv$' rtl/bbp_files.f rtl/bbp_sva.f | sort -u >"$out/expected.txt"

# Report per file and compare with the target
python3 dv/scripts/coverage_report.py "$out/merged.dat" dv/coverage/exclusions.txt \
  --built "$out/built.txt" --expected "$out/expected.txt" --gaps "$out/gaps.txt" --covers
