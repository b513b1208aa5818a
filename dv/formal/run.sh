#!/usr/bin/env bash
# ============================================================================
# run.sh  SymbiYosys proofs at reduced size
# ============================================================================
# Every task must end in PASS; an undecided or failed task fails the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/formal
mkdir -p "$out"
status=0

run() {
  local dir=$1 file=$2 task=$3
  if (cd "$root/dv/formal/$dir" && sby -f -d "$out/${dir}_$task" "$file" "$task" >"$out/${dir}_$task.log" 2>&1) &&
     grep -q "DONE (PASS" "$out/${dir}_$task.log"; then
    echo "FORMAL $dir $task PASS"
  else
    echo "FORMAL $dir $task FAIL (see $out/${dir}_$task.log)"
    status=1
  fi
}

run tracker tracker.sby reduced
run tracker tracker.sby full
run fed fed.sby short
if [[ -f "$root/dv/formal/exclusivity/exclusivity.sby" ]]; then
  run exclusivity exclusivity.sby prove
else
  echo "FORMAL exclusivity FAIL (no harness)"
  status=1
fi
exit $status
