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

# Merge the register pairs that stay equal, which scorr proves by induction from the initial state
limit=${SEQ_TIME_LIMIT:-1800}
timeout "$limit" yosys-abc -c "read_aiger $work/miter.aig; print_stats; strash; scorr; print_stats; write_aiger $work/reduced.aig" \
  > "$work/abc.log" 2>&1
status=$?
sed 's/\x1b\[[0-9;]*m//g' "$work/abc.log" | grep -E "lat ="
latches=$(sed 's/\x1b\[[0-9;]*m//g' "$work/abc.log" | grep -oE "lat = +[0-9]+" | tail -n 1 | grep -oE "[0-9]+")
if [[ $status -ne 0 || -z $latches || ! -f $work/reduced.aig ]]; then
  echo "FAIL seq $id: the register merge did not finish (exit $status, $((SECONDS - start)) s, log $work/abc.log)"
  exit 1
fi

# Prove the outputs of what is left equal: PDR while registers remain, a SAT check of the outputs
# when scorr has merged every register pair, because PDR leaves a miter without registers undecided
if [[ $latches -eq 0 ]]; then
  engine=iprove
else
  engine=pdr
fi
timeout "$limit" yosys-abc -c "read_aiger $work/reduced.aig; $engine; print_status" >> "$work/abc.log" 2>&1
status=$?
sed 's/\x1b\[[0-9;]*m//g' "$work/abc.log" | grep -E "Property|UNSAT|SAT|Status"
if [[ $status -eq 0 ]] && sed 's/\x1b\[[0-9;]*m//g' "$work/abc.log" | grep -q "^Status = 1 "; then
  echo "PASS seq $id: proved equivalent from equal initial states with scorr and $engine" \
    "($((SECONDS - start)) s, log $work/abc.log)"
  exit 0
fi
echo "FAIL seq $id: not proved (exit $status, $((SECONDS - start)) s, log $work/abc.log)"
exit 1
