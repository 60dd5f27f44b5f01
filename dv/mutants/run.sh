#!/usr/bin/env bash
# =============================================================================
# run.sh
# Run every mutant of mutants.tsv against its test
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

export ROOT=$PWD
export TABLE=${MUT_TABLE:-dv/mutants/mutants.tsv}
export WORK=${MUT_WORK:-$ROOT/build/mut}
export WALL=${MUT_WALL:-1200}
JOBS=${MUT_JOBS:-4}

# -----------------------------------------------------------------------------
# Copy of the tree with one line replaced and a cycle watchdog bound in
# -----------------------------------------------------------------------------
# The watchdog is appended to the edited file of the copy, because that file is
# compiled by every test that can catch the edit.
make_copy() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5 top=$6 limit=$7 text
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$ROOT/rtl" "$ROOT/dv" "$ROOT/sw" "$dir/"
  text=$(sed -n "${line}p" "$dir/$file")
  if [[ $(sed 's/^ *//' <<< "$text") != "$old" ]]; then
    return 1
  fi
  if [[ $new != "$old" ]]; then
    awk -v line="$line" -v text="${text%%[! ]*}$new" 'FNR == line { print text; next } { print }' \
      "$ROOT/$file" > "$dir/$file"
  fi
  cat >> "$dir/$file" <<EOF

module snd_mutant_watchdog (
  input logic clk
);
  longint cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == ${limit}) \$fatal(1, "mutant watchdog: stopped after %0d cycles", cycles);
  end
  final \$display("mutant watchdog: %0d cycles", cycles);
endmodule

bind ${top} snd_mutant_watchdog u_mutant_watchdog (.clk(clk));
EOF
}

# Top-level module of a test
test_top() {
  local kind name
  IFS=: read -r kind name _ <<< "$1"
  if [[ $kind == top ]]; then
    echo snd_rc_top
  else
    grep -ho 'hdl_toplevel="[A-Za-z_0-9]*"' "$ROOT"/dv/unit/"$name"/test_*.py | head -1 | cut -d'"' -f2
  fi
}

# -----------------------------------------------------------------------------
# One test in one copy: passed, failed, watchdog, build-error or timeout
# -----------------------------------------------------------------------------
run_test() {
  local dir=$1 test=$2 kind module testcase seed status results
  IFS=: read -r kind module testcase seed <<< "$test"
  if [[ $kind == top ]]; then
    (cd "$dir" && timeout "$WALL" python3 dv/test_top.py --build > run.log 2>&1)
    status=$?
    if (( status == 0 )); then
      (cd "$dir" && timeout "$WALL" python3 dv/test_top.py --sim "$module" "$testcase" "$seed" >> run.log 2>&1)
      status=$?
    elif (( status != 124 )); then
      echo build-error
      return
    fi
  else
    (cd "$dir" && COCOTB_TEST_FILTER="\\.${testcase}\$" timeout "$WALL" \
      python3 -m pytest -q -s -p no:cacheprovider "dv/unit/$module" > run.log 2>&1)
    status=$?
  fi
  if (( status == 124 )); then
    echo timeout
    return
  fi
  if grep -rqs --include="*.log" "mutant watchdog: stopped" "$dir/run.log" "$dir/build"; then
    echo watchdog
    return
  fi
  results=$(find "$dir/build" -name '*result*.xml' 2>/dev/null)
  if [[ -z $results ]]; then
    if grep -qs '%Error' "$dir/run.log" || ! grep -qs 'COCOTB\|cocotb' "$dir/run.log"; then
      echo build-error
    else
      echo failed
    fi
    return
  fi
  python3 - "$testcase" $results <<'EOF'
import sys
import xml.etree.ElementTree as ElementTree
name, files = sys.argv[1], sys.argv[2:]
cases = [case for path in files for case in ElementTree.parse(path).getroot().iter("testcase")
         if case.get("name") == name]
bad = [case for case in cases if any(child.tag in ("failure", "error", "skipped") for child in case)]
print("failed" if bad or not cases else "passed")
EOF
}

# Cycles used by a passing run
cycles_of() {
  grep -rhos --include="*.log" "mutant watchdog: [0-9]* cycles" "$1/run.log" "$1/build" | awk '{ if ($3 > max) max = $3 } END { print max + 0 }'
}

# -----------------------------------------------------------------------------
# Baseline of one test on the unmutated tree, then one mutant
# -----------------------------------------------------------------------------
baseline() {
  local test=$1 file=$2 dir tag state
  tag=$(tr ':/' '__' <<< "$test")
  dir=$WORK/base/$tag
  make_copy "$dir" "$file" 1 "$(sed -n '1s/^ *//p' "$ROOT/$file")" "$(sed -n '1s/^ *//p' "$ROOT/$file")" \
    "$(test_top "$test")" 2000000000
  state=$(run_test "$dir" "$test")
  if [[ $state == passed ]]; then
    echo "$(cycles_of "$dir")" > "$WORK/base/$tag.cycles"
  else
    echo "baseline $state" > "$WORK/base/$tag.cycles"
  fi
}

mutant() {
  local id unit class file line operator old new test dir tag base state
  IFS=$'\t' read -r id unit class file line operator old new test <<< "$1"
  dir=$WORK/$id
  tag=$(tr ':/' '__' <<< "$test")
  base=$(cat "$WORK/base/$tag.cycles")
  if [[ $base == baseline* ]]; then
    state="no-baseline ($base)"
  elif ! make_copy "$dir" "$file" "$line" "$old" "$new" "$(test_top "$test")" $((base * 4 + 20000)); then
    state=line-gone
  else
    state=$(run_test "$dir" "$test")
    case $state in
      failed)   state=killed ;;
      watchdog) state="killed (cycle watchdog)" ;;
      passed)   state=survived ;;
    esac
  fi
  echo "$state" > "$WORK/$id.state"
  printf '%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$test" "$state"
}
export -f make_copy test_top run_test cycles_of baseline mutant

# -----------------------------------------------------------------------------
# Rows, optionally limited to the ids given
# -----------------------------------------------------------------------------
mkdir -p "$WORK/base"
rows=$(grep -v '^#' "$TABLE" | tail -n +2)
if (( $# > 0 )); then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<< "$rows")
fi

awk -F'\t' '!seen[$9]++ { print $9, $4 }' <<< "$rows" |
  xargs -P "$JOBS" -n 2 bash -c 'baseline "$1" "$2"' _

xargs -P "$JOBS" -d '\n' -n 1 bash -c 'mutant "$1"' _ <<< "$rows" > "$WORK/summary.tsv"

sort "$WORK/summary.tsv"
passed=$(awk -F'\t' '$5 ~ /^killed/' "$WORK/summary.tsv" | wc -l)
total=$(wc -l < "$WORK/summary.tsv")
echo "$passed passed, $((total - passed)) failed"
(( passed == total ))
