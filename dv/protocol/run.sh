#!/usr/bin/env bash
# ============================================================================
# run.sh  Generate, compile and check the Rumur protocol models
# ============================================================================
#
# Usage: run.sh [BUILD_DIR] [faults]
#   Without "faults" every configuration must finish with no error.
#   With "faults" every protocol switch is reverted in turn and each run must
#   report an error, which shows that the models can fail.

set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="${1:-$root/build/protocol}"
mode="${2:-check}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-2}"

for tool in rumur gcc timeout; do
  command -v "$tool" >/dev/null || { echo "FAIL: $tool not found" >&2; exit 1; }
done
mkdir -p "$build"

# ----------------------------------------------------------------------------
# Configuration helpers
# ----------------------------------------------------------------------------

# set_const FILE NAME VALUE: rewrite one constant line, failing if absent
set_const() {
  local file="$1" name="$2" value="$3"
  grep -Eq "^  $name +: " "$file" || { echo "FAIL: $name not in $file" >&2; exit 1; }
  sed -i -E "s/^(  $name +: ).*;/\1$value;/" "$file"
}

# generate NAME SOURCE [NAME=VALUE ...]: write a configured copy of a model
generate() {
  local name="$1" source="$2"
  shift 2
  cp "$here/$source" "$build/$name.m"
  local pair
  for pair in "$@"; do
    set_const "$build/$name.m" "${pair%%=*}" "${pair#*=}"
  done
}

# check NAME EXPECT: compile and run one model; EXPECT is pass or fail
check() {
  local name="$1" expect="$2" status=0 start end
  rumur --quiet --threads "$threads" --pack-state off \
    --deadlock-detection stuck --output "$build/$name.c" "$build/$name.m"
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
  end=$(date +%s)
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 || true)
  if [ "$status" -eq 124 ]; then
    echo "FAIL: $name ran past ${limit} s"
    return 1
  fi
  if [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "PASS: $name  $states  $((end - start)) s"
      return 0
    fi
    echo "FAIL: $name (exit $status), see $build/$name.log"
    grep -E "failed|rror" "$build/$name.log" | grep -v "^	* thread" | head -3
    return 1
  fi
  if [ "$status" -ne 0 ] && grep -q "error(s) found" "$build/$name.log"; then
    echo "PASS: $name fails as expected: $(grep -E 'failed|^	[A-Za-z]' "$build/$name.log" | grep -v thread | head -1 | sed 's/^\s*//')"
    return 0
  fi
  echo "FAIL: $name was expected to report an error (exit $status)"
  return 1
}

# ----------------------------------------------------------------------------
# Configurations
# ----------------------------------------------------------------------------

msg_one=(LINE_COUNT=1)
msg_two=(LINE_COUNT=2 TRACK_LOADS=false AGENT_READS=false VALUE_MAX=0
         REPLACEMENTS=false CORE_SLOTS=1)
pipe_one=(LINE_COUNT=1)
pipe_data=(TRACK_AGE=false AGENT_LINES=1 CHECK_QUIESCENCE=false WAITER_DELAYS=false)
pipe_bound=(VALUE_MAX=0 TRACK_AGE=true CHECK_QUIESCENCE=false READY_STALLS=false
            AGENT_EVICTS=false)
pipe_stall=(VALUE_MAX=0 TRACK_AGE=true CHECK_QUIESCENCE=false READY_STALLS=true
            AGENT_EVICTS=false CORE_LOADS=false)

failures=0

# model NAME EXPECT SOURCE [NAME=VALUE ...]: generate one configuration and check it
model() {
  local name="$1" expect="$2" source="$3"
  shift 3
  generate "$name" "$source" "$@"
  check "$name" "$expect" || failures=$((failures + 1))
}

if [ "$mode" = faults ]; then
  model fault_hold        fail wd_coherence_msg.m "${msg_one[@]}" HOLD_REQUEST_ON_EVICTION=false
  model fault_notify      fail wd_coherence_msg.m "${msg_one[@]}" SNOOP_NOTIFIES_LOADS=false
  model fault_putm        fail wd_coherence_msg.m "${msg_one[@]}" PUTM_TURNS_CLEAN=false
  model fault_victim      fail wd_coherence_msg.m "${msg_two[@]}" SILENT_UPGRADE_VICTIM=false
  model fault_store       fail wd_mhu_pipe.m "${pipe_data[@]}" STORE_YIELDS_TO_PORT_WRITE=false
  model fault_channel     fail wd_mhu_pipe.m "${pipe_stall[@]}" SNOOP_FIRST_ON_CHANNEL=false
  model fault_fill_line   fail wd_mhu_pipe.m "${pipe_one[@]}" SNOOP_WAITS_FOR_FILL_LINE=false
  model fault_fill_probe  fail wd_mhu_pipe.m "${pipe_one[@]}" FILL_WAITS_FOR_PROBE=false
  model fault_answer      fail wd_coherence_msg.m "${msg_one[@]}" VICTIM_AFTER_ANSWER=false
else
  model msg_one_line      pass wd_coherence_msg.m "${msg_one[@]}"
  model msg_two_lines     pass wd_coherence_msg.m "${msg_two[@]}"
  model pipe_one_line     pass wd_mhu_pipe.m "${pipe_one[@]}"
  model pipe_data         pass wd_mhu_pipe.m "${pipe_data[@]}"
  model pipe_bound        pass wd_mhu_pipe.m "${pipe_bound[@]}"
  model pipe_stall        pass wd_mhu_pipe.m "${pipe_stall[@]}"
fi

if [ "$failures" -ne 0 ]; then
  echo "FAIL: $failures protocol model run(s) failed"
  exit 1
fi
echo "PASS: all protocol model runs"
