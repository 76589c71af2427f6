#!/usr/bin/env bash
# Run SymbiYosys proofs and report each one
set -uo pipefail

# Arguments: the work folder, then proofs as <sby file stem>:<task>
work=$1
shift
limit=${FORMAL_TIME_LIMIT:-1800}
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc yices-smt2 yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool is not on PATH"
    exit 1
  fi
done

mkdir -p "$work"
failed=0
passed=0

for proof in "$@"; do
  file=${proof%%:*}
  task=${proof#*:}
  name="${file}_${task}"
  dir="$work/$name"
  log="$work/$name.log"
  start=$SECONDS
  echo "formal: running $name"
  timeout "$limit" sby -f -d "$dir" "dv/formal/$file.sby" "$task" > "$log" 2>&1
  elapsed=$((SECONDS - start))

  # Read the outcome, the engine and the mode from the run's own files
  engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' "$log" | head -1)
  mode=$(awk '/^\[options\]/ {in_options = 1; next} /^\[/ {in_options = 0} in_options && $1 == "mode" {print $2}' "$dir/config.sby" 2> /dev/null)
  depth=$(awk '/^\[options\]/ {in_options = 1; next} /^\[/ {in_options = 0} in_options && $1 == "depth" {print $2}' "$dir/config.sby" 2> /dev/null)

  if ! grep -q "DONE (PASS, rc=0)" "$log"; then
    grep -E "failed assertion|counterexample trace|ERROR|TIMEOUT|UNKNOWN|DONE" "$log" | head -8 | sed 's/^/     /'
    echo "FAIL formal $name: ${engine:-no engine}, not passed after $elapsed s, log in $log"
    failed=$((failed + 1))
    continue
  fi

  case "$mode" in
    prove)
      result="proved"
      ;;
    bmc)
      if [[ -z "$depth" ]]; then
        echo "FAIL formal $name: bounded check without a stated depth"
        failed=$((failed + 1))
        continue
      fi
      result="no failure to depth $depth"
      ;;
    cover)
      result="every cover reached within depth $depth"
      ;;
    *)
      echo "FAIL formal $name: unknown mode '$mode'"
      failed=$((failed + 1))
      continue
      ;;
  esac
  echo "formal: $name, $engine, $result ($elapsed s)"
  passed=$((passed + 1))
done

echo "formal: $passed proved or bounded, $failed failed"
if [[ $failed -ne 0 || $passed -eq 0 ]]; then
  echo "FAIL formal"
  exit 1
fi
echo "PASS formal"
