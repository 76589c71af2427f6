#!/usr/bin/env bash
# Mutant equivalence check
set -uo pipefail

id=${1:?usage: eqy_mutant.sh MUTANT_ID [WORK]}
work=${2:-build/mutants/eqy}/$id
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
root=$(pwd)

# Find the row
row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
if [[ -z $row ]]; then
  echo "FAIL eqy $id: no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit file line class operator old new _ <<< "$row"
top=$(basename "$file" .sv)

# Apply the mutant to a copy of its file and point a copy of the file list at it
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/$(basename "$file")"
if ! applied=$(python3 dv/mutants/apply_mutant.py "$work/$(basename "$file")" "$line" "$old" "$new"); then
  echo "FAIL eqy $id: line gone, $applied"
  exit 1
fi
sed -e "s#^+incdir+rtl#+incdir+$root/rtl#" -e "s#^rtl/#$root/rtl/#" rtl/gve_top.f > "$work/gold.f"
sed -e "s#^$root/$file\$#$root/$work/$(basename "$file")#" "$work/gold.f" > "$work/gate.f"
if cmp -s "$work/gold.f" "$work/gate.f"; then
  echo "FAIL eqy $id: $file is not in rtl/gve_top.f"
  exit 1
fi
sed -e "s#@ROOT@#$root#g" -e "s#@TOP@#$top#g" -e "s#@GOLD_LIST@#$root/$work/gold.f#" \
  -e "s#@GATE_LIST@#$root/$work/gate.f#" dv/mutants/mutant.eqy > "$work/$id.eqy"

# Prove every partition; an unproved or unfinished partition is a failure
echo "eqy $id: $top with $file $applied"
start=$SECONDS
TMPDIR=/tmp timeout "${EQY_TIME_LIMIT:-3600}" eqy -j "${EQY_JOBS:-2}" -f "$work/$id.eqy" -d "$work/run" \
  > "$work/eqy.log" 2>&1
status=$?
tail -n 5 "$work/eqy.log"
if [[ $status -eq 0 ]] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "PASS eqy $id: proved equivalent ($((SECONDS - start)) s, log $work/eqy.log)"
  exit 0
fi
echo "FAIL eqy $id: not proved (exit $status, $((SECONDS - start)) s, log $work/eqy.log)"
exit 1
