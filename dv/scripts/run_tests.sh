#!/usr/bin/env bash
# Run the registered tests and count the results
set -uo pipefail

known_issues_file=$1
shift
build=${BUILD:-build}
log_dir="$build/tests"
mkdir -p "$log_dir"

# Load the known issues
declare -A known_reason
if [[ ! -f "$known_issues_file" ]]; then
  echo "FAIL known-issues list $known_issues_file is missing"
  echo "0 passed, 1 failed"
  exit 1
fi
while read -r name reason; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  known_reason[$name]=${reason:-no reason given}
done < "$known_issues_file"

passed=0
failed=0
unexpected=0

for test in "$@"; do
  log="$log_dir/$test.log"
  echo "RUN  $test"
  start=$SECONDS

  # A test passes when it exits cleanly, reports PASS and reports no FAIL
  if ${MAKE:-make} --no-print-directory "test-$test" > "$log" 2>&1 \
    && grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  elapsed=$((SECONDS - start))

  if [[ $result == PASS ]]; then
    passed=$((passed + 1))
    if [[ -n "${known_reason[$test]+set}" ]]; then
      echo "PASS $test (${elapsed} s), listed as a known issue: ${known_reason[$test]}"
    else
      echo "PASS $test (${elapsed} s)"
    fi
  else
    failed=$((failed + 1))
    grep -E '^(FAIL|ERROR)|%Error|Assertion' "$log" | head -5 | sed 's/^/     /'
    if [[ -n "${known_reason[$test]+set}" ]]; then
      echo "FAIL $test (${elapsed} s), known issue: ${known_reason[$test]}"
    else
      echo "FAIL $test (${elapsed} s), log in $log"
      unexpected=$((unexpected + 1))
    fi
  fi
done

echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
