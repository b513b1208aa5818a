#!/usr/bin/env bash
# ============================================================================
# run.sh  Build the top-level testbench and run its tests
# ============================================================================
# Usage: dv/tb/run.sh [build-dir] [test[@combo]...]
#        dv/tb/run.sh --list
# A combo is TRACK_ALL_GPRS, STACK_CACHE and FED as three digits (default
# 111). A test named name+SEED runs with that seed. Without tests every test
# of the suite runs on all eight builds.
# RTL_DIR selects another rtl/ tree (mutant and gate-level runs), CHECKERS
# another checker file list and BUILD_DIR the build folder. PLUSARGS are
# passed to every test. BUILD_PARALLEL builds run at once, and each runs its
# tests TEST_JOBS at a time (by default the cores shared out between the
# builds).
# Each test prints one verdict line, and the script exits non-zero on any
# failure.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

rtl_dir=${RTL_DIR:-rtl}
checkers=${CHECKERS:-dv/checkers/wd_checkers.f}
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
# Model functions are split at 3,000 statements, because the compiler's time
# grows faster than the length of a function. The split cut the C++ time of
# build 111 by about a seventh and left the run time of its tests unchanged.
split_functions=3000

# ----------------------------------------------------------------------------
# Default suite
# ----------------------------------------------------------------------------
full_tests="programs programs_measure random_stream random_quiet random_squash csrrw_sp_trap
  recover_sp_unknown four_sp_updates reset_traffic early_stack_d6 snoop_stress
  sfence_remap l2_error_fill fed_overflow_recover snoop_burst throughput
  lrsc_migration amo_after_store amo_start_grant evict_then_miss forward_bytes
  misaligned_cross page_faults store_load_replay snoop_replay
  early_over_misaligned_store dcache_hit_latency snoop_migrating_early
  lq_order_four lq_order_eight upgrade_race p2_upgrade_victim p3_store_victim
  p6_downgrade_putm migration_progress wrong_side_snoops snoop_migrating_claimed
  forward_window tlb_regimes sfence_forms page_fault_kinds amo_misaligned nc_errors
  replay_stale_base va_canonical sustained_throughput recovery_branch_commits"
closure_tests="amo_kinds base_restore base_flush sc_paths and_idioms ctrl_writes nc_early wb_snoops atomic_mshr drain_on_fill atomic_on_fill atomic_join_wake"
kill_tests="kill_walk_across_sfence kill_sc_other_line kill_sc_fill_snoops kill_lq_dropped_miss"
recovery_tests="recovery_positions recovery_full_queues recovery_sequences"
atomic_tests="atomic_l2_error"
killmeet_tests="killmeet_start_recover killmeet_start_flush killmeet_store_resolve
  killmeet_claim_snoop killmeet_dtlb_miss"
rules_tests="counter_clear_event buserr_clear_drop ctrl_enable_timing load_error_before_atomic
  fed_overflow_rule"
review_tests="review_walk_end_load review_walk_end_store review_ninth_cross"
review_tests="$review_tests review_squash_l2_error review_squash_snoop review_squash_wait_data"
review_tests="$review_tests review_squash_pregrant review_second_lr"
review_tests="$review_tests review_nc_after_store review_replay_stands review_atomic_claim review_flush_fed"
review_tests="$review_tests review_fence_claim review_wide_ppn review_reset_one_edge"
snoopgap_tests="snoop_gap_sweep amo_release_order"
amospin_tests="amo_spin_progress amo_lookup_flood"
lrsc_tests="lrsc_progress snoop_behind_hold"
# The snoop wait judged from the offer, on the stimulus of snoop_burst and snoop_stress
offer_tests="snoop_burst_offer snoop_stress_offer"
evict_tests="evict_during_hold evict_under_snoops"
loadhold_tests="load_progress"
system_tests="random_system random_system_slow_walk"
# Fill, store and hold progress under snoops
progress_tests="fill_snoop_flood store_snoop_after_ack lr_run_hold"
victim_tests="evict_reserved_line evict_load_held_line"
full_tests="$full_tests $closure_tests $kill_tests $recovery_tests $atomic_tests $killmeet_tests $rules_tests
  $review_tests $snoopgap_tests"
spec_tests="spec_lr_claim spec_lr_alias spec_link_elim spec_holdoff_bounds spec_nc_cross
  spec_nc_misaligned spec_walk_first spec_wb_commit spec_cross_store_snoop spec_overflow_cycle
  spec_bare_high flush_commit_same_cycle holdoff_same_group"
spec_tests="$spec_tests spec_fault_reservation spec_amo_acquire spec_tlbsys_rd spec_squashed_walk
  spec_squash_reservation"
full_tests="$full_tests $spec_tests"
full_tests="$full_tests $offer_tests $amospin_tests $lrsc_tests $evict_tests $loadhold_tests $victim_tests
  $system_tests $progress_tests"
# Seeds that failed in make regress, run on the full build only
seed_tests=$(grep -v '^#' dv/tests/seeds.txt 2>/dev/null)
all_combos="111 110 101 100 011 010 001 000"

# --list prints the default suite, one test a line, without running it
list_only=0
if [[ ${1:-} == --list ]]; then
  list_only=1
  shift
fi
if [[ $# -eq 0 ]]; then
  for combo in $all_combos; do
    for name in $full_tests; do
      if [[ $combo == 111 ]]; then set -- "$@" "$name"; else set -- "$@" "$name@$combo"; fi
    done
  done
  for name in $seed_tests; do set -- "$@" "$name"; done
fi
if [[ $list_only -eq 1 ]]; then
  printf '%s\n' "$@"
  exit 0
fi

build_parallel=${BUILD_PARALLEL:-4}
test_jobs=${TEST_JOBS:-$(( $(nproc) / build_parallel ))}
[[ $test_jobs -lt 1 ]] && test_jobs=1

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
    for file in wd_mhu_pkg.sv wd_mhu_wb.sv wd_mhu_snoop.sv wd_mhu_arb.sv wd_mhu_hold.sv wd_mhu_mshr.sv wd_mhu.sv; do
      [[ -f $rtl_dir/mhu/$file ]] && extra+=("$rtl_dir/mhu/$file")
    done
  fi
  if [[ -x $binary && -f $mdir/rtl_dir && "$(cat "$mdir/rtl_dir")" == "$rtl_dir" ]] &&
     [[ -z $(find "$rtl_dir" dv/tb dv/model "$(dirname "$checkers")" -newer "$binary" -type f 2>/dev/null | head -1) ]]; then
    return 0
  fi
  mkdir -p "$mdir"
  echo "build $combo from $rtl_dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SIDEEFFECT \
      --top-module wd_tb_top -Mdir "$mdir" -j "$jobs" --output-split-cfuncs "$split_functions" \
      -MAKEFLAGS "OPT_FAST=$opt_fast OPT_SLOW=$opt_slow OPT_GLOBAL=-O1" \
      -GTRACK_ALL_GPRS="${combo:0:1}" -GSTACK_CACHE="${combo:1:1}" -GFED="${combo:2:1}" \
      -F "$rtl_dir/wd_lsu.f" "${extra[@]}" -F "$checkers" -F dv/tb/wd_tb.f -o tb >"$mdir/build.log" 2>&1; then
    echo "build $combo failed, see $mdir/build.log"
    return 1
  fi
  echo "$rtl_dir" >"$mdir/rtl_dir"
}

# ----------------------------------------------------------------------------
# Run one test
# ----------------------------------------------------------------------------
# Writes the test's MEASURE and verdict lines to its own result file
run_test() {
  local name=$1 combo=$2 label=$3 out=$4
  local log=$build_dir/tb_$combo/$name.log
  local test=${name%%+*} seed=()
  local start status seconds verdict reason
  [[ $name == *+* ]] && seed=(+SEED="${name#*+}")
  start=$(date +%s.%N)
  # shellcheck disable=SC2086
  timeout "$test_timeout" "$build_dir/tb_$combo/tb" +TEST="$test" "${seed[@]}" ${PLUSARGS:-} +verilator+coverage+file+"$build_dir/tb_$combo/$name.dat" >"$log" 2>&1
  status=$?
  seconds=$(echo "$(date +%s.%N) - $start" | bc)
  verdict=$(grep -E "^TEST $test (PASS|FAIL)" "$log" | tail -1)
  {
    # A seeded rerun of a test reports no figures
    if [[ ${#seed[@]} -gt 0 ]]; then
      :
    elif [[ $combo == 111 ]]; then
      grep -E '^MEASURE ' "$log"
    else
      grep -E '^MEASURE ' "$log" | sed "s/^MEASURE \([^ ]*\)/MEASURE \1@$combo/"
    fi
    if [[ -z $verdict ]]; then
      reason=$(grep -m1 -E '^%Error|Assertion failed' "$log" | cut -c1-200)
      [[ $status -eq 124 ]] && reason="timed out after $test_timeout s"
      echo "TEST $label FAIL no verdict, exit $status ${reason:-} (see $log)"
    elif [[ $verdict == *" PASS"* && $status -eq 0 ]]; then
      printf 'TEST %s PASS (%.1f s)\n' "$label" "$seconds"
    elif [[ $verdict == *" PASS"* ]]; then
      echo "TEST $label FAIL exit $status after a pass verdict (see $log)"
    else
      echo "TEST $label FAIL ${verdict#TEST $test FAIL }"
    fi
  } >"$out"
}

# ----------------------------------------------------------------------------
# Build one combination and run its tests
# ----------------------------------------------------------------------------
run_combo() {
  local combo=$1 spec name label index=0 running=0
  local results=$build_dir/results_$combo
  rm -rf "$results"
  mkdir -p "$results"
  build_combo "$combo" >"$results/build.out" 2>&1
  local built=$?
  for spec in "${specs[@]}"; do
    index=$((index + 1))
    name=${spec%@*}
    [[ $spec == *@* ]] && [[ ${spec#*@} != "$combo" ]] && continue
    [[ $spec != *@* && $combo != 111 ]] && continue
    label=$name
    [[ $combo != 111 ]] && label=$name@$combo
    if [[ $built -ne 0 ]]; then
      echo "TEST $label FAIL build of $combo failed" >"$results/$(printf %04d $index)"
      continue
    fi
    run_test "$name" "$combo" "$label" "$results/$(printf %04d $index)" &
    running=$((running + 1))
    if [[ $running -ge $test_jobs ]]; then
      wait -n
      running=$((running - 1))
    fi
  done
  wait
}

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
mkdir -p "$build_dir"
specs=("$@")
combos=$(for spec in "$@"; do [[ $spec == *@* ]] && echo "${spec#*@}" || echo 111; done | sort -ru)
running=0
for combo in $combos; do
  run_combo "$combo" &
  running=$((running + 1))
  if [[ $running -ge $build_parallel ]]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

failed=0
for combo in $combos; do
  cat "$build_dir/results_$combo/build.out"
  for result in "$build_dir/results_$combo"/[0-9]*; do
    [[ -f $result ]] || continue
    cat "$result"
    grep -q '^TEST .* FAIL' "$result" && failed=1
  done
done
exit $failed
