#!/usr/bin/env bash
# Acquisition hit count over seeds
set -euo pipefail

jobs=${JOBS:-5}
build=${BUILD:-build/acq/long}
first=1001
seeds=50
target=48
per_job=$(( (seeds + jobs - 1) / jobs ))

echo "building long_acq into ${build}"
mkdir -p "${build}"
verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -j "${BUILD_JOBS:-2}" \
  --top-module tb_acq -f dv/units/acq/long_acq.f --Mdir "${build}/obj" -o tb_acq_long \
  > "${build}/build.log" 2>&1

for (( j = 0; j < jobs; j++ )); do
  start=$(( first + j * per_job ))
  count=$(( per_job < first + seeds - start ? per_job : first + seeds - start ))
  (( count > 0 )) || continue
  echo "job ${j}: seeds ${start} to $(( start + count - 1 ))"
  "${build}/obj/tb_acq_long" +verilator+rand+reset+2 +verilator+seed+1 \
    +acq_first_seed=${start} +acq_seeds=${count} +acq_work="${build}/job${j}" \
    > "${build}/job${j}.log" 2>&1 &
done
wait || true

hits=0
runs=0
ideal=0
checks_passed=0
checks_failed=0
for log in "${build}"/job*.log; do
  line=$(grep -E '^hits [0-9]+ of [0-9]+' "${log}" | tail -1 || true)
  if [[ -z "${line}" ]]; then
    echo "no result in ${log}"
    checks_failed=$(( checks_failed + 1 ))
    continue
  fi
  hits=$(( hits + $(echo "${line}" | awk '{print $2}') ))
  runs=$(( runs + $(echo "${line}" | awk '{print $4}') ))
  line=$(grep -E '^ideal hits [0-9]+ of [0-9]+' "${log}" | tail -1 || true)
  if [[ -z "${line}" ]]; then
    echo "no ideal search result in ${log}"
    checks_failed=$(( checks_failed + 1 ))
  else
    ideal=$(( ideal + $(echo "${line}" | awk '{print $3}') ))
  fi
  checks_passed=$(( checks_passed + $(grep -c '^PASS' "${log}" || true) ))
  checks_failed=$(( checks_failed + $(grep -c '^FAIL' "${log}" || true) ))
  grep -E ': miss$' "${log}" || true
done

echo "hits ${hits} of ${runs} at 40 dB-Hz (target ${target} of ${seeds}), ideal search ${ideal} of ${runs}"

# Summarize the refined estimates
python3 - "${build}"/job*.log <<'PY'
import re
import sys

phase_errors, doppler_errors = [], []
for path in sys.argv[1:]:
    doppler, truth = {}, {}
    for line in open(path, encoding="ascii", errors="replace"):
        found = re.match(r"acq_model: seed (\d+) C/N0 \S+ dB-Hz Doppler (\S+) Hz", line)
        if found:
            doppler[int(found.group(1))] = float(found.group(2))
        found = re.match(r"seed (\d+): design bin .* truth bin \S+ phase (\S+)", line)
        if found:
            truth[int(found.group(1))] = float(found.group(2))
        found = re.match(r"seed (\d+): refined phase design (\S+) NumPy \S+, refined Doppler "
                         r"design (\S+)", line)
        if found:
            seed = int(found.group(1))
            phase_errors.append((float(found.group(2)) - truth[seed] + 8192) % 16384 - 8192)
            doppler_errors.append(float(found.group(3)) * 250.0 - doppler[seed])
if phase_errors:
    for name, unit, values in (("code phase", "sample", phase_errors),
                               ("Doppler", "Hz", doppler_errors)):
        rms = (sum(v * v for v in values) / len(values)) ** 0.5
        print(f"refined {name} error over {len(values)} seeds: RMS {rms:.3f} {unit}, "
              f"largest {max(abs(v) for v in values):.3f} {unit}")
else:
    print("no refined values found in the logs")
PY
passed=${checks_passed}
failed=${checks_failed}
if (( runs == seeds && hits >= target )); then
  passed=$(( passed + 1 ))
else
  echo "FAIL hit count below the target"
  failed=$(( failed + 1 ))
fi
echo "${passed} passed, ${failed} failed"
(( failed == 0 ))
