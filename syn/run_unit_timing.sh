#!/usr/bin/env bash
# Unit synthesis and timing
set -euo pipefail

unit=${1:?usage: run_unit_timing.sh <unit|top> [out] [build]}
out=${2:-build/timing/$unit}
build=${3:-large}
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

# Map unit names to modules
case $unit in
  slice) name=bbp_slice module='bbp_slice$bbp_top.g_slice[0].u_slice' ;;
  fe | frontend) name=bbp_frontend module='bbp_frontend$bbp_top.u_frontend' ;;
  ring) name=bbp_ring_bank module='bbp_ring_bank$bbp_top.u_ring' ;;
  rst_sync) name=bbp_rst_sync module='bbp_rst_sync$bbp_top.u_core_rst_sync' ;;
  sched | code | loop | lock | meas | host | acq) name=bbp_$unit module="$name\$bbp_top.u_$unit" ;;
  acq_fft_path) name=bbp_acq_fft_path module='bbp_acq_fft_path$bbp_top.u_acq.u_fft.g_path[0].u_path' ;;
  acq_*) name=bbp_$unit module="$name\$bbp_top.u_acq.u_${unit#acq_}" ;;
  top) name=bbp_top module=bbp_top ;;
  *)
    echo "timing: unknown unit $unit" >&2
    exit 2
    ;;
esac

# Unpack the slow-corner libraries
mkdir -p "$out"
source syn/slow_libs.sh

# Swap in the macro wrappers
file_list=$(realpath "$out")/files.f
{
  grep '^-G' "rtl/bbp_$build.f"
  sed 's|^rtl/lib/bbp_ram_|syn/lib/bbp_ram_|' "${BBP_FILES:-rtl/bbp_files.f}"
} >"$file_list"

export SYNTH_OUT=$out SYNTH_MODULE=$module SYNTH_FILE_LIST=$file_list STA_OUT=$out
export SYNTH_NAME=$name
export SYNTH_PERIOD=2715 SAMPLE_PERIOD=21720

# Synthesize unless asked not to
if [ -n "${STA_ONLY:-}" ] && [ -s "$out/netlist.v" ]; then
  echo "timing: $unit reusing $out/netlist.v"
else
  echo "timing: $unit synthesis, log in $out/synth.log"
  start=$(date +%s)
  TMPDIR=/tmp timeout "${SYNTH_TIMEOUT:-7200}" yosys -q -l "$out/synth.log" -c syn/synth.tcl \
    >/dev/null || {
    echo "timing: $unit synthesis FAILED after $(($(date +%s) - start)) s"
    exit 1
  }
  echo "timing: $unit synthesized in $(($(date +%s) - start)) s"
fi
cells=$(awk '$NF == "cells" {print $1; exit}' "$out/stat.txt")

# Time the netlist
echo "timing: $unit static timing, log in $out/sta.log"
TMPDIR=/tmp timeout 1800 openroad -no_init -threads 1 -exit syn/sta.tcl >"$out/sta.log" 2>&1 ||
  {
    echo "timing: $unit static timing FAILED"
    exit 1
  }
slack=$(awk '/^worst slack/ {print $NF; exit}' "$out/sta.log")
reg_slack=$(awk '/^register slack/ {print $NF; exit}' "$out/sta.log")
raw_slack=$(awk '/^synthesized slack/ {print $NF; exit}' "$out/sta.log")
grep -E '^(sta:|path|crossing|worst slack|tns|synthesized slack)' "$out/sta.log"

# Check the crossing report
# A unit with the sample clock must report both directions of its crossing.
if grep -Eq '^ *input +clk_sample *;' "$out/netlist.v"; then
  crossings=$(grep -Ec '^crossing .* slack -?[0-9.]+ ps' "$out/sta.log" || true)
  if [ "$crossings" -ne 2 ]; then
    echo "timing: $unit clock crossing report missing"
    exit 1
  fi
fi
echo "timing: $unit worst setup slack $slack ps (register to register ${reg_slack:-none} ps," \
  "unbuffered ${raw_slack:-none} ps) at $SYNTH_PERIOD ps, $cells cells"
