#!/usr/bin/env bash
# =============================================================================
# run.sh
# Coverage run of the unit and top-level suites
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

export SND_COVERAGE=1
PYTHON=${PYTHON:-python3}

# -----------------------------------------------------------------------------
# Reuse of the data left by make test
# -----------------------------------------------------------------------------
# make test runs on the same coverage build, so its data is taken as it is
# when no data file is missing and none is older than a source or test file.
fresh() {
  "$PYTHON" - <<'EOF'
import os, sys
from pathlib import Path
sys.path.insert(0, "dv")
sys.path.insert(0, "dv/coverage")
import merge
import test_top
files, missing = merge.data_files()
if missing or not files:
    sys.exit(1)
stamp = test_top.BUILD / "build.stamp"
if not stamp.exists() or stamp.read_text() != test_top._build_stamp(test_top.REPO):
    sys.exit(1)
inputs = [path for folder in ("rtl", "dv") for path in Path(folder).rglob("*")
          if path.suffix in (".sv", ".svh", ".f", ".py", ".vlt")
          and not (path.parent.name == "coverage" and path.suffix == ".py")]
newest = max(path.stat().st_mtime for path in inputs)
sys.exit(0 if min(path.stat().st_mtime for path in files) > newest else 1)
EOF
}

if fresh; then
  echo "coverage: reusing the data of the last test run"
else
  # Test verdicts belong to make test, so failures here do not stop the merge
  echo "coverage: running the unit and top-level suites on the coverage build"
  started=$(date +%s)
  mkdir -p build
  "$PYTHON" -m pytest -q dv/unit > build/coverage-unit.log 2>&1
  "$PYTHON" -m pytest -q dv/test_top.py > build/coverage-top.log 2>&1
  echo "coverage: suites took $(($(date +%s) - started)) s"
fi

"$PYTHON" dv/coverage/merge.py
