#!/usr/bin/env bash
# Large build hierarchical synthesis
set -euo pipefail

out=${1:-build/synth}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
mkdir -p "$out"
out=$(realpath "$out")

# Unpack the slow-corner libraries
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_cache=/tmp/bbp_asap7_lib
mkdir -p "$lib_cache"
libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  lib=$lib_cache/asap7sc7p5t_$group.lib
  if [ ! -s "$lib" ]; then
    zcat "$lib_dir/asap7sc7p5t_$group.lib.gz" >"$lib.$$.tmp"
    mv "$lib.$$.tmp" "$lib"
  fi
  libs="$libs $lib"
done
export SYNTH_LIBS=${libs# }
export SYNTH_MACRO_LIBS="$(ls "$lib_dir"/fake*.lib | tr '\n' ' ')"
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

# Synthesize each distinct unit
# Slice 0 stands for every slice, because the slices differ only in their index.
python3 - "$out/units.json" >"$out/units.txt" <<'PY'
import json, re, sys
top = json.load(open(sys.argv[1]))["modules"]["bbp_top"]["cells"]
first = {}
for name in sorted(top, key=lambda n: [int(t) if t.isdigit() else t for t in re.split(r"(\d+)", n)]):
    first.setdefault(top[name]["type"].split("$")[0], top[name]["type"])
for definition in sorted(first, key=lambda d: d != "bbp_acq"):
    print(definition, first[definition])
PY

# Fingerprint each unit
# Source lines and design-wide name counters are left out, so a unit keeps its fingerprint when
# only other units change.
python3 - "$out/design.il" "$out/units.txt" syn/synth.tcl "$SYNTH_PERIOD" >"$out/fingerprints.txt" <<'PY'
import hashlib, re, sys
design, units, script, period = sys.argv[1:]
modules = {}
name = None
for line in open(design):
    if line.startswith("module "):
        name, body = line.split()[1][1:], []
    if name is not None:
        body.append(re.sub(r"\.sv:[0-9.\-]+", ".sv", line))
        if line.rstrip() == "end":
            modules[name] = "".join(body)
            name = None
common = open(script, "rb").read() + period.encode()
for line in open(units):
    definition, module = line.split()
    scope = module.split("$", 1)[1]
    numbers = {}
    digest = hashlib.sha256(common)
    for key in sorted(modules):
        own = key.split("$", 1)[1] if "$" in key else key
        if key == module or own.startswith(scope + "."):
            text = re.sub(r"\$([0-9]+)",
                          lambda found: "$%d" % numbers.setdefault(found.group(1), len(numbers)),
                          modules[key])
            digest.update(text.encode())
    print(definition, digest.hexdigest())
PY

# Synthesize one unit
synthesize() {
  local definition=$1 module=$2 start fingerprint
  mkdir -p "$out/$definition"
  fingerprint=$(awk -v unit="$definition" '$1 == unit {print $2}' "$out/fingerprints.txt")
  if [ -n "${SYNTH_REUSE:-}" ] && [ -s "$out/$definition/netlist.v" ] &&
    [ "$(cat "$out/$definition/fingerprint" 2>/dev/null)" = "$fingerprint" ]; then
    echo "synth: $definition reusing its netlist, its RTL is unchanged"
    return 0
  fi
  if [[ " ${SYNTH_KEEP:-} " == *" $definition "* ]] && [ -s "$out/$definition/netlist.v" ]; then
    echo "synth: $definition KEEPS A NETLIST OF OTHER RTL, its fingerprint differs"
    return 0
  fi
  rm -f "$out/$definition/fingerprint"
  echo "synth: $definition started"
  start=$(date +%s)
  SYNTH_OUT=$out/$definition SYNTH_MODULE=$module SYNTH_NAME=$definition TMPDIR=/tmp \
    timeout "${SYNTH_TIMEOUT:-7200}" yosys -q -l "$out/$definition/synth.log" -c syn/synth.tcl \
    >/dev/null || {
    echo "synth: $definition FAILED after $(($(date +%s) - start)) s"
    return 1
  }
  echo "$fingerprint" >"$out/$definition/fingerprint"
  echo "synth: $definition synthesized in $(($(date +%s) - start)) s"
}
export -f synthesize
export out
xargs -P "${SYNTH_JOBS:-2}" -L 1 bash -c 'synthesize "$0" "$1"' <"$out/units.txt"

# Bind the top
python3 syn/bind_top.py "$out/units.json" "$out"

# Time the whole top
echo "synth: static timing of the whole top, log in $out/sta.log"
TMPDIR=/tmp timeout "${STA_TIMEOUT:-7200}" sta -no_init -exit syn/sta_top.tcl >"$out/sta.log" 2>&1 || {
  echo "synth: static timing FAILED"
  tail -n 20 "$out/sta.log"
  exit 1
}
grep -q '^sta: done' "$out/sta.log" || {
  echo "synth: timing report incomplete"
  exit 1
}

# Count cells per unit
echo "synth: large build at the slow corner, $SYNTH_PERIOD ps core clock"
printf 'synth: %-14s %6s %9s %8s %7s\n' unit copies cells flops macros
awk '/^unit/ {print $2, NF - 2}' "$out/boundaries.txt" | {
  total_cells=0 total_flops=0 total_macros=0
  while read -r definition copies; do
    stat=$out/$definition/stat.txt
    cells=$(awk '$NF == "cells" {print $1; exit}' "$stat")
    flops=$(awk '$NF ~ /^(DFF|ASYNC_DFF|DHL|DLL)/ {n += $1} END {print n + 0}' "$stat")
    macros=$(awk '$NF ~ /^fake/ {n += $1} END {print n + 0}' "$stat")
    printf 'synth: %-14s %6d %9d %8d %7d\n' "$definition" "$copies" "$cells" "$flops" "$macros"
    total_cells=$((total_cells + copies * cells))
    total_flops=$((total_flops + copies * flops))
    total_macros=$((total_macros + copies * macros))
  done
  printf 'synth: %-14s %6s %9d %8d %7d\n' total "" "$total_cells" "$total_flops" "$total_macros"
}
grep -E '^(sta:|clock|all paths|crossing|ports|boundary|tns)' "$out/sta.log"
