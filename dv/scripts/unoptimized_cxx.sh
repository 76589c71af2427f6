#!/usr/bin/env bash
# Unoptimized compiler of the unit testbenches
set -euo pipefail

# Put -O0 after every other flag, because the last level wins and some unit
# makefiles pass their own -O1. The unit runs are short, so their compiles
# cost far more than the slower code.
if [[ -n ${UNOPTIMIZED_CCACHE:-} ]]; then
  exec "$UNOPTIMIZED_CCACHE" "$@" -O0
fi
exec "$@" -O0
