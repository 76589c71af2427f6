#!/usr/bin/env bash
# Yosys elaboration check of one top
set -euo pipefail

top=$1
out_dir=$2
shift 2

mkdir -p "$out_dir"
echo "elab: yosys $top"

# Point abc at a short temporary directory to avoid its hang on long paths
export TMPDIR=/tmp
export GVE_TOP=$top
export GVE_FILE_LISTS="$*"

if ! yosys -q -l "$out_dir/$top.log" -c "$(dirname "$0")/elab.tcl" > /dev/null 2>&1; then
  grep -E 'ERROR|Warning|error' "$out_dir/$top.log" | head -40 || true
  echo "elab: $top failed, see $out_dir/$top.log"
  exit 1
fi
