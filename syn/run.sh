#!/usr/bin/env bash
# ============================================================================
# run.sh  Synthesis, timing and layout on ASAP7
# ============================================================================
# Usage: run.sh synth                   every unit, then the block
#        run.sh unit top                one unit (WD_REDUCED=1: at its layout size)
#        run.sh sta [top]               time the last netlist again
#        run.sh pnr [unit...]           layout of each unit, one at a time
#        run.sh gate top                reset check of a netlist from X
#        run.sh gate-test unit test...  top-level tests with a unit's netlist
# The gate modes take NETLIST, GATE_RTL and GATE_SLANG (slang options such as
# -G ENTRIES=8).
set -euo pipefail

mode=${1:?usage: run.sh synth|unit|sta|pnr|gate|gate-test [top or units]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${BUILD:-$root/build}/syn")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}"
export NUM_CORES=${NUM_CORES:-3}

# Synthesis largest first, layout largest timing risk first
UNITS=(wd_rvt wd_sc wd_lq wd_sq wd_mhu wd_dc wd_eau wd_dtlb wd_regs)
PNR_UNITS=(wd_rvt wd_lq wd_sq wd_mhu wd_eau wd_dtlb wd_sc wd_dc wd_regs)

fail() { echo "$*"; exit 1; }

# ----------------------------------------------------------------------------
# Flow runs
# ----------------------------------------------------------------------------

flow() {
  local run=$1 top=$2
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$run/src/syn/config.mk" WORK_HOME="$run" \
    WD_RTL_DIR="$run/src/rtl" WD_TOP="$top" WD_REDUCED="${WD_REDUCED:-0}" "${@:3}"
}

# A run works on its own snapshot of the sources, so that edits made during a
# long run stay out of its netlist
start_run() {
  rm -rf "$1"
  mkdir -p "$1/src"
  cp -r "$root/rtl" "$root/syn" "$1/src/"
  flow "$1" "$2" print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: *//p' >"$1/params"
}

results() { echo "$1/results/asap7/$2/base"; }
netlist_of() { echo "$(results "$1" "$2")/1_2_yosys.v"; }
run_of() { if [ "${WD_REDUCED:-0}" = 1 ]; then echo "$out/$1-$2-reduced"; else echo "$out/$1-$2"; fi; }

# ----------------------------------------------------------------------------
# Synthesis and static timing
# ----------------------------------------------------------------------------

synth_top() {
  local top=$1 run begin=$SECONDS
  run=$(run_of synth "$top")
  start_run "$run" "$top"
  flow "$run" "$top" "$(netlist_of "$run" "$top")" "${@:2}" >"$run/flow.log" 2>&1 ||
    { echo "synth $top: FAILED after $((SECONDS - begin)) s, see $run/flow.log"; return 1; }
  echo "synth $top: yosys done in $((SECONDS - begin)) s"
}

synth() {
  local WD_REDUCED=0 begin=$SECONDS block=$out/synth-wd_lsu jobs=$(($(nproc) > 1 ? $(nproc) / 2 : 1)) failed=0 unit
  mkdir -p "$out"

  # Units in parallel, each with its own status. SYNTH_KEEP=1 keeps the units
  # that finished.
  echo "synth: ${#UNITS[@]} units, $jobs jobs, NUM_CORES $NUM_CORES"
  for unit in "${UNITS[@]}"; do
    if [ "${SYNTH_KEEP:-0}" = 1 ] && [ "$(cat "$out/synth-$unit.status" 2>/dev/null)" = ok ]; then
      echo "synth $unit: kept from $(readlink -f "$out/synth-$unit")"
      continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
    (synth_top "$unit" && echo ok >"$out/synth-$unit.status" || echo failed >"$out/synth-$unit.status") &
  done
  wait
  for unit in "${UNITS[@]}"; do
    [ "$(cat "$out/synth-$unit.status" 2>/dev/null)" = ok ] || { echo "synth $unit: FAILED"; failed=1; }
  done
  [ $failed = 0 ] || exit 1

  # Block shell with the units as black boxes, joined with the unit netlists.
  # OpenSTA reads no parameter overrides, so the shell's are dropped (the
  # units were built with the same values as defaults).
  synth_top wd_lsu WD_BLACKBOX_UNITS="${UNITS[*]}" || exit 1
  perl -0pe 's/ #\(\s*(?:\.\w+\([^()]*\),?\s*)*\)//g' "$(netlist_of "$block" wd_lsu)" >"$block/wd_lsu_block.v"
  for unit in "${UNITS[@]}"; do cat "$(netlist_of "$out/synth-$unit" "$unit")" >>"$block/wd_lsu_block.v"; done

  echo "=== units (cells, area in um2)"
  for unit in "${UNITS[@]}"; do unit_stat "$unit"; done
  echo "=== RAM macros (instance, macro)"
  awk '/^module / { module = $2; sub(/\(.*/, "", module) } $1 ~ /^fake(ram|regfile)/ { print module, $1, $2 }' \
    "$block/wd_lsu_block.v" | sort | uniq -c | sort -k2

  timing wd_lsu
  echo "synth wd_lsu: done in $((SECONDS - begin)) s"
}

# The last cell count of the report is the total over the kept hierarchy
unit_stat() {
  local report cells area
  report=$(run_of synth "$1")/reports/asap7/$1/base/synth_stat.txt
  cells=$(awk '/^ +[0-9]+ .*cells$/ { count = $1 } END { print count }' "$report")
  area=$(awk '/Chip area for (top )?module/ { area = $NF } END { print area }' "$report")
  [ -n "$cells" ] && [ -n "$area" ] || fail "synth $1: FAILED, no cell count or area in $report"
  printf "%-9s %8s cells %12s um2\n" "$1" "$cells" "$area"
}

timing() {
  local top=${1:-wd_lsu} run netlist
  run=$(run_of synth "$top")
  netlist=$(netlist_of "$run" "$top")
  [ "$top" != wd_lsu ] || netlist=$run/wd_lsu_block.v
  WD_PRE_PLACEMENT=1 WD_TOP="$top" WD_NETLIST="$netlist" WD_SDC="$run/src/syn/constraint.sdc" \
    sta -no_splash -exit "$root/syn/sta.tcl" >"$run/timing.rpt" 2>&1 || true
  sed -n '/^=== summary/,$p' "$run/timing.rpt"
  if grep -qE "^Error|^=== FAILED|Creating black box" "$run/timing.rpt" || ! grep -q "^=== end" "$run/timing.rpt"; then
    fail "timing $top: FAILED, see $run/timing.rpt"
  fi
  echo "timing $top: report $run/timing.rpt"
}

unit() {
  synth_top "${1:?unit name}" || exit 1
  unit_stat "$1"
  timing "$1"
}

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

pnr() {
  local WD_REDUCED=1 units=("${@:-${PNR_UNITS[@]}}") runs=() failed=0 unit run begin
  for unit in "${units[@]}"; do
    run=$out/pnr-$unit begin=$SECONDS
    start_run "$run" "$unit"
    if flow "$run" "$unit" finish >"$run/flow.log" 2>&1; then
      echo "pnr $unit: finished in $((SECONDS - begin)) s"
    else
      echo "pnr $unit: FAILED after $((SECONDS - begin)) s, see $run/flow.log"
      failed=1
    fi
    WD_TOP="$unit" WD_RESULTS="$(results "$run" "$unit")" \
      openroad -no_splash -exit "$root/syn/signoff.tcl" >"$run/signoff.rpt" 2>&1 || true
    runs+=("$run")
  done
  bash "$root/syn/layout_report.sh" "${runs[@]}" || failed=1
  return $failed
}

# ----------------------------------------------------------------------------
# Gate-level checks
# ----------------------------------------------------------------------------

# Sets netlist, rtl (the flow's snapshot above the netlist unless GATE_RTL)
# and a fresh run folder
gate_setup() {
  local dir
  if [ -n "${NETLIST:-}" ]; then
    netlist=$(realpath "$NETLIST")
  elif [ "$2" = wd_lsu ]; then
    netlist=$out/synth-wd_lsu/wd_lsu_block.v
  else
    netlist=$(netlist_of "$(run_of synth "$2")" "$2")
  fi
  [ -f "$netlist" ] || fail "$1 $2: FAILED, no netlist $netlist"
  rtl=${GATE_RTL:-}
  dir=$(dirname "$netlist")
  while [ -z "$rtl" ] && [ "$dir" != / ]; do
    [ ! -d "$dir/src/rtl" ] || rtl=$dir/src/rtl
    dir=$(dirname "$dir")
  done
  rtl=${rtl:-$root/rtl}
  run=$out/$1-$2
  rm -rf "$run"
  mkdir -p "$run"
}

# Icarus grows past 14 GB on the joined block
capped() { (ulimit -v $((${GATE_MEMORY_GB:-6} * 1024 * 1024)) && "$@"); }

# Reset check from X, with the bench of syn/wd_gate_bench.py
gate() {
  local top=${1:?usage: run.sh gate top} netlist rtl run
  local cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  gate_setup gate "$top"
  echo "gate $top: $netlist"
  python3 "$root/syn/wd_gate_bench.py" "$rtl" "$top" "$netlist" \
    "$run/wd_gate_bench.v" ${GATE_SLANG:-} || fail "gate $top: FAILED, no bench"

  # Icarus warns once per cell model about specify blocks, which a zero-delay
  # check does not use
  if ! capped iverilog -g2012 -o "$run/gate.vvp" -s wd_gate_bench \
    "$run/wd_gate_bench.v" "$root/syn/wd_macros_sim.v" "$netlist" \
    "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v \
    "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v >"$run/build.log" 2>&1; then
    grep -v "sorry: ifnone with an edge-sensitive path" "$run/build.log" | tail -20
    fail "gate $top: FAILED to build, see $run/build.log"
  fi
  capped vvp -n "$run/gate.vvp" >"$run/gate.log" 2>&1 || true
  grep "^gate:" "$run/gate.log" | head -40
  grep -q "^gate: PASS" "$run/gate.log" || fail "gate $top: FAILED, see $run/gate.log"
}

# Port parameters of one elaborated instance, a line each as name and value
instance_params() {
  (cd "$1" && slang --quiet -f wd_lsu.f "$root/syn/wd_macros_bb.sv" -DSYNTHESIS \
    --ast-json - --ast-json-scope "$2" "${@:3}") |
    python3 -c '
import json, sys
for member in json.load(sys.stdin)["body"]["members"]:
    if member["kind"] == "Parameter" and member["isPort"]:
        print(member["name"], member["value"])'
}

# Top-level tests on the full build, with the unit's source file in a copy
# of the RTL replaced by its netlist
gate_test() {
  local top=${1:?usage: run.sh gate-test top test...} netlist rtl run
  local libs=$FLOW_HOME/platforms/asap7/lib/NLDM source readers scope built given group script=
  [ $# -ge 2 ] || { echo "usage: run.sh gate-test top test..."; exit 2; }
  [[ " ${*:2}" != *@* ]] || { echo "gate-test $top: ${*:2}, only the full build takes a netlist"; exit 2; }
  gate_setup gate-test "$top"
  cp -r "$rtl" "$run/rtl"
  cp -r "$root/dv/checkers" "$run/checkers"
  echo "gate-test $top: $netlist"

  # Cells replaced by their Liberty functions, because with the PDK's UDP
  # flop models Verilator answered stack-cache snoops one cycle early
  source=$(grep -E "(^|/)$top\.sv$" "$run/rtl/wd_lsu.f") ||
    fail "gate-test $top: FAILED, $top is not in the file list"
  for group in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
    OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib; do
    script+="read_liberty -ignore_miss_func $libs/asap7sc7p5t_$group; "
  done
  yosys -q -l "$run/convert.log" -p "$script
      read_verilog -sv $root/syn/wd_macros_bb.sv
      read_verilog $netlist
      hierarchy -check -top $top
      flatten
      opt_clean
      write_verilog -noattr $run/rtl/$source" >/dev/null 2>&1 ||
    fail "gate-test $top: FAILED to convert the netlist, see $run/convert.log"

  # Verilator refuses a line of more than 40,000 preprocessor tokens, so long
  # port connections are broken after every element of a concatenation
  perl -pi -e 's/ , / ,\n/g if length > 10000' "$run/rtl/$source"
  echo "$root/syn/wd_macros_sim.v" >>"$run/rtl/wd_lsu.f"

  # The netlist keeps no parameters, so the values it was built with must be
  # those the full build gives the unit, and are declared again in the
  # converted module for the top's overrides
  scope=wd_lsu.u_${top#wd_}
  [ "$top" != wd_sc ] || scope=wd_lsu.g_sc.u_sc
  built=$(instance_params "$rtl" "$top" --top "$top" ${GATE_SLANG:-}) &&
    given=$(instance_params "$rtl" "$scope" --top wd_lsu \
      -G TRACK_ALL_GPRS=1 -G STACK_CACHE=1 -G FED=1) ||
    fail "gate-test $top: FAILED, no parameters of $top from slang"
  if [ "$built" != "$given" ]; then
    echo "gate-test $top: FAILED, the full build gives $top other parameters than its netlist has"
    diff <(echo "$built") <(echo "$given") || true
    exit 1
  fi
  if [ -n "$built" ]; then
    echo "gate-test $top: parameters of the netlist:" $built
    awk -v top="$top" -v params="$built" '
      { print }
      $0 ~ "^module \\\\?" top "\\(" { header = 1 }
      header && /\);$/ {
        count = split(params, words, " ")
        for (word = 1; word < count; word += 2) printf "  parameter %s = %s;\n", words[word], words[word + 1]
        header = 0
        declared = 1
      }
      END { if (!declared) exit 1 }
    ' "$run/rtl/$source" >"$run/unit.v" && mv "$run/unit.v" "$run/rtl/$source" ||
      fail "gate-test $top: FAILED, no module header of $top in the converted netlist"
  fi

  # Binds into the unit, and checkers that read inside it by name, are left
  # out, and so is line coverage
  readers=$({ grep -lE "\bu_${top#wd_}\." "$run"/checkers/*.sv || true; } |
    xargs -r -n1 basename | sed 's/\.sv$//' | paste -sd'|')
  perl -0pi -e "s/^\s*bind\s+(?:$top\s+\w+|\w+\s+(?:${readers:-(?!)})\b).*?\);\n//msg" \
    "$run/checkers/wd_binds.sv"
  sed -i '/^--coverage-line/d' "$run/checkers/wd_checkers.f"
  echo "gate-test $top: binds left out:"
  diff "$root/dv/checkers/wd_binds.sv" "$run/checkers/wd_binds.sv" | grep "^< *bind" || true

  BUILD_PARALLEL=1 RTL_DIR="$run/rtl" CHECKERS="$run/checkers/wd_checkers.f" \
    bash "$root/dv/tb/run.sh" "$run/tb" "${@:2}"
}

# One compound command, so that edits to this file do not reach a running copy
{
  case $mode in
    synth) synth ;;
    unit) unit "$@" ;;
    sta) timing "$@" ;;
    pnr) pnr "$@" ;;
    gate) gate "$@" ;;
    gate-test) gate_test "$@" ;;
    *) echo "unknown mode $mode" && exit 2 ;;
  esac
  exit
}
