#!/usr/bin/env bash
# =============================================================================
# run.sh
# Coverage run of the unit and top-level suites
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

PYTHON=${PYTHON:-python3}
command -v verilator_coverage >/dev/null || { echo "coverage: missing tool verilator_coverage"; exit 1; }

started=$(date +%s)
"$PYTHON" dv/coverage/collect.py
status=0
"$PYTHON" dv/coverage/merge.py || status=$?
echo "coverage: wall time $(($(date +%s) - started)) s"
exit $status
