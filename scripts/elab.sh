#!/usr/bin/env bash
# ============================================================================
# elab.sh  Yosys structural checks of one build combination
# ============================================================================
# Usage: elab.sh TSF (TRACK_ALL_GPRS, STACK_CACHE, FED as three bits)
set -euo pipefail
combo=$1
root=$(cd "$(dirname "$0")/.." && pwd)
rtl=${RTL_DIR:-$root/rtl}
log=${BUILD:-$root/build}/elab/$combo.log
mkdir -p "$(dirname "$log")"
params="-G TRACK_ALL_GPRS=${combo:0:1} -G STACK_CACHE=${combo:1:1} -G FED=${combo:2:1}"

# RAM macros are black boxes here, as in synthesis. Processes are lowered
# once and without constant folding, which only removes logic and took an
# eighth of the CPU time. check builds its loop graph bit by bit and copies a
# cell's whole port for every edge, so its time grows with the square of the
# port width. The wide 2:1 and bitwise muxes are therefore mapped to gates
# before it, which keeps every net, driver and path, and scc looks for loops
# on the coarse cells before the mapping.
if yosys -q -l "$log" -p "read_slang --no-proc --top wd_lsu $params -F $rtl/wd_lsu.f $root/syn/wd_macros_bb.sv;
    hierarchy -check -top wd_lsu; proc -noopt;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
    opt_clean; flatten; scc -expect 0;
    techmap t:\$mux t:\$bwmux %u r:WIDTH>=256 %i; check -assert" >/dev/null 2>&1; then
  echo "elab $combo: no latch, loop, undriven or multiply driven net"
else
  echo "elab $combo: FAILED, see $log"
  grep -E "ERROR|Warning" "$log" | head -20
  exit 1
fi
