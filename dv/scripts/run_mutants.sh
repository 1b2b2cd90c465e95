#!/usr/bin/env bash
# Mutant runner
set -u
mode=all
case "${1:-}" in
  --list | --one | --report) mode=${1#--}; shift ;;
esac
out=${1:-build/mutants}
root=$(pwd)
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled_units.txt
waivers=dv/mutants/waivers.txt
[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
[ -f "$enabled" ] || { echo "mutants: no list of enabled units $enabled"; exit 1; }

# Run one mutant
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy" 2>/dev/null
  # Find the drawn line
  # Edits may have moved the line, so it is also looked up by its text.
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if line > len(lines) or lines[line - 1].strip() != old:
    matches = [n for n, text in enumerate(lines, start=1) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    line = matches[0]
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "line gone" >"$copy/verdict"
    return
  fi
  local list
  list=$(ls "$copy"/dv/units/*/"$test".f 2>/dev/null | head -n 1)
  if [ -z "$list" ]; then
    echo "no test" >"$copy/verdict"
    return
  fi
  (cd "$copy" && bash dv/scripts/run_units.sh build/units 1 "${list#"$copy"/}" >mutant.log 2>&1)
  local status=$?
  if grep -q "build failed" "$copy"/build/units/"$test"/result 2>/dev/null; then
    echo "build error" >"$copy/verdict"
  elif [ $status -ne 0 ]; then
    echo "killed" >"$copy/verdict"
  else
    echo "survived" >"$copy/verdict"
  fi
}

# Read the mutants of enabled units
ids=()
declare -A rows tests
while IFS=$'\t' read -r id unit file line kind old new test; do
  [ "$id" = "id" ] && continue
  grep -qx "$unit" "$enabled" || continue
  ids+=("$id")
  tests[$id]=$test
  rows[$id]="$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test"
done <"$table"
if [ "$mode" = list ]; then
  for id in "${ids[@]}"; do echo "$id:${tests[$id]}"; done
  exit 0
fi
mkdir -p "$out"

# Run one mutant for make
if [ "$mode" = one ]; then
  id=$2
  [ -n "${rows[$id]:-}" ] || { echo "mutants: $id is not an enabled mutant"; exit 1; }
  IFS=$'\t' read -r file line old new test <<<"${rows[$id]}"
  echo "mutants: starting $id against $test"
  start=$SECONDS
  run_mutant "$id" "$file" "$line" "$old" "$new" "$test"
  echo "mutants: $id $(cat "$out/$id/verdict"), $((SECONDS - start)) s"
  exit 0
fi

# Run every mutant
if [ "$mode" = all ]; then
  jobs=${JOBS:-$(nproc)}
  running=0
  for id in "${ids[@]}"; do
    IFS=$'\t' read -r file line old new test <<<"${rows[$id]}"
    run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
    running=$((running + 1))
    if [ "$running" -ge "$(( (jobs + 1) / 2 ))" ]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
fi

# Tally the verdicts
killed=0
survived=0
waived=0
broken=0
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "no verdict")
  if [ "$verdict" = "survived" ] && grep -qE "^$id\b" "$waivers" 2>/dev/null; then
    verdict="survived (waived)"
    waived=$((waived + 1))
  elif [ "$verdict" = "survived" ]; then
    survived=$((survived + 1))
  elif [ "$verdict" = "killed" ]; then
    killed=$((killed + 1))
  else
    broken=$((broken + 1))
  fi
  echo "mutant $id: $verdict"
done
echo "mutants: ${#ids[@]} run, $killed killed, $survived survived, $waived waived, $broken not run"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
