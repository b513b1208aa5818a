#!/bin/sh
# ============================================================================
# run.sh  Build and run the tracker unit testbench in both tracking builds
# ============================================================================
# Usage: dv/unit/rvt/run.sh [build-dir] [test-name]
# Exits non-zero when a build fails, a test fails or a PASS line is missing.
# PLUSARGS are passed to the testbench.

set -u
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${1:-$ROOT/build/rvt/unit}
TEST=${2:-all}
SEED=${SEED:-1}

SRC=${RTL_DIR:-$ROOT/rtl}
RTL="$SRC/common/wd_pkg.sv
     $SRC/rvt/wd_rvt_pkg.sv
     $SRC/rvt/wd_rvt_chain.sv
     $SRC/rvt/wd_rvt_slot.sv
     $SRC/rvt/wd_rvt_lvt.sv
     $SRC/ckpt/wd_ckpt.sv
     $SRC/rvt/wd_rvt.sv"
TB="$ROOT/dv/checkers/wd_rvt_checker.sv
    $ROOT/dv/unit/rvt/wd_rvt_tb_if.sv
    $ROOT/dv/unit/rvt/wd_rvt_env.sv
    $ROOT/dv/unit/rvt/wd_rvt_tb.sv
    $ROOT/dv/unit/rvt/wd_rvt_stop.cpp"

status=0
for build in ${BUILDS:-full reduced}; do
  if [ "$build" = full ]; then track=1; else track=0; fi
  dir="$OUT/$build"
  mkdir -p "$dir"

  # A model built from the same sources, build and seed is reused
  stamp="$SRC $track $SEED"
  if [ -x "$dir/obj/wd_rvt_tb" ] && [ "$(cat "$dir/obj/stamp" 2>/dev/null)" = "$stamp" ] &&
     [ -z "$(find $RTL $TB -newer "$dir/obj/wd_rvt_tb")" ]; then
    :
  elif ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
       --top-module wd_rvt_tb -GTRACK_ALL=$track -GSEED=$SEED \
       $RTL $TB -Mdir "$dir/obj" -o wd_rvt_tb > "$dir/build.log" 2>&1; then
    echo "BUILD ERROR $build (see $dir/build.log)"
    status=1
    continue
  fi
  echo "$stamp" > "$dir/obj/stamp"

  # shellcheck disable=SC2086
  "$dir/obj/wd_rvt_tb" +TEST="$TEST" ${PLUSARGS:-} > "$dir/run.log" 2>&1
  rc=$?
  sed "s/^TEST /TEST $build:/" "$dir/run.log" | grep -E "^TEST |SUMMARY"
  if [ $rc -ne 0 ] || grep -q "^TEST .* FAIL" "$dir/run.log" || \
     ! grep -q "^TEST .* PASS" "$dir/run.log" || ! grep -q "^SUMMARY 0 errors" "$dir/run.log"; then
    echo "RUN $build FAIL (see $dir/run.log)"
    status=1
  fi
done
exit $status
