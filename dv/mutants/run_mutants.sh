#!/usr/bin/env bash
# Mutant runner
set -uo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
survivors=${MUTANT_SURVIVORS:-dv/mutants/survivors.txt}
work=${MUTANT_WORK:-build/mutants}
top_test=${MUTANT_TOP_TEST:-top_partial_ctu}
jobs=${MUTANT_JOBS:-2}
units=${MUTANT_UNITS:-all}

# Own tests of each unit; units without a testbench of their own have none
unit_tests() {
  case $1 in
    cabac) echo "unit_cabac unit_cabac_ff_carry" ;;
    xfm) echo "unit_xfm" ;;
    inv) echo "unit_inv" ;;
    common) echo "common_fifo_d5 common_fifo_d8 common_skid common_ram_sp common_ram_1r1w" ;;
    nbr) echo "unit_nbr" ;;
    intra) echo "unit_intra unit_presel" ;;
    *) echo "" ;;
  esac
}

# Run one mutant on its own copy of the sources and print one result line
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6
  local copy=$work/$id
  local log=$copy.log
  local test status

  # A listed survivor is not run again when only unlisted survivors matter
  if [[ ${MUTANT_SKIP_LISTED:-0} == 1 ]] && grep -q "^$id " "$survivors" 2>/dev/null; then
    echo "$id $unit SURVIVED listed in $survivors, not run again"
    return
  fi

  rm -rf "$copy"
  mkdir -p "$copy"
  cp -rp rtl dv sw Makefile "$copy"/
  : > "$log"

  # Apply the mutant to its line, which must still hold the old text
  if ! python3 dv/mutants/apply_mutant.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id $unit LINE_GONE $file:$line"
    return
  fi

  # Own tests first, then the short top-level test
  for test in $(unit_tests "$unit") "$top_test"; do
    make -C "$copy" --no-print-directory "test-$test" BUILD=build TB_CASES="$cases" >> "$log" 2>&1
    status=$?
    if grep -qE '^FAIL .*build' "$log"; then
      echo "$id $unit BUILD_ERROR $test"
      return
    fi
    if [[ $status -ne 0 ]] || grep -q '^FAIL' "$log"; then
      if grep -q 'watchdog' "$log"; then
        echo "$id $unit KILLED $test (cycle watchdog)"
      else
        echo "$id $unit KILLED $test"
      fi
      rm -rf "$copy"
      return
    fi
  done
  echo "$id $unit SURVIVED $(unit_tests "$unit") $top_test"
  rm -rf "$copy"
}
export -f run_one unit_tests
export work top_test cases survivors

if [[ ! -f $table ]]; then
  echo "FAIL mutants: table $table is missing"
  exit 1
fi
mkdir -p "$work"

# Make the clips once for every copy
cases=$(cd "$(dirname "$work")" && pwd)/cases
make --no-print-directory tb-cases BUILD="$(dirname "$work")" > /dev/null \
  || { echo "FAIL mutants: the clips could not be made"; exit 1; }

# Select the rows of the chosen units
rows=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' -v units=" $units " \
  'units == " all " || index(units, " " $2 " ") { print }')
count=$(printf '%s\n' "$rows" | grep -c . || true)
if [[ $count -eq 0 ]]; then
  echo "FAIL mutants: no rows for units: $units"
  exit 1
fi
echo "mutants: running $count rows of $table ($jobs at a time), units: $units"

results=$work/results.txt
printf '%s\n' "$rows" | while IFS=$'\t' read -r id unit file line class operator old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$results"

# Count the outcomes and check every survivor against the list of reasons
killed=$(grep -c ' KILLED ' "$results" || true)
survived=$(grep -c ' SURVIVED ' "$results" || true)
broken=$(grep -cE ' (BUILD_ERROR|LINE_GONE) ' "$results" || true)
unlisted=0
while read -r id _; do
  if ! grep -q "^$id " "$survivors" 2>/dev/null; then
    echo "mutants: $id survived and has no reason in $survivors"
    unlisted=$((unlisted + 1))
  fi
done < <(grep ' SURVIVED ' "$results")
echo "mutants: $killed killed, $survived survived, $broken did not build or lost their line"

if [[ $((killed + survived + broken)) -ne $count ]]; then
  echo "FAIL mutants: $count rows run but $((killed + survived + broken)) results"
  exit 1
fi
if [[ $unlisted -ne 0 || $broken -ne 0 ]]; then
  echo "FAIL mutants"
  exit 1
fi
echo "PASS mutants"
