#!/usr/bin/env bash
# Mutant sequential equivalence
set -uo pipefail

id=${1:?usage: seq_mutant.sh MUTANT_ID [WORK]}
work=${2:-build/mutants/seq}/$id
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
root=$(pwd)

# Find the row
row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
if [[ -z $row ]]; then
  echo "FAIL seq $id: no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ unit file line class operator old new _ <<< "$row"
top=$(basename "$file" .sv)

# Apply the mutant to a copy of its file and rename the copy's module
rm -rf "$work"
mkdir -p "$work"
gate=$work/${top}_gate.sv
cp "$file" "$gate"
if ! applied=$(python3 dv/mutants/apply_mutant.py "$gate" "$line" "$old" "$new"); then
  echo "FAIL seq $id: line gone, $applied"
  exit 1
fi
sed -i "s/^module $top\\b/module ${top}_gate/" "$gate"
grep -q "^module ${top}_gate" "$gate" || { echo "FAIL seq $id: no module $top in $file"; exit 1; }
sed -e "s#^+incdir+rtl#+incdir+$root/rtl#" -e "s#^rtl/#$root/rtl/#" rtl/gve_top.f > "$work/files.f"

# Build the miter of both modules from one and the same initial state. Memories are mapped to
# flip-flops first, so that their contents start equal in both copies, which the free initial
# values of the formal flow would not give. Every input sequence, resets included, is allowed.
cat > "$work/miter.ys" <<YOSYS
read_slang -DSYNTHESIS -f $root/$work/files.f $root/$gate --top $top --top ${top}_gate
blackbox fakeram*
proc
memory_map
opt_clean
miter -equiv -flatten -make_assert $top ${top}_gate miter
hierarchy -top miter
setundef -zero -init
async2sync
techmap
opt -fast
dffunmap
aigmap
setundef -zero
opt_clean
write_aiger -B -zinit $root/$work/miter.aig
YOSYS

echo "seq $id: $top with $file $applied"
start=$SECONDS
if ! yosys -q -l "$work/yosys.log" -s "$work/miter.ys" > /dev/null 2>&1; then
  tail -n 5 "$work/yosys.log"
  echo "FAIL seq $id: the miter could not be built (log $work/yosys.log)"
  exit 1
fi

# Merge the register pairs that stay equal, then prove the outputs equal with PDR
timeout "${SEQ_TIME_LIMIT:-1800}" yosys-abc -c "read_aiger $work/miter.aig; print_stats; strash; scorr; print_stats; pdr; print_status" \
  > "$work/abc.log" 2>&1
status=$?
grep -E "lat =|Property|Output|status" "$work/abc.log" | sed 's/\x1b\[[0-9;]*m//g'
if [[ $status -eq 0 ]] && grep -q "Property proved" "$work/abc.log"; then
  echo "PASS seq $id: proved equivalent from equal initial states ($((SECONDS - start)) s, log $work/abc.log)"
  exit 0
fi
echo "FAIL seq $id: not proved (exit $status, $((SECONDS - start)) s, log $work/abc.log)"
exit 1
