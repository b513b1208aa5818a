#!/usr/bin/env bash
# ============================================================================
# run_tests.sh  Run the test suite and count results
# ============================================================================
# Each line of dv/tests/suite.tsv is a group name and a command. A command
# prints one "TEST <name> PASS" or "TEST <name> FAIL <reason>" line per test.
# A command that exits non-zero, or a test that prints no verdict, fails.
# Tests listed in dv/tests/known_failures.txt are reported but do not fail
# the run.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
logdir=${BUILD:-build}/test
mkdir -p "$logdir"
suite=dv/tests/suite.tsv
known=dv/tests/known_failures.txt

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
  if [[ $status -ne 0 && $verdicts -eq 0 ]] || [[ $verdicts -eq 0 ]]; then
    echo "TEST $group FAIL command exited $status with no verdict (see $log)"
    failed=$((failed + 1)); unexpected+=("$group")
    continue
  fi
  while read -r _ name verdict _; do
    if [[ "$verdict" == PASS ]]; then
      passed=$((passed + 1))
    elif grep -v '^#' "$known" 2>/dev/null | grep -qx "$name"; then
      known_failed=$((known_failed + 1))
    else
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
