#!/usr/bin/env bash
# ============================================================================
# run.sh  SymbiYosys proofs at reduced size
# ============================================================================
# The proofs run side by side. Every task must end in PASS within the time
# limit, and an undecided, failed or timed-out task fails the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/formal
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"

command -v sby >/dev/null || { echo "FORMAL FAIL (sby not found)"; exit 1; }

# ----------------------------------------------------------------------------
# One proof file, with the tasks given or every task it defines
# ----------------------------------------------------------------------------

prove() {
  local dir=$1 file=$2
  shift 2
  local log=$out/$dir.log
  local start=$SECONDS
  if [[ ! -f $root/dv/formal/$dir/$file ]]; then
    echo "FORMAL $dir FAIL (no $file)"
    return 1
  fi
  (cd "$root/dv/formal/$dir" && timeout "$limit" sby -f --prefix "$out/$dir" "$file" "$@") >"$log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  local tasks
  tasks=$(grep -oE 'DONE \([A-Z]+' "$log" | sed 's/DONE (//' | sort | uniq -c | xargs)
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log" && ! grep -qE 'DONE \((FAIL|UNKNOWN|TIMEOUT|ERROR)' "$log"; then
    echo "FORMAL $dir PASS ($tasks, $seconds s)"
  elif [[ $status -eq 124 ]]; then
    echo "FORMAL $dir FAIL (time-out after $limit s, see $log)"
    return 1
  else
    echo "FORMAL $dir FAIL (${tasks:-no result}, exit $status, see $log)"
    return 1
  fi
}

prove tracker tracker.sby ci >"$out/tracker.result" &
prove fed fed.sby short >"$out/fed.result" &
prove exclusivity exclusivity.sby prove >"$out/exclusivity.result" &

status=0
for job in $(jobs -p); do
  wait "$job" || status=1
done
cat "$out/tracker.result" "$out/fed.result" "$out/exclusivity.result"
exit $status
