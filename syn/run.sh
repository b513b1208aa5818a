#!/usr/bin/env bash
# ============================================================================
# run.sh  Synthesis, timing and layout on ASAP7
# ============================================================================
# Usage: run.sh synth [top]     synthesize and time at WC and BC, no placement
#        run.sh sta [top]       time the last synthesis again
#        run.sh pnr [unit ...]  full flow per unit, one flow at a time
#        run.sh signoff unit    routed checks of the last layout of a unit
#        run.sh gate [top]      gate-level reset check of the last synthesis
# synth runs the timing and the gate-level check after synthesis.
set -euo pipefail

mode=${1:?usage: run.sh synth|sta|pnr|signoff|gate [top or units]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${BUILD:-$root/build}/syn")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow directory}"
export NUM_CORES=${NUM_CORES:-3}

# Units laid out one by one, since the full block is far past 40,000 cells.
# Only units under 40,000 cells after synthesis are listed. The stack cache
# (about 63,000 cells) and the tracker are too large to be laid out whole.
PNR_UNITS=(wd_regs)

# ----------------------------------------------------------------------------
# Snapshot
# ----------------------------------------------------------------------------

# The flow runs on a copy of the sources taken now, so edits made while a
# long run is going do not mix into its netlist.
snapshot() {
  local run=$1
  rm -rf "$run/src"
  mkdir -p "$run/src"
  cp -r "$root/rtl" "$root/syn" "$run/src/"
}

flow() {
  local run=$1 top=$2
  shift 2
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$run/src/syn/config.mk" \
    WORK_HOME="$run" \
    WD_RTL_DIR="$run/src/rtl" \
    WD_TOP="$top" \
    "$@"
}

results() {
  echo "$1/results/asap7/$2/base"
}

# ----------------------------------------------------------------------------
# Synthesis and static timing
# ----------------------------------------------------------------------------

synth() {
  local top=${1:-wd_lsu}
  local run=$out/synth-$top
  local begin=$SECONDS
  rm -rf "$run"
  snapshot "$run"
  flow "$run" "$top" synth
  echo "synth $top: yosys done in $((SECONDS - begin)) s"

  timing "$top"
  if [ -f "$root/syn/$(bench_of "$top").sv" ]; then
    gate "$top"
  else
    echo "synth $top: gate-level check not run, no bench for this unit"
  fi
  echo "synth $top: done in $((SECONDS - begin)) s"
}

timing() {
  local top=${1:-wd_lsu}
  local run=$out/synth-$top
  local report=$run/timing.rpt
  WD_PRE_PLACEMENT=1 WD_TOP="$top" \
    WD_NETLIST="$(results "$run" "$top")/1_2_yosys.v" \
    WD_SDC="$run/src/syn/constraint.sdc" \
    sta -no_splash -exit "$root/syn/sta.tcl" >"$report" 2>&1 || true
  grep -hE "^ +[0-9]+ .* cells$|Chip area for (top )?module '.$top'" \
    "$run/reports/asap7/$top/base/synth_stat.txt" 2>/dev/null | tail -2 || true
  sed -n '/^=== summary/,$p' "$report"
  if grep -qE "^Error|^=== FAILED" "$report" || ! grep -q "^=== summary" "$report"; then
    echo "timing $top: FAILED, see $report"
    exit 1
  fi
  echo "timing $top: report $report"
}

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

pnr() {
  local units=("$@")
  [ ${#units[@]} -gt 0 ] || units=("${PNR_UNITS[@]}")
  local failed=0
  for unit in "${units[@]}"; do
    local run=$out/pnr-$unit
    local begin=$SECONDS
    rm -rf "$run"
    snapshot "$run"
    if flow "$run" "$unit" finish >"$run/flow.log" 2>&1; then
      echo "pnr $unit: finished in $((SECONDS - begin)) s"
    else
      echo "pnr $unit: FAILED after $((SECONDS - begin)) s, see $run/flow.log"
      failed=1
    fi
    signoff "$unit" || failed=1
  done
  return $failed
}

# Routed timing at both corners, open nets and router DRC count
signoff() {
  local unit=$1
  local run=$out/pnr-$unit
  local report=$run/signoff.rpt
  WD_TOP="$unit" WD_RESULTS="$(results "$run" "$unit")" \
    openroad -no_splash -exit "$root/syn/signoff.tcl" >"$report" 2>&1 || true
  local drc
  drc=$(grep -h "Number of violations" "$run/logs/asap7/$unit/base/5_2_route.log" |
    tail -1 | sed -E 's/.*violations = ([0-9]+).*/\1/' || true)
  sed -n '/^=== signoff/,$p' "$report" | sed "s/^/pnr $unit: /"
  echo "pnr $unit: router DRC violations ${drc:-unknown}"
  if ! grep -q "^=== signoff" "$report" || [ "${drc:-x}" != 0 ] ||
    ! grep -q "^open nets 0$" "$report" ||
    grep -E "^(WC|BC) " "$report" | grep -q "WNS -"; then
    echo "pnr $unit: FAILED signoff, see $report"
    return 1
  fi
  echo "pnr $unit: signoff clean"
}

# ----------------------------------------------------------------------------
# Gate-level reset check
# ----------------------------------------------------------------------------

bench_of() {
  case $1 in
    wd_lsu) echo wd_gate_tb ;;
    *)      echo "wd_gate_${1#wd_}_tb" ;;
  esac
}

gate() {
  local top=${1:-wd_lsu}
  local run=$out/synth-$top
  local netlist
  netlist=$(results "$run" "$top")/1_2_yosys.v
  local cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  local bench
  bench=$(bench_of "$top")
  [ -f "$root/syn/$bench.sv" ] || { echo "gate $top: no bench"; exit 1; }
  [ -f "$netlist" ] || { echo "gate $top: no netlist, run synth first"; exit 1; }

  # Icarus warns once per cell model about its specify blocks, which a
  # zero-delay reset check does not use, so those lines are dropped.
  rm -f "$run/gate.vvp"
  if ! iverilog -g2012 -o "$run/gate.vvp" -s "$bench" \
    "$run/src/rtl/common/wd_pkg.sv" "$root/syn/$bench.sv" \
    "$root/syn/wd_macros_sim.v" "$netlist" \
    "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v \
    "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v >"$run/gate_build.log" 2>&1; then
    grep -v "sorry: ifnone with an edge-sensitive path" "$run/gate_build.log"
    echo "gate $top: FAILED to build"
    exit 1
  fi
  vvp -n "$run/gate.vvp" | tee "$run/gate.log"
  grep -q "^gate: PASS" "$run/gate.log"
}

# Parsed as one command with its exit, so edits to this file during a long
# run do not change what the running copy does
{
  case $mode in
    synth) synth "$@" ;;
    sta)   timing "$@" ;;
    pnr)   pnr "$@" ;;
    signoff)
      for unit in "$@"; do signoff "$unit"; done ;;
    gate)  gate "$@" ;;
    *)     echo "unknown mode $mode"; exit 2 ;;
  esac
  exit
}
