#!/usr/bin/env bash
# Seed sweep of the top-level tests

set -u

build=${BUILD:-build}
tests=${SWEEP_TESTS:?SWEEP_TESTS is empty}
seeds=${SWEEP_SEEDS:?SWEEP_SEEDS is empty}
jobs=${SWEEP_JOBS:-2}
extra=${SWEEP_PLUSARGS:-}
limit=${SWEEP_TIMEOUT:-3600}
decision=${TB_DECISION:-full}
two_tests=" ${SWEEP_TWO_TESTS:-} "
out=${SWEEP_LOGS:-$build/sweep}
cases=$build/cases
failures=$out/failures.txt
results=$out/results.txt

mkdir -p "$out"
: > "$failures"
: > "$results"

# Find the simulator of a test
simulator() {
  case "$two_tests" in
    *" $1 "*) echo "$build/tb/two/sim" ;;
    *) echo "$build/tb/one/sim" ;;
  esac
}

# Run one test at one seed and write its result line
run_one() {
  local test=$1
  local seed=$2
  local sim
  sim=$(simulator "$test")
  local log=$out/${test}_seed$seed.log
  local args="+test=$test +cases=$cases +decision=$decision +verilator+seed+$seed +verilator+rand+reset+2${extra:+ $extra}"
  local start=$SECONDS
  local status
  # shellcheck disable=SC2086
  timeout "$limit" "$sim" $args > "$log" 2>&1
  status=$?
  local seconds=$((SECONDS - start))
  local case_line
  case_line=$(sed -n 's/^\[[0-9]*\] sweep case: //p' "$log" | head -n 1)
  local cycles
  cycles=$(grep -m 1 '^cycles/CTU:' "$log" | sed 's/ (.*//')
  if [ "$status" -eq 0 ] && grep -q "^PASS $test\$" "$log"; then
    echo "PASS $test seed $seed, $seconds s, $cycles${case_line:+, $case_line}" >> "$results"
    echo "PASS $test seed $seed, $seconds s, $cycles${case_line:+, $case_line}"
    return
  fi
  local reason
  reason=$(grep -m 1 "^FAIL $test" "$log" | sed "s/^FAIL $test: //")
  if [ -z "$reason" ]; then
    if [ "$status" -eq 124 ]; then
      reason="killed after $limit s of wall time"
    else
      reason="no result line, simulator exit $status"
    fi
  fi
  echo "FAIL $test seed $seed, $seconds s: $reason${case_line:+ (case $case_line)}" >> "$results"
  echo "FAIL $test seed $seed, $seconds s: $reason${case_line:+ (case $case_line)}"
  {
    echo "$test seed $seed: $reason"
    [ -n "$case_line" ] && echo "  case: $case_line"
    echo "  log: $log"
    echo "  rerun: $sim $args"
    echo "  or: make sweep SWEEP_TESTS=$test SWEEP_SEEDS=$seed${extra:+ SWEEP_PLUSARGS=\"$extra\"}"
  } >> "$failures"
}

# Check the simulators before the first run
for test in $tests; do
  sim=$(simulator "$test")
  if [ ! -x "$sim" ]; then
    echo "FAIL sweep: $sim not built"
    exit 1
  fi
done
if [ ! -f "$cases/done" ]; then
  echo "FAIL sweep: no clips in $cases"
  exit 1
fi

# Run every test at every seed, a few at a time
total=0
for test in $tests; do
  for seed in $seeds; do
    total=$((total + 1))
  done
done
echo "sweep: $total runs, $jobs at a time, logs in $out"
begin=$SECONDS
running=0
for seed in $seeds; do
  for test in $tests; do
    if [ "$running" -ge "$jobs" ]; then
      wait -n
      running=$((running - 1))
    fi
    run_one "$test" "$seed" &
    running=$((running + 1))
  done
done
wait

# Summarize
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
echo "sweep: $passed passed, $failed failed of $total runs in $((SECONDS - begin)) s"
if [ "$((passed + failed))" -ne "$total" ]; then
  echo "FAIL sweep: $((total - passed - failed)) runs gave no result line"
  exit 1
fi
if [ "$failed" -ne 0 ]; then
  echo "sweep: failures with their rerun commands in $failures"
  exit 1
fi
