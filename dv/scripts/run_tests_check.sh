#!/usr/bin/env bash
# Test runner check on made-up logs
set -uo pipefail

build=${BUILD:-build}
work="$build/runner_check"
runner=$(dirname "$0")/run_tests.sh
status=0

rm -rf "$work"
mkdir -p "$work/logs"
work=$(cd "$work" && pwd)

# Write a stand-in for make that prints the made-up log of each test
cat > "$work/make" << 'EOF'
#!/usr/bin/env bash
target=${!#}
[[ $target == test-prebuild ]] && exit 0
cat "$RUNNER_CHECK_LOGS/${target#test-}.log"
EOF
chmod +x "$work/make"

# List one figure of each case that a listed figure needs
cat > "$work/known_issues.txt" << 'EOF'
listed_miss.speed made-up miss that is listed
padded_met.speed made-up figure that the padded line must not measure
EOF

cases=()

# Write the log of a case, one argument a line, with the PASS line at its end
write_log() {
  local name=$1
  shift
  cases+=("$name")
  printf '%b\n' "$@" "PASS $name" > "$work/logs/$name.log"
}

# Run the runner on one case and compare its exit status and figure summary
check_case() {
  local name=$1 expected_status=$2 expected_summary=$3
  local out="$work/$name.out" actual_status summary
  RUNNER_CHECK_LOGS="$work/logs" BUILD="$work/build_$name" MAKE="$work/make" TEST_JOBS=1 TEST_ORDER= \
    FINAL_TESTS= REGISTERED_TESTS="${cases[*]}" "$runner" "$work/known_issues.txt" "$name" > "$out" 2>&1
  actual_status=$?
  [[ $actual_status -eq 0 ]] || actual_status=1
  summary=$(grep '^figures: ' "$out")
  if [[ $actual_status -eq $expected_status && $summary == "figures: $expected_summary" ]]; then
    echo "runner_check: $name: exit $actual_status, $summary"
    return
  fi
  echo "runner_check: $name: exit $actual_status and \"$summary\", expected exit $expected_status and" \
    "\"figures: $expected_summary\""
  sed 's/^/  | /' "$out"
  status=1
}

# Make up the logs
write_log clean_met "MET clean_met.speed: 4 of 5"
write_log unlisted_miss "MISS unlisted_miss.size: 6 of 5"
write_log listed_miss "MISS listed_miss.speed: 6 of 5"
write_log padded_met " MET padded_met.speed: 4 of 5"
write_log null_met "\0MET null_met.speed: 4 of 5"
write_log malformed "MET malformed.speed 4 of 5" "MET  malformed.speed: 4 of 5" "MISS malformed.speed:" \
  "MET speed: 4 of 5" "MISS" "MET\tmalformed.speed: 4 of 5" "MET malformed.speed: 4 of 5\r" \
  "MET: malformed.speed 4 of 5" "MISS malformed.Speed: 6 of 5"
write_log other_test "MET clean_met.speed: 4 of 5"
write_log twice "MET twice.speed: 4 of 5" "MISS twice.speed: 6 of 5"
write_log lookalike "METRIC speed: 4" "MISSING speed" "[10] figure lookalike.speed met: 4 of 5" \
  "cover point gve_top.speed not hit" "rd-check: judged on its MET or MISS line"

# Check that every figure line is judged and every other one fails the run
echo "runner_check: ${#cases[@]} made-up logs through $runner"
check_case clean_met 0 "1 met, 0 missed (0 not listed), 0 listed but not measured, 0 unparsed"
check_case unlisted_miss 1 "0 met, 1 missed (1 not listed), 0 listed but not measured, 0 unparsed"
check_case listed_miss 0 "0 met, 1 missed (0 not listed), 0 listed but not measured, 0 unparsed"
check_case padded_met 1 "0 met, 0 missed (0 not listed), 1 listed but not measured, 1 unparsed"
check_case null_met 1 "0 met, 0 missed (0 not listed), 0 listed but not measured, 1 unparsed"
check_case malformed 1 "0 met, 0 missed (0 not listed), 0 listed but not measured, 9 unparsed"
check_case other_test 1 "0 met, 0 missed (0 not listed), 0 listed but not measured, 1 unparsed"
check_case twice 1 "1 met, 0 missed (0 not listed), 0 listed but not measured, 1 unparsed"
check_case lookalike 0 "0 met, 0 missed (0 not listed), 0 listed but not measured, 0 unparsed"

[[ $status -eq 0 ]] && echo "PASS runner_check" || echo "FAIL runner_check, outputs in $work"
exit $status
