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
JOBS=${FORMAL_JOBS:-$(nproc)}

# Tools
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    exit 1
  fi
done

# Proofs
proofs=()
for sby in *.sby; do
  name=${sby%.sby}
  if [[ -z "$ONLY" || " $ONLY " == *" $name "* ]]; then
    proofs+=("$name")
  fi
done
for name in $ONLY; do
  if [[ ! -f "$name.sby" ]]; then
    echo "no such proof: $name"
    exit 1
  fi
done
if (( ${#proofs[@]} == 0 )); then
  echo "no proofs found"
  exit 1
fi

passed=0
failed=0
total_start=$(date +%s)

# One proof, its table row written to $BUILD/<name>.row
run_proof() {
  local name=$1 sby="$1.sby" mode depth engine rc start seconds status result step
  mode=$(sed -n 's/^mode[[:space:]]*//p' "$sby" | head -1)
  depth=$(sed -n 's/^depth[[:space:]]*//p' "$sby" | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$sby" | head -1)

  # Run
  rm -rf "$BUILD/$name"
  start=$(date +%s)
  timeout --kill-after=10 "$LIMIT" sby -f -d "$BUILD/$name" "$sby" > "$BUILD/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  # Verdict, a pass needs both the PASS status and a zero exit code
  status=$(awk '{print $1; exit}' "$BUILD/$name/status" 2>/dev/null)
  if (( rc == 124 || rc == 137 )); then
    result=timeout
  else
    case "$status" in
      PASS)    result=pass ;;
      FAIL)    result=fail ;;
      UNKNOWN) result=undecided ;;
      TIMEOUT) result=timeout ;;
      ERROR)   result=error ;;
      "")      result=no-status ;;
      *)       result=error ;;
    esac
    if [[ "$result" == pass && "$rc" != 0 ]]; then
      result=error
    fi
  fi

  # sby runs bmc to depth 20 and prove with induction length 20 by default,
  # and pdr has no depth
  depth=${depth:-20}
  if [[ "$engine" == abc* && "$mode" == prove ]]; then
    depth=-
  fi
  if [[ "$result" == fail ]]; then
    step=$(grep -o 'failed assertion .* step [0-9]*' "$BUILD/$name.log" | head -1 | awk '{print $NF}')
    [[ -n "$step" ]] && depth="cex@$step"
  fi

  printf '%-14s %-6s %-16s %-6s %-10s %s\n' "$name" "${mode:-?}" "${engine:-?}" "$depth" "$result" "$seconds" \
    > "$BUILD/$name.row"
  echo "$result" > "$BUILD/$name.result"
}

# Proofs run up to JOBS at a time, each single-threaded in its own folder
for name in "${proofs[@]}"; do
  rm -f "$BUILD/$name.row" "$BUILD/$name.result"
  while (( $(jobs -rp | wc -l) >= JOBS )); do
    wait -n
  done
  run_proof "$name" &
done
wait

printf '%-14s %-6s %-16s %-6s %-10s %s\n' proof mode engine depth result seconds
for name in "${proofs[@]}"; do
  if [[ -f "$BUILD/$name.row" && -f "$BUILD/$name.result" ]]; then
    cat "$BUILD/$name.row"
    result=$(cat "$BUILD/$name.result")
  else
    printf '%-14s %s\n' "$name" "no result"
    result=none
  fi
  if [[ "$result" == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed, $(( $(date +%s) - total_start )) s"
(( failed == 0 ))
