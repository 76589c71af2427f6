#!/usr/bin/env bash
# Run the registered tests and count the results
set -uo pipefail

known_issues_file=$1
shift
build=${BUILD:-build}
log_dir="$build/tests"
# Run half as many tests as processors, and at least two, so that a simulation
# overlaps the builds of the mutant step on a machine of two
jobs=${TEST_JOBS:-$(($(nproc) / 2 > 2 ? $(nproc) / 2 : 2))}
mkdir -p "$log_dir"
rm -f "$log_dir"/*.result

# Load the known issues. A name is a test, a figure that a test reports
# (test.figure), or an item outside make test, which is not looked up here.
declare -A known_reason
known_names=()
if [[ ! -f "$known_issues_file" ]]; then
  echo "FAIL known-issues list $known_issues_file is missing"
  echo "0 passed, 1 failed"
  exit 1
fi
while read -r name reason; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  known_reason[$name]=${reason:-no reason given}
  known_names+=("$name")
done < "$known_issues_file"

# Report the user and system time that the bash keyword time wrote
TIMEFORMAT='%U %S'
processor_time() {
  awk 'NF == 2 { total = $1 + $2 } END { printf "%.0f", total }' "$1"
}
export TIMEFORMAT
export -f processor_time

# Build what several tests share before they run side by side. The top-level
# testbenches are not among them: the test tb_build makes them while the unit
# tests run, and a top-level test that starts first waits for its lock.
echo "prebuild: model, shared unit testbenches and clips, $jobs at a time"
start=$SECONDS
{ time ${MAKE:-make} --no-print-directory -j "$jobs" test-prebuild > "$log_dir/prebuild.log" 2>&1; } 2> "$log_dir/prebuild.time"
if [[ $? -ne 0 ]]; then
  tail -20 "$log_dir/prebuild.log"
  echo "FAIL prebuild, log in $log_dir/prebuild.log"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "prebuild: done ($((SECONDS - start)) s, $(processor_time "$log_dir/prebuild.time") s of processor time)"

# Run one test. It passes when it exits cleanly, reports PASS, and reports no
# FAIL, simulator error or failed assertion. A figure that it reports as MISS
# is judged apart, so a missed figure alone does not fail the test.
run_one() {
  local test=$1
  local log="$log_dir/$test.log"
  local start=$SECONDS
  local result=FAIL
  local status cpu
  echo "RUN  $test"
  { time ${MAKE:-make} --no-print-directory "test-$test" > "$log" 2>&1; } 2> "$log_dir/$test.time"
  status=$?
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log" && ! grep -qE '^FAIL|%Error|Assertion failed' "$log"; then
    result=PASS
  fi
  cpu=$(processor_time "$log_dir/$test.time")
  echo "$result $((SECONDS - start)) $cpu" > "$log_dir/$test.result"
  echo "DONE $test: $result ($((SECONDS - start)) s, $cpu s of processor time)"
}
export -f run_one
export log_dir MAKE

# Start the tests of this set named in TEST_ORDER first, in that order, and then
# the others in the registered order
declare -A registered
for test in "$@"; do
  registered[$test]=1
done
order=()
declare -A placed
for test in ${TEST_ORDER:-}; do
  [[ -z ${registered[$test]+set} || -n ${placed[$test]+set} ]] && continue
  order+=("$test")
  placed[$test]=1
done
for test in "$@"; do
  [[ -n ${placed[$test]+set} ]] || order+=("$test")
done

echo "running $# tests, $jobs at a time"
start=$SECONDS
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}
echo "tests: done ($((SECONDS - start)) s)"

# Run the checks over the results of the others last
for test in ${FINAL_TESTS:-}; do
  run_one "$test"
  set -- "$@" "$test"
done

# Report every test in the registered order, each with its figures
passed=0
failed=0
unexpected=0
figures_met=0
figures_missed=0
figures_unlisted=0
figures_unmeasured=0
figures_unparsed=0
total_cpu=0
# The start of a line that reports a figure, and the one form that it must have
figure_start='^[[:space:][:cntrl:]]*(MET|MISS)([^[:alnum:]_]|$)'
figure_form='^(MET|MISS) ([a-z0-9_]+)\.([a-z][a-z0-9_]*): ([^[:space:][:cntrl:]][^[:cntrl:]]*)$'
declare -A ran
declare -A reported
for test in "$@"; do
  log="$log_dir/$test.log"
  ran[$test]=1
  if [[ -f "$log_dir/$test.result" ]]; then
    read -r result elapsed cpu < "$log_dir/$test.result"
  else
    result=FAIL
    elapsed=0
    cpu=0
    echo "     no result: $test did not run to its end"
  fi
  total_cpu=$((total_cpu + ${cpu:-0}))

  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    if [[ -n "${known_reason[$test]+set}" ]]; then
      echo "PASS $test (${elapsed} s, ${cpu} s of processor time), listed as a known issue: ${known_reason[$test]}"
    else
      echo "PASS $test (${elapsed} s, ${cpu} s of processor time)"
    fi
  else
    failed=$((failed + 1))
    grep -E '^(FAIL|ERROR)|%Error|Assertion' "$log" 2>/dev/null | head -5 | sed 's/^/     /'
    if [[ -n "${known_reason[$test]+set}" ]]; then
      echo "FAIL $test (${elapsed} s, ${cpu} s of processor time), known issue: ${known_reason[$test]}"
    else
      echo "FAIL $test (${elapsed} s, ${cpu} s of processor time), log in $log"
      unexpected=$((unexpected + 1))
    fi
  fi

  # Judge each figure by its own name; a test listed as a whole covers its figures.
  # Every line whose first word is MET or MISS is a figure line, and it must be
  # exactly "MET test.figure: text" or "MISS test.figure: text" with this test's
  # name. Null bytes become control characters first, so that a line that a
  # simulator padded with them is caught rather than read as a clean one.
  while IFS= read -r line; do
    shown=${line//[[:cntrl:]]/?}
    if [[ ! $line =~ $figure_form ]]; then
      echo "UNPARSED $test: \"$shown\" is not of the form \"MET|MISS test.figure: text\""
      figures_unparsed=$((figures_unparsed + 1))
      continue
    fi
    verdict=${BASH_REMATCH[1]}
    figure=${BASH_REMATCH[2]}.${BASH_REMATCH[3]}
    text=${BASH_REMATCH[4]}
    if [[ ${BASH_REMATCH[2]} != "$test" ]]; then
      echo "UNPARSED $test: \"$shown\" names a figure of another test"
      figures_unparsed=$((figures_unparsed + 1))
      continue
    fi
    if [[ -n ${reported[$figure]+set} ]]; then
      echo "UNPARSED $test: \"$shown\" reports $figure a second time"
      figures_unparsed=$((figures_unparsed + 1))
      continue
    fi
    reported[$figure]=1
    if [[ $verdict == MET ]]; then
      figures_met=$((figures_met + 1))
      if [[ -n "${known_reason[$figure]+set}" ]]; then
        echo "MET  $figure: $text, listed as a known issue"
      else
        echo "MET  $figure: $text"
      fi
      continue
    fi
    figures_missed=$((figures_missed + 1))
    if [[ -n "${known_reason[$figure]+set}" ]]; then
      echo "MISS $figure: $text, known issue: ${known_reason[$figure]}"
    elif [[ -n "${known_reason[$test]+set}" ]]; then
      echo "MISS $figure: $text, known issue of $test"
    else
      echo "MISS $figure: $text, not a known issue"
      figures_unlisted=$((figures_unlisted + 1))
    fi
  done < <(tr '\000' '\001' 2> /dev/null < "$log" | grep -aE "$figure_start")
done

# A listed figure of a test that ran must have been reported. REGISTERED_TESTS,
# which make passes, also finds listed figures of tests that do not exist.
for name in "${known_names[@]}"; do
  [[ $name == *.* ]] || continue
  test=${name%%.*}
  if [[ -n "${ran[$test]+set}" ]]; then
    if [[ -z "${reported[$name]+set}" ]]; then
      echo "NOT MEASURED $name: $test ran but did not report this figure"
      figures_unmeasured=$((figures_unmeasured + 1))
    fi
  elif [[ -n "${REGISTERED_TESTS+set}" && " $REGISTERED_TESTS " != *" $test "* ]]; then
    echo "NOT MEASURED $name: no registered test $test reports it"
    figures_unmeasured=$((figures_unmeasured + 1))
  else
    echo "not run: $name, whose test $test is not in this set"
  fi
done

echo "tests: $total_cpu s of processor time in all"
echo "figures: $figures_met met, $figures_missed missed ($figures_unlisted not listed)," \
  "$figures_unmeasured listed but not measured, $figures_unparsed unparsed"
echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 && $figures_unlisted -eq 0 && $figures_unmeasured -eq 0 && $figures_unparsed -eq 0 ]]
