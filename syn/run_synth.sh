#!/usr/bin/env bash
# Large build hierarchical synthesis
set -euo pipefail

out=${1:-build/synth}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")
start_run=$(date +%s)

# Unpack the slow-corner libraries
source syn/slow_libs.sh
export SYNTH_PERIOD=2715 SYNTH_OUT=$out STA_OUT=$out SDC_FILE=$(pwd)/syn/constraints.sdc

# Swap in the macro wrappers
{
  grep '^-G' rtl/bbp_large.f
  sed 's|^rtl/lib/bbp_ram_|syn/lib/bbp_ram_|' rtl/bbp_files.f
} >"$out/files.f"
export SYNTH_FILE_LIST=$out/files.f

# Find the unit boundaries
echo "synth: elaborating the large build with its hierarchy, log in $out/elab.log"
TMPDIR=/tmp yosys -q -l "$out/elab.log" -y syn/elab_units.py >"$out/elab.out" 2>&1
grep '^elab:' "$out/elab.out"
export SYNTH_RTLIL=$out/design.il

# List the distinct units
# Slice 0 stands for every slice, because the slices differ only in their index, and the top binds
# each slice's own port elements. Inside a split unit every instance of a child takes the one
# netlist, so the instances must be identical. Units are listed largest first so that the longest
# runs start first.
python3 - "$out/units.json" "$out/design.il" syn/synth.tcl "$SYNTH_PERIOD" >"$out/units.txt" <<'PY'
import hashlib, json, re, sys
units_json, design, script, period = sys.argv[1:]
modules = json.load(open(units_json))["modules"]

# Walk the unit tree
def is_unit(cell):
    return "$bbp_top." in cell["type"]

instances = []
def walk(module, depth):
    for cell in modules[module]["cells"].values():
        if is_unit(cell):
            children = [c["type"] for c in modules[cell["type"]]["cells"].values() if is_unit(c)]
            instances.append((cell["type"], depth, children))
            walk(cell["type"], depth + 1)
walk("bbp_top", 0)

# Read the elaborated modules
# Source lines and design-wide name counters are left out, so a unit keeps its fingerprint when
# only other units change.
texts = {}
name = None
for line in open(design):
    if line.startswith("module "):
        name, body = line.split()[1][1:], []
    if name is not None:
        body.append(re.sub(r"\.sv:[0-9.\-]+", ".sv", line))
        if line.rstrip() == "end":
            texts[name] = "".join(body)
            name = None

# Fingerprint each instance
# The instance's own scope is left out too, so identical instances match.
common = open(script, "rb").read() + period.encode()
# A split unit's size leaves out its children.
def fingerprint(module, children):
    scope = module.split("$", 1)[1]
    inner = tuple(child.split("$", 1)[1] + "." for child in children)
    numbers = {}
    digest = hashlib.sha256(common)
    size = 0
    for key in sorted(texts):
        own = key.split("$", 1)[1] if "$" in key else key
        if key == module or own.startswith(scope + "."):
            text = re.sub(r"\$([0-9]+)",
                          lambda found: "$%d" % numbers.setdefault(found.group(1), len(numbers)),
                          texts[key].replace(scope, "<unit>"))
            digest.update(text.encode())
            if not (own + ".").startswith(inner):
                size += len(text)
    return digest.hexdigest(), size

def natural(text):
    return [int(t) if t.isdigit() else t for t in re.split(r"(\d+)", text)]

first = {}
for module, depth, children in sorted(instances, key=lambda item: natural(item[0])):
    definition = module.split("$")[0]
    digest, size = fingerprint(module, children)
    if definition in first:
        if depth > 0 and digest != first[definition][1]:
            sys.exit(f"synth: {module} differs from {first[definition][0]}, so it needs its own unit")
        continue
    first[definition] = (module, digest, size, children)
for definition, (module, digest, size, children) in sorted(first.items(),
                                                           key=lambda item: -item[1][2]):
    print(definition, module, digest, *children)
PY

# Synthesize one unit
# A split unit keeps its children as black boxes named after their definitions.
synthesize() {
  local definition=$1 module=$2 fingerprint=$3 start
  shift 3
  mkdir -p "$out/$definition"
  if [ -n "${SYNTH_REUSE:-}" ] && [ -s "$out/$definition/netlist.v" ] &&
    [ "$(cat "$out/$definition/fingerprint" 2>/dev/null)" = "$fingerprint" ]; then
    echo "synth: $definition reusing its netlist, its RTL is unchanged"
    rm -f "$out/$definition/kept"
    return 0
  fi
  if [[ " ${SYNTH_KEEP:-} " == *" $definition "* ]] && [ -s "$out/$definition/netlist.v" ]; then
    echo "synth: $definition KEEPS A NETLIST OF OTHER RTL, its fingerprint differs"
    touch "$out/$definition/kept"
    return 0
  fi
  rm -f "$out/$definition/fingerprint" "$out/$definition/kept"
  echo "synth: $definition started"
  start=$(date +%s)
  SYNTH_OUT=$out/$definition SYNTH_MODULE=$module SYNTH_NAME=$definition SYNTH_CHILDREN="$*" \
    TMPDIR=/tmp timeout "${SYNTH_TIMEOUT:-7200}" yosys -q -l "$out/$definition/synth.log" \
    -c syn/synth.tcl >/dev/null || {
    echo "synth: $definition FAILED after $(($(date +%s) - start)) s"
    return 1
  }
  echo "$fingerprint" >"$out/$definition/fingerprint"
  echo "synth: $definition synthesized in $(($(date +%s) - start)) s"
}
export -f synthesize
export out
xargs -P "${SYNTH_JOBS:-2}" -L 1 bash -c 'synthesize "$@"' synthesize <"$out/units.txt" || {
  echo "synth: FAILED, a unit did not synthesize"
  exit 1
}

# Bind the top
python3 syn/bind_top.py "$out/units.json" "$out"

# Time the whole top
# The whole top takes about two hours, most of it in the boundary searches.
echo "synth: static timing of the whole top, log in $out/sta.log"
rm -f "$out/timing.txt"
TMPDIR=/tmp timeout "${STA_TIMEOUT:-14400}" openroad -no_init -threads "${SYNTH_JOBS:-2}" -exit \
  syn/sta_top.tcl >"$out/sta.log" 2>&1 || {
  echo "synth: static timing FAILED"
  tail -n 20 "$out/sta.log"
  exit 1
}

# Count cells per unit
# A split unit's instances of its children are not counted as its cells.
echo "synth: large build at the slow corner, $SYNTH_PERIOD ps core clock"
printf 'synth: %-18s %6s %9s %8s %7s\n' unit copies cells flops macros
awk '/^unit/ {print $2, NF - 2}' "$out/boundaries.txt" | {
  total_cells=0 total_flops=0 total_macros=0
  while read -r definition copies; do
    stat=$out/$definition/stat.txt
    children=$(awk -v unit="$definition" '$1 == unit {print NF - 3}' "$out/units.txt")
    cells=$(awk -v children="$children" '$NF == "cells" {print $1 - children; exit}' "$stat")
    flops=$(awk '$NF ~ /^(DFF|ASYNC_DFF|DHL|DLL)/ {n += $1} END {print n + 0}' "$stat")
    macros=$(awk '$NF ~ /^fake/ {n += $1} END {print n + 0}' "$stat")
    printf 'synth: %-18s %6d %9d %8d %7d\n' "$definition" "$copies" "$cells" "$flops" "$macros"
    total_cells=$((total_cells + copies * cells))
    total_flops=$((total_flops + copies * flops))
    total_macros=$((total_macros + copies * macros))
  done
  printf 'synth: %-18s %6s %9d %8d %7d\n' total "" "$total_cells" "$total_flops" "$total_macros"
}

# Judge the timing report
# Every line must parse, and every slack after buffering must be positive or zero. Port groups and boundaries may
# have no path between registers, but the clocks, the crossing and the whole top must show one.
verdict=$(awk '
  /^(clock|crossing|ports|boundary|all paths|synthesized,) .* -?[0-9.]+ ps depth +[0-9]+ / {
    for (i = NF - 1; i >= 1; i--) if ($(i + 1) == "ps") slack = $i + 0
    if ($1 != "synthesized," && slack < 0) { print "negative slack: " $0; bad = 1 }
    if ($1 == "all") whole = 1
    if ($1 == "clock") clocks++
    if ($1 == "crossing") crossings++
    next
  }
  /^(ports|boundary) .* no paths$/ { next }
  /^failing endpoints [0-9]+$/ { failing = $3; counted = 1; if ($3 > 0) bad = 1; next }
  /^tns -?[0-9.]+$/ { next }
  /^done$/ { done = 1; next }
  { print "unparsed line: " $0; bad = 1 }
  END {
    if (!done) { print "report incomplete"; bad = 1 }
    if (!whole || clocks != 2 || crossings != 2 || !counted) { print "report section missing"; bad = 1 }
    print bad ? "FAILED" : "met"
  }' "$out/timing.txt" 2>&1) || verdict="FAILED, $out/timing.txt unreadable"
sed 's/^/synth: /' "$out/timing.txt" 2>/dev/null || true

# Refuse a result with netlists of other RTL
for definition in $(awk '{print $1}' "$out/units.txt"); do
  if [ -e "$out/$definition/kept" ]; then
    verdict="$definition is timed with a netlist of other RTL (SYNTH_KEEP)"$'\n'FAILED
  fi
done
echo "synth: finished in $(($(date +%s) - start_run)) s"
if [ "${verdict##*$'\n'}" != met ]; then
  echo "$verdict" | sed 's/^/synth: /'
  echo "synth: FAILED, the large build misses timing at $SYNTH_PERIOD ps or its report is incomplete"
  exit 1
fi
echo "synth: timing met at $SYNTH_PERIOD ps"
