#!/usr/bin/env bash
# ============================================================================
# run_tests.sh  Run the test suite and count results
# ============================================================================
# Each line of dv/tests/suite.tsv is a group name and a command. A command
# prints one "TEST <name> PASS" or "TEST <name> FAIL <reason>" line per test.
# A command that exits non-zero, or a test that prints no verdict, fails.
# Each line of dv/tests/known_failures.txt is a run and an extended regular
# expression. A listed run whose FAIL line matches it is reported as a known
# failure and does not fail the suite. Any other failure does.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
logdir=${BUILD:-build}/test
mkdir -p "$logdir"
suite=dv/tests/suite.tsv
known=dv/tests/known_failures.txt

# Known failures and their reasons
declare -A reason
while read -r run pattern; do
  [[ -z "$run" || "$run" == \#* ]] && continue
  if [[ -z "$pattern" ]]; then
    echo "$known: $run has no reason"
    exit 1
  fi
  reason[$run]=$pattern
done < "$known" || exit 1

passed=0
failed=0
known_failed=0
unexpected=()
while IFS=$'\t' read -r group command; do
  [[ -z "$group" || "$group" == \#* ]] && continue
  echo "== $group"
  log=$logdir/$group.log
  bash -c "$command" >"$log" 2>&1
  status=$?
  grep -E '^(TEST |MEASURE )' "$log"
  verdicts=$(grep -cE '^TEST [^ ]+ (PASS|FAIL)' "$log")
  if [[ $verdicts -eq 0 ]]; then
    echo "TEST $group FAIL command exited $status with no verdict (see $log)"
    failed=$((failed + 1)); unexpected+=("$group")
    continue
  fi
  while read -r line; do
    read -r _ name verdict _ <<<"$line"
    listed=${reason[$name]+1}
    if [[ "$verdict" == PASS ]]; then
      passed=$((passed + 1))
      [[ -n $listed ]] && echo "note: $name passed and is still listed as a known failure"
    elif [[ -n $listed ]] && grep -qE -- "${reason[$name]}" <<<"$line"; then
      known_failed=$((known_failed + 1))
    else
      [[ -n $listed ]] && echo "note: $name failed for a reason other than its listed one"
      failed=$((failed + 1)); unexpected+=("$name")
    fi
  done < <(grep -E '^TEST [^ ]+ (PASS|FAIL)' "$log")
  if [[ $status -ne 0 ]] && ! grep -qE '^TEST [^ ]+ FAIL' "$log"; then
    echo "TEST $group FAIL command exited $status after passing tests (see $log)"
    failed=$((failed + 1)); unexpected+=("$group")
  fi
done < "$suite"

echo "known failures (listed as known issues): $known_failed"
[[ ${#unexpected[@]} -gt 0 ]] && echo "unexpected failures: ${unexpected[*]}"
echo "$passed passed, $((failed + known_failed)) failed" | tee "$logdir/summary.txt"
[[ $failed -eq 0 ]]
