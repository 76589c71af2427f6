#!/usr/bin/env bash
# Merge the coverage data of the test set and check it against the targets
set -uo pipefail

known_issues_file=$1
shift
build=${BUILD:-build}
data="$build/coverage/data"
out="$build/coverage"
# The units scope checks the data that the unit tests of make test left, and the
# run scope the data of all tests of make test COVERAGE=1, both without a rerun
scope=${COVERAGE_SCOPE:-all}
known_name=coverage
if [[ $scope == units ]]; then
  out="$build/coverage/units"
  known_name=coverage_units
fi
stamp="$out/complete"
exclusions=dv/coverage/exclusions.txt
waivers=dv/coverage/cover_waivers.txt
line_target=${COVERAGE_LINE_TARGET:-90}
branch_target=${COVERAGE_BRANCH_TARGET:-90}
status=0

fail() {
  echo "FAIL coverage: $*"
  status=1
}

for file in "$known_issues_file" "$exclusions" "$waivers"; do
  [[ -f $file ]] || { echo "FAIL coverage: $file is missing"; exit 1; }
done
command -v verilator_coverage > /dev/null || { echo "FAIL coverage: verilator_coverage is not on PATH"; exit 1; }

# Run the test set when the last make test left no data for these sources
mkdir -p "$out"
if [[ $scope == units ]]; then
  echo "coverage: lines and branches of the $# unit tests of this make test"
elif [[ $scope == run ]]; then
  echo "coverage: lines, branches and cover points of the $# tests of this make test"
elif [[ $scope == all ]]; then
  newer=""
  [[ -f $stamp ]] && newer=$(find rtl dv Makefile -type f -newer "$stamp" \( -name '*.sv' -o -name '*.svh' \
    -o -name '*.c' -o -name '*.h' -o -name '*.f' -o -name '*.vlt' -o -name '*.mk' -o -name Makefile \) | head -1)
  if [[ ! -f $stamp || -n $newer ]]; then
    echo "coverage: no complete data for these sources${newer:+ ($newer changed)}, running $# tests"
    rm -rf "$data" "$stamp"
    mkdir -p "$data"
    if BUILD=$build MAKE=${MAKE:-make} dv/scripts/run_tests.sh "$known_issues_file" "$@"; then
      touch "$stamp"
    else
      fail "tests failed that are not known issues, so their data is incomplete"
    fi
  else
    echo "coverage: using the data of the last make test"
  fi
else
  echo "FAIL coverage: unknown scope $scope"
  exit 1
fi

# Every test must have left data, unless it is a known issue
for test in "$@"; do
  if ! compgen -G "$data/$test.dat" > /dev/null && ! compgen -G "$data/$test.*.dat" > /dev/null; then
    if grep -q "^$test " "$known_issues_file"; then
      echo "coverage: no data from $test, a known issue"
    else
      fail "no data from $test"
    fi
  fi
done
files=()
for test in "$@"; do
  for file in "$data/$test.dat" "$data/$test".*.dat; do
    [[ -f $file ]] && files+=("$file")
  done
done
[[ ${#files[@]} -gt 0 ]] || { echo "FAIL coverage: no data of these tests in $data"; exit 1; }

# Check every data file before the merge, which drops lines it cannot read
for file in "${files[@]}"; do
  bad_line=$(awk 'FNR == 1 && /^# SystemC::Coverage-/ { next } !/^C \047.*\047 [0-9]+$/ { print FNR ": " $0; exit }' "$file")
  [[ -z $bad_line ]] || { echo "FAIL coverage: unparsed line in $file, line $bad_line"; exit 1; }
  [[ -s $file ]] || { echo "FAIL coverage: $file is empty"; exit 1; }
done

# Merge with the standard tool
echo "coverage: merging ${#files[@]} data files"
verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "FAIL coverage: merge"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" > "$out/info.log" 2>&1 \
  || { cat "$out/info.log"; echo "FAIL coverage: lcov export"; exit 1; }

# Sum lines of the RTL per unit folder from the lcov export, and branches from
# the data file, where a branch counts once however many instances carry it.
# The listed exclusions are left out.
awk -v line_target="$line_target" -v branch_target="$branch_target" '
  function unit_of(path, parts) {
    split(path, parts, "/")
    return (parts[2] ~ /\.sv$/) ? "top" : parts[2]
  }
  function excluded(path, line, i) {
    for (i = 1; i <= rules; i++)
      if ((path == rule_file[i] || (rule_file[i] ~ /\/$/ && index(path, rule_file[i]) == 1)) &&
          line >= rule_first[i] && line <= rule_last[i]) return 1
    return 0
  }
  function percent(hit, total) { return total ? 100 * hit / total : 100 }
  FNR == NR {
    if ($0 ~ /^#/ || NF == 0) next
    if ($1 !~ /^rtl\/[^:]*(:[0-9]+(-[0-9]+)?)?$/ || NF < 2) {
      printf "FAIL coverage: exclusion without an RTL place and a reason: %s\n", $0; bad = 1; next
    }
    split($1, place, ":")
    rules++
    rule_file[rules] = place[1]
    rule_first[rules] = 0
    rule_last[rules] = 1e9
    if (place[2] != "") {
      split(place[2], span, "-")
      rule_first[rules] = span[1] + 0
      rule_last[rules] = (span[2] == "") ? span[1] + 0 : span[2] + 0
    }
    next
  }
  /^SF:/ { path = substr($0, 4); sub("^.*/rtl/", "rtl/", path); keep = (path ~ /^rtl\//); unit = unit_of(path); next }
  /^DA:/ {
    if (!keep) next
    split(substr($0, 4), field, ",")
    if (excluded(path, field[1] + 0)) { excluded_lines++; next }
    lines[unit]++
    if (field[2] + 0 > 0) lines_hit[unit]++
    next
  }
  FILENAME ~ /\.dat$/ {
    if (FNR == 1 && $0 ~ /^# SystemC::Coverage-/) next
    if ($0 !~ /^C \047.*\047 [0-9]+$/) { printf "FAIL coverage: unparsed line in the merged data: %s\n", $0; bad = 1; next }
    key = $0
    hits = key
    sub(/^.*\047 /, "", hits)
    n = split(key, field, "\001")
    type = ""; file = ""; line = ""; column = ""; name = ""
    for (i = 1; i <= n; i++) {
      if (field[i] ~ /^t\002/) type = substr(field[i], 3)
      if (field[i] ~ /^f\002/) file = substr(field[i], 3)
      if (field[i] ~ /^l\002/) line = substr(field[i], 3)
      if (field[i] ~ /^n\002/) column = substr(field[i], 3)
      if (field[i] ~ /^o\002/) name = substr(field[i], 3)
    }
    if (type != "branch") next
    sub("^.*/rtl/", "rtl/", file)
    if (file !~ /^rtl\//) next
    if (excluded(file, line + 0)) { excluded_branch[file, line, column, name] = 1; next }
    branch_unit[file, line, column, name] = unit_of(file)
    branch_count[file, line, column, name] += hits
    next
  }
  /^BRDA:/ { next }
  /^(TN|FN|FNDA|FNF|FNH|LF|LH|BRF|BRH):/ || /^end_of_record$/ { next }
  { printf "FAIL coverage: unparsed line in the lcov export: %s\n", $0; bad = 1 }
  END {
    for (key in branch_unit) {
      branches[branch_unit[key]]++
      if (branch_count[key] > 0) branches_hit[branch_unit[key]]++
    }
    for (key in excluded_branch) excluded_branches++
    printf "%-8s %18s %18s\n", "unit", "lines", "branches"
    for (unit in lines) names[++count] = unit
    for (unit in branches) if (!(unit in lines)) names[++count] = unit
    for (i = 1; i <= count; i++)
      for (j = i + 1; j <= count; j++)
        if (names[j] < names[i]) { swap = names[i]; names[i] = names[j]; names[j] = swap }
    for (i = 1; i <= count; i++) {
      unit = names[i]
      printf "%-8s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", unit, percent(lines_hit[unit], lines[unit]),
        lines_hit[unit], lines[unit], percent(branches_hit[unit], branches[unit]), branches_hit[unit],
        branches[unit]
      all_lines += lines[unit]; all_lines_hit += lines_hit[unit]
      all_branches += branches[unit]; all_branches_hit += branches_hit[unit]
    }
    printf "%-8s %6.1f%% %5d/%-5d %6.1f%% %5d/%-5d\n", "all", percent(all_lines_hit, all_lines), all_lines_hit,
      all_lines, percent(all_branches_hit, all_branches), all_branches_hit, all_branches
    printf "excluded: %d line points and %d branch points\n", excluded_lines, excluded_branches
    if (all_lines == 0 || all_branches == 0) { print "FAIL coverage: no RTL points in the data"; exit 1 }
    if (bad) exit 1
    below = 0
    if (percent(all_lines_hit, all_lines) < line_target) {
      printf "coverage: lines below the %d%% target\n", line_target; below = 1
    }
    if (percent(all_branches_hit, all_branches) < branch_target) {
      printf "coverage: branches below the %d%% target\n", branch_target; below = 1
    }
    exit below ? 2 : 0
  }
' "$exclusions" "$out/merged.info" "$out/merged.dat" | tee "$out/summary.txt"
case ${PIPESTATUS[0]} in
  0) ;;
  2)
    if grep -q "^$known_name " "$known_issues_file"; then
      echo "coverage: below target, a known issue"
    else
      fail "line or branch coverage below target"
    fi
    ;;
  *) fail "summary" ;;
esac

# Cover points: every covergroup bin and cover property must be hit, unless waived,
# and a waived point that is hit fails, so that no stale waiver stays listed.
# They sit in the top-level testbench, so the units scope has none.
if [[ $scope == units ]]; then
  echo "coverage: cover points are checked by make coverage, over the top-level tests"
  [[ $status -eq 0 ]] && echo "PASS coverage of the unit tests" || echo "FAIL coverage of the unit tests, reports in $out"
  exit $status
fi

awk -v waivers="$waivers" '
  BEGIN {
    while ((getline entry < waivers) > 0) {
      if (entry ~ /^#/ || entry == "") continue
      if (split(entry, word, " ") < 2) { printf "FAIL coverage: waiver without a reason: %s\n", entry; bad = 1; continue }
      waived[word[1]] = 1
    }
  }
  FNR == 1 && /^# SystemC::Coverage-/ { next }
  !/^C \047.*\047 [0-9]+$/ { printf "FAIL coverage: unparsed line in the merged data: %s\n", $0; bad = 1; next }
  {
    key = $0
    sub(/^C \047/, "", key)
    count = key
    sub(/^.*\047 /, "", count)
    sub(/\047 [0-9]+$/, "", key)
    n = split(key, field, "\001")
    type = ""; hier = ""
    for (i = 1; i <= n; i++) {
      if (field[i] ~ /^t\002/) type = substr(field[i], 3)
      if (field[i] ~ /^h\002/) hier = substr(field[i], 3)
    }
    if (type != "covergroup" && type != "user") next
    if (hier == "") { printf "FAIL coverage: cover point without a name: %s\n", key; bad = 1; next }
    total[hier] += count
  }
  END {
    for (hier in total) {
      points++
      seen[hier] = 1
      if (total[hier] > 0) {
        hit++
        if (hier in waived) {
          printf "FAIL coverage: waived point %s is hit (%d), so its waiver must go\n", hier, total[hier]
          bad = 1
        }
        continue
      }
      if (hier in waived) { printf "cover point %s not hit, waived\n", hier; waived_misses++; continue }
      printf "cover point %s not hit\n", hier
      misses++
    }
    for (hier in waived) if (!(hier in seen)) { printf "FAIL coverage: waiver for unknown point %s\n", hier; bad = 1 }
    printf "cover points: %d of %d hit, %d waived, %d missed\n", hit, points, waived_misses, misses
    if (points == 0) { print "FAIL coverage: no cover points in the data"; exit 1 }
    exit (bad || misses) ? 1 : 0
  }
' "$out/merged.dat" | tee "$out/cover_points.txt"
[[ ${PIPESTATUS[0]} -eq 0 ]] || fail "cover points missed or a waiver stale"

[[ $status -eq 0 ]] && echo "PASS coverage" || echo "FAIL coverage, reports in $out"
exit $status
