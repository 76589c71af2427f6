#!/usr/bin/env bash
# Mutant runner
set -uo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
survivors=${MUTANT_SURVIVORS:-dv/mutants/survivors.txt}
work=${MUTANT_WORK:-build/mutants}
top_test=${MUTANT_TOP_TEST:-top_partial_ctu}
jobs=${MUTANT_JOBS:-2}
units=${MUTANT_UNITS:-all}
ids=${MUTANT_IDS:-all}
time_limit=${MUTANT_TIME_LIMIT:-5400}
# Compile jobs of each copy's build. One job per copy keeps the memory of two
# copies beside make test's own builds low, because the largest file of the
# pre-selection testbench alone takes about 3.7 GB to compile.
build_jobs=${MUTANT_BUILD_JOBS:-1}
# C++ optimization of the top-level testbench of a mutant copy. A fault renumbers
# most of the generated C++, so the compiler cache of make test finds little to
# reuse, and -O0 builds several times as fast. The unit testbenches are always
# compiled at -O0.
optimize=${MUTANT_OPTIMIZE:--O0}

# Own tests of each unit; units without a testbench of their own have none
unit_tests() {
  case $1 in
    cabac) echo "unit_cabac unit_cabac_ff_carry" ;;
    xfm) echo "unit_xfm_scan unit_xfm" ;;
    inv) echo "unit_inv" ;;
    common) echo "common_fifo_d5 common_fifo_d8 common_skid common_ram_sp common_ram_1r1w" ;;
    nbr) echo "unit_nbr" ;;
    intra) echo "unit_intra unit_presel" ;;
    regs) echo "unit_regs" ;;
    bin) echo "unit_bin" ;;
    fetch) echo "unit_fetch" ;;
    rate) echo "unit_rate unit_rate_lane" ;;
    pack) echo "unit_pack" ;;
    *) echo "" ;;
  esac
}

# Make variable that lists the RTL of each unit test
source_variable() {
  case $1 in
    common_*) echo "$1_SOURCES" ;;
    unit_xfm) echo "XFM_RTL" ;;
    unit_xfm_scan) echo "XFM_SCAN_RTL" ;;
    unit_inv) echo "INV_RTL" ;;
    unit_cabac | unit_cabac_ff_carry) echo "CABAC_SOURCES" ;;
    unit_nbr) echo "NBR_RTL" ;;
    unit_intra) echo "INTRA_RTL" ;;
    unit_presel) echo "PRESEL_RTL" ;;
    unit_regs) echo "REGS_RTL" ;;
    unit_bin) echo "BIN_RTL" ;;
    unit_fetch) echo "FETCH_RTL" ;;
    unit_rate) echo "RATE_RTL" ;;
    unit_rate_lane) echo "RATE_LANE_RTL" ;;
    unit_pack) echo "PACK_RTL" ;;
  esac
}

# Run one test on a copy. A kill needs a failure after the simulator started;
# a build error or the wall-clock limit is never a kill.
run_test() {
  local copy=$1 test=$2 log=$3
  local status
  local flags=()
  [[ -n $optimize ]] && flags=(OPT_FAST="$optimize" TB_OPTIMIZE="$optimize")
  timeout "$time_limit" make -C "$copy" --no-print-directory "test-$test" BUILD=build BUILD_JOBS="$build_jobs" COVERAGE=0 UNIT_COVERAGE=0 TB_CASES="$cases" \
    TB_BUILD_LOCK="$tb_lock" "${flags[@]}" $shared > "$log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "TIMEOUT"
  elif grep -qE '^FAIL .*build' "$log" || ! grep -q ': running' "$log"; then
    [[ $status -ne 0 ]] && echo "BUILD_ERROR" || echo "NOT_RUN"
  elif [[ $status -ne 0 ]] || grep -q '^FAIL' "$log"; then
    grep -q 'watchdog' "$log" && echo "KILLED_WATCHDOG" || echo "KILLED"
  else
    echo "PASSED"
  fi
}

# Run one mutant on its own copy of the sources and print one result line
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 named=$7
  local copy=$work/$id
  local log=$copy.log
  local start=$SECONDS
  local applied outcome test tests=""

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -rp rtl dv sw Makefile "$copy"/
  : > "$log"

  # Apply the mutant to its line, found by its old text if it moved
  applied=$(python3 dv/mutants/apply_mutant.py "$copy/$file" "$line" "$old" "$new")
  if [[ $? -ne 0 ]]; then
    echo "$id $unit LINE_GONE $file:$line, $applied"
    rm -rf "$copy"
    return
  fi
  [[ $applied != "line $line" ]] && applied="$applied (moved from $line)"

  # A listed survivor whose line is still there is not run again when only unlisted survivors matter
  if [[ ${MUTANT_SKIP_LISTED:-0} == 1 ]] && grep -q "^$id " "$survivors" 2>/dev/null; then
    echo "$id $unit SURVIVED listed in $survivors, not run again ($file $applied)"
    rm -rf "$copy"
    return
  fi

  # The row's own test first, the shortest that kills it, then the unit's tests
  # that compile the mutated file and the short top-level test, in case it survives
  [[ $named =~ ^(unit|common|top)_[a-z0-9_]+$ ]] && tests=" $named"
  for test in $(unit_tests "$unit"); do
    [[ $test == "$named" ]] && continue
    grep -q "^$test .* $file\( \|$\)" "$work/sources.txt" && tests="$tests $test"
  done
  [[ $top_test == "$named" ]] || tests="$tests $top_test"

  for test in $tests; do
    echo "== $test" >> "$log"
    outcome=$(run_test "$copy" "$test" "$copy.$test.log")
    cat "$copy.$test.log" >> "$log"
    rm -f "$copy.$test.log"
    case $outcome in
      KILLED)
        echo "$id $unit KILLED $test ($((SECONDS - start)) s, $file $applied)" ;;
      KILLED_WATCHDOG)
        echo "$id $unit KILLED $test (cycle watchdog, $((SECONDS - start)) s, $file $applied)" ;;
      PASSED)
        continue ;;
      *)
        echo "$id $unit $outcome $test ($((SECONDS - start)) s, log $log)" ;;
    esac
    rm -rf "$copy"
    return
  done
  echo "$id $unit SURVIVED$tests ($((SECONDS - start)) s, $file $applied)"
  rm -rf "$copy"
}
export -f run_one run_test unit_tests
export work top_test cases survivors time_limit optimize shared tb_lock build_jobs

if [[ ! -f $table ]]; then
  echo "FAIL mutants: table $table is missing"
  exit 1
fi
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Make the clips once for every copy
cases=$(cd "$(dirname "$work")" && pwd)/cases
make --no-print-directory tb-cases BUILD="$(dirname "$work")" > /dev/null \
  || { echo "FAIL mutants: the clips could not be made"; exit 1; }

# Build the reference model library once, where make test builds it; no mutant touches it
model_lib=$(make -s --no-print-directory print-MODEL_LIB BUILD="$(dirname "$work")")
echo "mutants: sharing the model library $model_lib"
make --no-print-directory "$model_lib" BUILD="$(dirname "$work")" > "$work/model.log" 2>&1 \
  || { tail -20 "$work/model.log"; echo "FAIL mutants: the model library could not be built"; exit 1; }
shared="TB_MODEL_LIB=$model_lib INTRA_MODEL_LIB=$model_lib RATE_MODEL_LIB=$model_lib"
# Take the lock of make test's top-level builds, so that no two run at once
tb_lock=$(make -s --no-print-directory print-TB_BUILD_LOCK BUILD="$(dirname "$work")")
mkdir -p "$(dirname "$tb_lock")" || { echo "FAIL mutants: no folder for the lock $tb_lock"; exit 1; }
tb_lock=$(cd "$(dirname "$tb_lock")" && pwd)/$(basename "$tb_lock")

# Select the rows of the chosen units and ids
rows=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' -v units=" $units " -v ids=" $ids " \
  '(units == " all " || index(units, " " $2 " ")) && (ids == " all " || index(ids, " " $1 " ")) { print }')
count=$(printf '%s\n' "$rows" | grep -c . || true)
if [[ $count -eq 0 ]]; then
  echo "FAIL mutants: no rows for units: $units, ids: $ids"
  exit 1
fi

# Start the rows of the units with the largest testbenches first, and leave the
# rows that need a top-level build to the end, when make test has built its own
rank() {
  case $1 in
    intra) echo 1 ;;
    fetch) echo 2 ;;
    nbr | inv) echo 3 ;;
    *) [[ -n $(unit_tests "$1") ]] && echo 4 || echo 5 ;;
  esac
}
rows=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id unit rest; do
  printf '%s\t%s\t%s\t%s\n' "$(rank "$unit")" "$id" "$unit" "$rest"
done | sort -s -t$'\t' -k1,1 | cut -f2-)

# List the RTL of each unit test, to run only the tests that compile a row's file
: > "$work/sources.txt"
for unit in $(printf '%s\n' "$rows" | cut -f2 | sort -u); do
  for test in $(unit_tests "$unit"); do
    sources=$(make -s --no-print-directory "print-$(source_variable "$test")")
    if [[ -z $sources ]]; then
      echo "FAIL mutants: no source list for $test"
      exit 1
    fi
    echo "$test $sources" >> "$work/sources.txt"
  done
done

echo "mutants: running $count rows of $table ($jobs at a time, C++ ${optimize:-as in make test}), units: $units, ids: $ids"
start=$SECONDS
results=$work/results.txt
printf '%s\n' "$rows" | while IFS=$'\t' read -r id unit file line class operator old new test _; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "${test%% *}"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$results"

# Run a row that did not build or run once more, alone, because a compile killed
# for memory beside other builds is no result; its second outcome stands
retry=$(grep -E ' (BUILD_ERROR|NOT_RUN|TIMEOUT) ' "$results" | cut -d' ' -f1)
for id in $retry; do
  echo "mutants: $id did not build or run ($(grep "^$id " "$results" | cut -d' ' -f3-)), running it again alone"
  cp "$work/$id.log" "$work/$id.first.log"
  row=$(printf '%s\n' "$rows" | awk -F'\t' -v id="$id" '$1 == id')
  IFS=$'\t' read -r _ unit file line _ _ old new test _ <<< "$row"
  again=$(run_one "$id" "$unit" "$file" "$line" "$old" "$new" "${test%% *}")
  echo "$again"
  grep -v "^$id " "$results" > "$results.tmp"
  echo "$again" >> "$results.tmp"
  mv "$results.tmp" "$results"
done

# Count the outcomes and check every survivor against the list of reasons
killed=$(grep -c ' KILLED ' "$results" || true)
survived=$(grep -c ' SURVIVED ' "$results" || true)
gone=$(grep -c ' LINE_GONE ' "$results" || true)
broken=$(grep -cE ' (BUILD_ERROR|NOT_RUN|TIMEOUT) ' "$results" || true)
unlisted=0
while read -r id _; do
  if ! grep -q "^$id " "$survivors" 2>/dev/null; then
    echo "FAIL mutants: $id survived and has no reason in $survivors ($(grep "^$id " "$results" | cut -d' ' -f4-))"
    unlisted=$((unlisted + 1))
  fi
done < <(grep ' SURVIVED ' "$results")

# Name each row that did not build or run, with the first error of its log
while read -r id unit outcome test _; do
  first=$(grep -m1 -E '%Error|error:|Killed|FAIL' "$work/$id.log" | cut -c1-160)
  echo "FAIL mutants: $id $outcome $test twice, first error: ${first:-none in $work/$id.log}"
done < <(grep -E ' (BUILD_ERROR|NOT_RUN|TIMEOUT) ' "$results")
while read -r id unit _ where _; do
  echo "mutants: the line of $id (${where%,}) is gone, so the row must leave the table; it is not a kill"
done < <(grep ' LINE_GONE ' "$results")
echo "mutants: $killed killed, $survived survived, $gone lost their line, $broken did not build or run" \
  "($((SECONDS - start)) s)"

if [[ $((killed + survived + gone + broken)) -ne $count ]]; then
  echo "FAIL mutants: $count rows run but $((killed + survived + gone + broken)) results"
  exit 1
fi
if [[ $unlisted -ne 0 || $gone -ne 0 || $broken -ne 0 ]]; then
  echo "FAIL mutants"
  exit 1
fi
echo "PASS mutants"
