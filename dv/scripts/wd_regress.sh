#!/usr/bin/env bash
# ============================================================================
# wd_regress.sh  Random tests and tracker unit bench over many seeds
# ============================================================================
# Usage: dv/scripts/wd_regress.sh [seeds] [first-seed]
# BUILD selects the build folder and REGRESS_JOBS the number of runs at once.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

seeds=${1:-200}
first=${2:-1}
build=${BUILD:-$root/build}/regress
jobs=${REGRESS_JOBS:-$(nproc)}
test_timeout=${TEST_TIMEOUT:-900}
mkdir -p "$build"

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

# Each build script also runs its own default seed, which must pass
if ! BUILD_DIR="$build/tb" JOBS=${JOBS:-2} BUILD_PARALLEL=1 bash dv/tb/run.sh random_quiet; then
  echo "REGRESS FAIL top-level build or seed 1 of random_quiet"
  exit 1
fi
if ! bash dv/unit/rvt/run.sh "$build/unit"; then
  echo "REGRESS FAIL tracker unit bench build or seed 1"
  exit 1
fi

# ----------------------------------------------------------------------------
# One run
# ----------------------------------------------------------------------------

run_one() {
  local kind=$1 seed=$2 log binary status
  mkdir -p "$build/logs/$kind"
  log=$build/logs/$kind/$seed.log
  case $kind in
    random_stream | random_quiet)
      binary=$build/tb/tb_111/tb
      timeout "$test_timeout" "$binary" +TEST="$kind" +SEED="$seed" >"$log" 2>&1
      status=$?
      if [[ $status -eq 0 ]] && grep -q "^TEST $kind PASS" "$log" &&
         ! grep -q "Assertion failed" "$log"; then
        echo "SEED $kind $seed PASS"
      else
        echo "SEED $kind $seed FAIL exit $status (see $log)"
      fi
      ;;
    unit_full | unit_reduced)
      binary=$build/unit/${kind#unit_}/obj/wd_rvt_tb
      timeout "$test_timeout" "$binary" +TEST=all +SEED="$seed" >"$log" 2>&1
      status=$?
      if [[ $status -eq 0 ]] && grep -q "^SUMMARY 0 errors" "$log" &&
         ! grep -q "^TEST .* FAIL" "$log" && ! grep -q "Assertion failed" "$log"; then
        echo "SEED $kind $seed PASS"
      else
        echo "SEED $kind $seed FAIL exit $status (see $log)"
      fi
      ;;
  esac
}
export -f run_one
export build test_timeout

# ----------------------------------------------------------------------------
# All runs
# ----------------------------------------------------------------------------

results=$build/results.txt
for kind in random_stream random_quiet unit_full unit_reduced; do
  for ((seed = first; seed < first + seeds; seed++)); do
    echo "$kind $seed"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' | tee "$results"

total=$(grep -c "^SEED " "$results")
failed=$(grep -c "^SEED .* FAIL" "$results")
expected=$((4 * seeds))
echo "REGRESS $((total - failed)) of $expected runs passed, $failed failed"
grep "^SEED .* FAIL" "$results" | sort -k2,2 -k3,3n
if [[ $failed -ne 0 || $total -ne $expected ]]; then
  exit 1
fi
exit 0
