#!/usr/bin/env bash
# Coverage merge and report
set -u
if [ $# -lt 2 ]; then
  echo "usage: dv/scripts/run_coverage.sh BUILD_DIR UNIT_TEST ... BUILD/CASE ..." >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
build=$(cd "$1" && pwd)
shift
out=$build/coverage
mkdir -p "$out"
rm -f "$out"/*.dat "$out"/*.txt

# Find the coverage data
data=()
objects=()
missing=0
for item in "$@"; do
  case "$item" in
    */*)
      file=$build/top/top_${item%%/*}/cov/${item#*/}.dat
      obj=$build/top/top_${item%%/*}/obj
      ;;
    *)
      file=$build/units/$item/coverage.dat
      obj=$build/units/$item/obj
      ;;
  esac
  if [ ! -s "$file" ]; then
    # Skip listed known failures
    # A failing case stops before it writes its data.
    if [[ "$item" == */* ]] && grep -qE "^${item#*/}( |$)" dv/known_failures.txt; then
      echo "coverage: no data from $item, a listed known failure"
      continue
    fi
    echo "coverage: no data from $item (expected $file)"
    missing=$((missing + 1))
    continue
  fi
  data+=("$file")
  objects+=("$obj")
done
echo "coverage: ${#data[@]} data files, $missing missing"
if [ "$missing" -gt 0 ] || [ "${#data[@]}" -eq 0 ]; then
  echo "coverage FAIL: $missing runs wrote no coverage data"
  exit 1
fi

# Merge and annotate
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  { echo "coverage FAIL: merge failed, see $out/merge.log"; exit 1; }
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1

# List built and expected RTL
for obj in $(printf '%s\n' "${objects[@]}" | sort -u); do
  if grep -q -- '--coverage-line' "$obj"/*__verFiles.dat 2>/dev/null; then
    cat "$obj"/*__ver.d
  fi
done | tr ' ' '\n' | sed "s|^$root/||" | grep -E '^rtl/.*\.sv$' | sort -u >"$out/built.txt"
grep -hE '^rtl/.*\.sv$' rtl/bbp_files.f rtl/bbp_sva.f | sort -u >"$out/expected.txt"

# Report against the target
python3 dv/scripts/coverage_report.py "$out/merged.dat" dv/coverage/exclusions.txt \
  --built "$out/built.txt" --expected "$out/expected.txt" --gaps "$out/gaps.txt" --covers \
  --known-misses dv/coverage/known_misses.txt
