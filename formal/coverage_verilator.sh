#!/usr/bin/env bash
# =============================================================================
# coverage_verilator.sh
# Verilator with line and cover point counting added
# =============================================================================
# Placed first on PATH by the coverage target, so that the testbench builds
# gain coverage without changes to their own rules. Lint runs are passed
# through unchanged.
set -euo pipefail

real="${DBS_REAL_VERILATOR:?DBS_REAL_VERILATOR is not set}"
if [ "$(readlink -f "$real")" = "$(readlink -f "$0")" ]; then
  echo "coverage_verilator.sh: DBS_REAL_VERILATOR points back to this wrapper" >&2
  exit 1
fi
for arg in "$@"; do
  if [ "$arg" = "--binary" ]; then
    exec "$real" --coverage-line --coverage-user "$@" ${DBS_COVER_FILES:-}
  fi
done
exec "$real" "$@"
