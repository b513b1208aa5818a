#!/usr/bin/env bash
# ============================================================================
# run.sh  Build the top-level testbench and run its tests
# ============================================================================
# Usage: dv/tb/run.sh [build-dir] [test[@combo]...]
# A combo is TRACK_ALL_GPRS, STACK_CACHE and FED as three digits (default
# 111). Without tests the default suite runs. RTL_DIR selects another rtl/
# tree (mutant runs) and BUILD_DIR the build folder. Each test prints one
# verdict line, and the script exits non-zero on any failure.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

rtl_dir=${RTL_DIR:-rtl}
build_dir=${BUILD_DIR:-build/dv2}
if [[ $# -gt 0 && ( -d "$1" || "$1" == */* ) ]]; then
  build_dir=$1
  shift
fi
test_timeout=${TEST_TIMEOUT:-300}
jobs=${JOBS:-2}
# The generated model is large, so it is compiled at low optimization
opt_fast=${OPT_FAST:--O1}
opt_slow=${OPT_SLOW:--O0}

# ----------------------------------------------------------------------------
# Default suite
# ----------------------------------------------------------------------------
full_tests="programs programs_measure random_stream random_quiet csrrw_sp_trap
  recover_sp_unknown four_sp_updates reset_traffic early_stack_d6 snoop_stress
  sfence_remap l2_error_fill fed_overflow_recover snoop_burst throughput
  lrsc_migration amo_after_store amo_start_grant evict_then_miss forward_bytes
  misaligned_cross page_faults store_load_replay snoop_replay
  early_over_misaligned_store dcache_hit_latency snoop_migrating_early
  lq_order_four lq_order_eight upgrade_race p2_upgrade_victim p3_store_victim
  p6_downgrade_putm migration_progress wrong_side_snoops snoop_migrating_claimed
  forward_window tlb_regimes sfence_forms page_fault_kinds amo_misaligned nc_errors
  replay_stale_base va_canonical"
smoke_tests="random_quiet@110 early_stack_d6@101 random_quiet@100
  four_sp_updates@011 random_quiet@010 csrrw_sp_trap@001 random_quiet@000"

if [[ $# -eq 0 ]]; then
  set -- $full_tests $smoke_tests
fi

# ----------------------------------------------------------------------------
# Build one combination
# ----------------------------------------------------------------------------
# The file list is used as the RTL tree gives it. The miss-handling unit is
# added when the list does not name it yet.
build_combo() {
  local combo=$1
  local mdir=$build_dir/tb_$combo
  local binary=$mdir/tb
  local extra=()
  if ! grep -q 'wd_mhu\.sv' "$rtl_dir/wd_lsu.f"; then
    for file in wd_mhu_pkg.sv wd_mhu_wb.sv wd_mhu_snoop.sv wd_mhu_mshr.sv wd_mhu.sv; do
      [[ -f $rtl_dir/mhu/$file ]] && extra+=("$rtl_dir/mhu/$file")
    done
  fi
  if [[ -x $binary && -f $mdir/rtl_dir && "$(cat "$mdir/rtl_dir")" == "$rtl_dir" ]] &&
     [[ -z $(find "$rtl_dir" dv/tb dv/model -newer "$binary" -type f 2>/dev/null | head -1) ]]; then
    return 0
  fi
  mkdir -p "$mdir"
  echo "build $combo from $rtl_dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SIDEEFFECT \
      --top-module wd_tb_top -Mdir "$mdir" -j "$jobs" \
      -MAKEFLAGS "OPT_FAST=$opt_fast OPT_SLOW=$opt_slow OPT_GLOBAL=-O1" \
      -GTRACK_ALL_GPRS="${combo:0:1}" -GSTACK_CACHE="${combo:1:1}" -GFED="${combo:2:1}" \
      -F "$rtl_dir/wd_lsu.f" "${extra[@]}" -F dv/checkers/wd_checkers.f -F dv/tb/wd_tb.f -o tb >"$mdir/build.log" 2>&1; then
    echo "build $combo failed, see $mdir/build.log"
    return 1
  fi
  echo "$rtl_dir" >"$mdir/rtl_dir"
}

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
failed=0
declare -A built

# Build every combination the tests need, BUILD_PARALLEL at a time
mkdir -p "$build_dir"
combos=$(for spec in "$@"; do [[ $spec == *@* ]] && echo "${spec#*@}" || echo 111; done | sort -u)
running=0
for combo in $combos; do
  ( build_combo "$combo" >"$build_dir/build_$combo.out" 2>&1; echo $? >"$build_dir/build_$combo.rc" ) &
  running=$((running + 1))
  if [[ $running -ge ${BUILD_PARALLEL:-4} ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
for combo in $combos; do
  cat "$build_dir/build_$combo.out"
  if [[ "$(cat "$build_dir/build_$combo.rc")" == 0 ]]; then built[$combo]=ok; else built[$combo]=bad; fi
done

for spec in "$@"; do
  name=${spec%@*}
  combo=111
  [[ $spec == *@* ]] && combo=${spec#*@}
  label=$name
  [[ $combo != 111 ]] && label=$name@$combo
  if [[ -z ${built[$combo]:-} ]]; then
    if build_combo "$combo"; then built[$combo]=ok; else built[$combo]=bad; fi
  fi
  if [[ ${built[$combo]} != ok ]]; then
    echo "TEST $label FAIL build of $combo failed"
    failed=1
    continue
  fi
  log=$build_dir/tb_$combo/$name.log
  start=$(date +%s.%N)
  timeout "$test_timeout" "$build_dir/tb_$combo/tb" +TEST="$name" >"$log" 2>&1
  status=$?
  seconds=$(echo "$(date +%s.%N) - $start" | bc)
  verdict=$(grep -E "^TEST $name (PASS|FAIL)" "$log" | tail -1)
  if [[ $combo == 111 ]]; then
    grep -E '^MEASURE ' "$log"
  else
    grep -E '^MEASURE ' "$log" | sed "s/^MEASURE \([^ ]*\)/MEASURE \1@$combo/"
  fi
  if [[ -z $verdict ]]; then
    reason=$(grep -m1 -E '^%Error|Assertion failed' "$log" | cut -c1-200)
    echo "TEST $label FAIL no verdict, exit $status ${reason:-} (see $log)"
    failed=1
  elif [[ $verdict == *" PASS"* && $status -eq 0 ]]; then
    printf 'TEST %s PASS (%.1f s)\n' "$label" "$seconds"
  elif [[ $verdict == *" PASS"* ]]; then
    echo "TEST $label FAIL exit $status after a pass verdict (see $log)"
    failed=1
  else
    echo "TEST $label FAIL ${verdict#TEST $name FAIL }"
    failed=1
  fi
done
exit $failed
