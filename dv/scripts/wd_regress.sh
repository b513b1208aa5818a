#!/usr/bin/env bash
# ============================================================================
# wd_regress.sh  Random tests and tracker unit bench over many seeds
# ============================================================================
# Usage: dv/scripts/wd_regress.sh [seeds] [first-seed]
# Without a seed count, builds 111 and 000 and the tracker unit bench run 200
# seeds and the other six builds 50. BUILD selects the build folder and
# REGRESS_JOBS the number of runs at once.
# REGRESS_BUILDS lists the builds in the order they run, as TRACK_ALL_GPRS,
# STACK_CACHE and FED digits, with "unit" for the tracker unit bench in both
# tracking builds. REGRESS_TESTS lists the top-level tests. Each test and
# build keeps its results in results_<test>_<build>.txt.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

seeds=${1:-}
first=${2:-1}
build=${BUILD:-$root/build}/regress
jobs=${REGRESS_JOBS:-3}
test_timeout=${TEST_TIMEOUT:-900}
builds=${REGRESS_BUILDS:-111 000 110 101 100 011 010 001 unit}
tests=${REGRESS_TESTS:-random_stream random_quiet random_squash snoop_stress reset_traffic snoop_burst forward_bytes lrsc_progress random_system}
mkdir -p "$build"

# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

# Prints one SEED line with the verdict and the CPU seconds of the run
run_one() {
  local target=$1 kind=$2 seed=$3 log binary status cpu verdict reason=""
  mkdir -p "$build/logs/$target/$kind"
  log=$build/logs/$target/$kind/$seed.log
  if [[ $target == unit ]]; then
    binary=$build/unit/${kind#unit_}/obj/wd_rvt_tb
    verdict="^SUMMARY 0 errors"
  else
    binary=$build/tb/tb_$target/tb
    verdict="^TEST $kind PASS"
  fi

  TIMEFORMAT="%U %S"
  { time timeout "$test_timeout" "$binary" +TEST="${kind/unit_*/all}" +SEED="$seed" >"$log" 2>&1; } 2>"$log.time"
  status=$?
  cpu=$(tail -1 "$log.time" | awk '{ printf "%.1f", $1 + $2 }')

  if [[ $status -eq 124 ]]; then
    reason="timed out after $test_timeout s"
  elif [[ $status -ne 0 ]]; then
    reason="exit $status"
  elif ! grep -q "$verdict" "$log"; then
    reason="no pass verdict"
  elif grep -q "^TEST .* FAIL" "$log"; then
    reason="a unit test failed"
  elif grep -qE "Assertion failed|^%Error" "$log"; then
    reason="assertion failed"
  fi
  if [[ -z $reason ]]; then
    echo "SEED $kind $target $seed PASS $cpu"
  else
    echo "SEED $kind $target $seed FAIL $cpu $reason: $(grep -m1 -E 'Assertion failed|^%Error|ERROR|FAIL' "$log" | cut -c1-160) (see $log)"
  fi
}
export -f run_one
export build test_timeout

# ----------------------------------------------------------------------------
# Builds, one at a time
# ----------------------------------------------------------------------------

# Each build script also runs its own default seed, which must pass
build_target() {
  local target=$1
  if [[ $target == unit ]]; then
    bash dv/unit/rvt/run.sh "$build/unit"
  else
    BUILD_DIR="$build/tb" JOBS=${JOBS:-2} BUILD_PARALLEL=1 TEST_TIMEOUT=$test_timeout \
      bash dv/tb/run.sh "random_quiet@$target"
  fi
}

status=0
for target in $builds; do
  if ! build_target "$target"; then
    echo "REGRESS FAIL build or default seed of $target"
    status=1
  fi
  kinds=$tests
  [[ $target == unit ]] && kinds="unit_full unit_reduced"
  count=${seeds:-50}
  [[ -z $seeds && $target =~ ^(111|000|unit)$ ]] && count=200

  # One results file per test and build, closed by its count
  for kind in $kinds; do
    results=$build/results_${kind}_$target.txt
    for ((seed = first; seed < first + count; seed++)); do
      echo "$target $kind $seed"
    done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"' | tee "$results"
    passed=$(grep -cE "^SEED ([^ ]+ ){3}PASS" "$results")
    failed=$(grep -cE "^SEED ([^ ]+ ){3}FAIL" "$results")
    cpu=$(awk '{ sum += $6 } END { printf "%.0f", sum }' "$results")
    echo "COUNT $kind $target: $passed passed, $failed failed of $count, $cpu CPU s" | tee -a "$results"
    if [[ $failed -ne 0 || $((passed + failed)) -ne $count ]]; then
      echo "REGRESS FAIL $kind $target"
      status=1
    fi
  done
done

for target in $builds; do
  cat "$build"/results_*_"$target".txt | grep "^SEED .* FAIL"
done
if [[ $status -ne 0 ]]; then
  echo "REGRESS FAIL"
else
  echo "REGRESS PASS"
fi
exit $status
