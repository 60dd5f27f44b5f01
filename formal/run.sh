#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs every SymbiYosys proof and tabulates the results
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")"

# abc can hang with a long TMPDIR
export TMPDIR=/tmp

BUILD=$(mkdir -p "${FORMAL_BUILD:-../build/formal}" && cd "${FORMAL_BUILD:-../build/formal}" && pwd)
LIMIT=${FORMAL_LIMIT:-330}
ONLY=${FORMAL_ONLY:-}

passed=0
failed=0

printf '%-14s %-16s %-10s %-10s %s\n' proof engine result depth seconds
for sby in *.sby; do
  name=${sby%.sby}
  if [[ -n "$ONLY" && " $ONLY " != *" $name "* ]]; then
    continue
  fi

  mode=$(sed -n 's/^mode[[:space:]]*//p' "$sby" | head -1)
  depth=$(sed -n 's/^depth[[:space:]]*//p' "$sby" | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$sby" | head -1)

  # Run
  start=$(date +%s)
  timeout --kill-after=10 "$LIMIT" sby -f -d "$BUILD/$name" "$sby" > "$BUILD/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  # Verdict
  status=$(awk '{print $1; exit}' "$BUILD/$name/status" 2>/dev/null)
  if (( rc == 124 || rc == 137 )); then
    result=timeout
  else
    case "$status" in
      PASS)    result=pass ;;
      FAIL)    result=fail ;;
      UNKNOWN) result=undecided ;;
      TIMEOUT) result=timeout ;;
      *)       result=error ;;
    esac
  fi

  if [[ "$mode" == prove ]]; then
    bound=unbounded
  else
    bound=${depth:-20}
  fi
  if [[ "$result" == fail ]]; then
    step=$(grep -o 'failed assertion .* step [0-9]*' "$BUILD/$name.log" | head -1 | awk '{print $NF}')
    [[ -n "$step" ]] && bound="cex@$step"
  fi

  printf '%-14s %-16s %-10s %-10s %s\n' "$name" "$engine" "$result" "$bound" "$seconds"
  if [[ "$result" == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
(( failed == 0 ))
