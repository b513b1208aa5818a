#!/usr/bin/env bash
# ============================================================================
# run.sh  SymbiYosys proofs at reduced size
# ============================================================================
# Usage: dv/formal/run.sh [ci|pair]
# Every task must end in PASS before the shared deadline. A failed, undecided
# or timed-out task fails the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build}/formal
set_name=${1:-ci}
jobs=${FORMAL_JOBS:-$(nproc)}
mkdir -p "$out"

command -v sby >/dev/null || { echo "FORMAL FAIL (sby not found)"; exit 1; }

# ----------------------------------------------------------------------------
# Proofs as directory, file and task, with the cores each one keeps busy
# ----------------------------------------------------------------------------

# Longest first. k-induction runs its base case and its step side by side.
# The two-uop tracker tasks stay out of CI, with a longer limit for a loaded
# machine.
case $set_name in
  ci)
    limit=${FORMAL_TIMEOUT:-600}
    proofs=(
      "tracker tracker.sby ci 1"
      "exclusivity exclusivity.sby reach 1"
      "fed fed.sby short 1"
      "exclusivity exclusivity.sby prove 2"
    )
    ;;
  pair)
    limit=${FORMAL_TIMEOUT:-1200}
    proofs=(
      "tracker tracker.sby pair 1"
      "tracker tracker.sby pair_reach 1"
    )
    ;;
  *)
    echo "FORMAL FAIL (unknown set $set_name)"
    exit 1
    ;;
esac
deadline=$((SECONDS + limit))

prove() {
  local dir=$1 file=$2 task=$3
  local log=$out/$dir.$task.log
  local start=$SECONDS
  local left=$((deadline - SECONDS))
  if [[ ! -f $root/dv/formal/$dir/$file ]]; then
    echo "FORMAL $dir $task FAIL (no $file)"
    return 1
  fi
  if ((left <= 0)); then
    echo "FORMAL $dir $task FAIL (not started, $limit s limit reached)"
    return 1
  fi
  # Each task gets a work directory of its own. With --prefix, the tasks of
  # one file share a status database, and two of them side by side race on it.
  (cd "$root/dv/formal/$dir" &&
    timeout --kill-after=10 "$left" sby -f -d "$out/${dir}_$task" "$file" "$task") >"$log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  local result
  result=$(grep -oE 'DONE \([A-Z]+' "$log" | tail -1 | sed 's/DONE (//')
  if [[ $status -eq 0 && $result == PASS ]]; then
    echo "FORMAL $dir $task PASS ($seconds s)"
  elif [[ $status -eq 124 || $status -eq 137 ]]; then
    echo "FORMAL $dir $task FAIL (time-out after $seconds s, see $log)"
    return 1
  else
    echo "FORMAL $dir $task FAIL (${result:-no result}, exit $status, see $log)"
    return 1
  fi
}

# ----------------------------------------------------------------------------
# Side by side, within the cores given
# ----------------------------------------------------------------------------

declare -A cores_of
pids=()

running_cores() {
  local pid total=0
  for pid in "${pids[@]}"; do
    kill -0 "$pid" 2>/dev/null && total=$((total + ${cores_of[$pid]}))
  done
  echo "$total"
}

for proof in "${proofs[@]}"; do
  read -r dir file task cores <<<"$proof"
  rm -f "$out/$dir.$task.result"
  while busy=$(running_cores) && ((busy > 0 && busy + cores > jobs)); do
    sleep 1
  done
  prove "$dir" "$file" "$task" >"$out/$dir.$task.result" &
  pids+=($!)
  cores_of[$!]=$cores
done
wait

status=0
for proof in "${proofs[@]}"; do
  read -r dir file task cores <<<"$proof"
  cat "$out/$dir.$task.result" 2>/dev/null || echo "FORMAL $dir $task FAIL (no result)"
  grep -q ' PASS (' "$out/$dir.$task.result" 2>/dev/null || status=1
done
exit $status
