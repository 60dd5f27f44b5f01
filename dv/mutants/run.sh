#!/usr/bin/env bash
# =============================================================================
# run.sh
# Run every mutant of mutants.tsv against its test or proof
# =============================================================================
set -uo pipefail
cd "$(dirname "$0")/../.."

export ROOT=$PWD
export TABLE=${MUT_TABLE:-dv/mutants/mutants.tsv}
export WORK=${MUT_WORK:-$ROOT/build/mut}
export WALL=${MUT_WALL:-900}
export REACH=${MUT_REACH:-300}
JOBS=${MUT_JOBS:-$(( ($(nproc) + 1) / 2 ))}
WAIVERS_MAX=2

# Tools
for tool in verilator python3 sby yosys bitwuzla timeout awk xargs; do
  command -v "$tool" > /dev/null || { echo "run.sh: missing tool: $tool" >&2; exit 1; }
done
python3 -c "import cocotb, cocotb_tools, pytest" || { echo "run.sh: cocotb or pytest missing" >&2; exit 1; }

# Every copy compiles the same Verilator output except around its edit, so a
# compiler cache shared by the copies saves most of each build.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$WORK/ccache}
  export CCACHE_BASEDIR=$WORK
  export CCACHE_NOHASHDIR=true
  export CCACHE_SLOPPINESS=include_file_mtime,include_file_ctime,time_macros
  # A precompiled header differs from copy to copy and would miss on every file
  export MAKEFLAGS="VK_PCH_I_FAST= VK_PCH_I_SLOW="
else
  echo "run.sh: no ccache, every copy builds from scratch"
fi

# -----------------------------------------------------------------------------
# Line of a row on the current RTL
# -----------------------------------------------------------------------------
# The recorded line number is a hint. The old text is searched for within REACH
# lines of it, nearest first, because other edits move lines.
locate() {
  local file=$1 line=$2 old=$3
  [[ -f $ROOT/$file ]] || return 1
  awk -v want="$old" -v line="$line" -v reach="$REACH" '
    {
      text = $0
      sub(/^ +/, "", text)
      if (text == want) {
        distance = FNR - line
        if (distance < 0) distance = -distance
        if (distance <= reach && (best == "" || distance < best_distance)) {
          best = FNR
          best_distance = distance
        }
      }
    }
    END { if (best == "") exit 1; print best }' "$ROOT/$file"
}

# -----------------------------------------------------------------------------
# Copy of the tree with one line replaced and a cycle watchdog bound in
# -----------------------------------------------------------------------------
# The watchdog goes into a file that the test compiles: the edited file for a
# mutant, the bench or top file for a baseline.
make_copy() {
  local dir=$1 file=$2 line=$3 new=$4 watch_file=$5 top=$6 limit=$7 text
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$ROOT/rtl" "$ROOT/dv" "$ROOT/sw" "$dir/"
  rm -rf "$dir/dv/mutants"
  if [[ -n $file ]]; then
    text=$(sed -n "${line}p" "$ROOT/$file")
    awk -v line="$line" -v text="${text%%[! ]*}$new" 'FNR == line { print text; next } { print }' \
      "$ROOT/$file" > "$dir/$file"
  fi
  [[ -n $top ]] || return 0
  cat >> "$dir/$watch_file" <<EOF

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

# Top-level module and a file it compiles, per test
test_top() {
  local kind name
  IFS=: read -r kind name _ <<< "$1"
  if [[ $kind == top ]]; then
    echo snd_rc_top
  else
    grep -ho 'hdl_toplevel="[A-Za-z_0-9]*"' "$ROOT"/dv/unit/"$name"/test_*.py | head -1 | cut -d'"' -f2
  fi
}

bench_file() {
  local kind name top
  IFS=: read -r kind name _ <<< "$1"
  if [[ $kind == top ]]; then
    echo rtl/top/snd_rc_top.sv
  else
    top=$(test_top "$1")
    grep -l "^module $top\b" "$ROOT"/dv/unit/"$name"/*.sv | head -1 | sed "s|^$ROOT/||"
  fi
}

# -----------------------------------------------------------------------------
# One test in one copy: passed, failed, watchdog, build-error or timeout
# -----------------------------------------------------------------------------
# The wall-clock limit covers the build and the simulation each. A top-level
# copy is built once, so that several tests can run in it side by side.
build_top() {
  local dir=$1 status
  (cd "$dir" && timeout "$WALL" python3 dv/test_top.py --build > build.log 2>&1)
  status=$?
  if (( status == 124 )); then
    echo timeout
  elif (( status != 0 )); then
    echo build-error
  else
    echo built
  fi
}

# Log files of one test in one copy
test_logs() {
  local dir=$1 kind module testcase seed
  IFS=: read -r kind module testcase seed <<< "$2"
  if [[ $kind == top ]]; then
    echo "$dir/build/dv/runs/$module.$testcase.s$seed.log $dir/build/dv/runs/$module.$testcase.s$seed"
  else
    echo "$dir/run.log $dir/build"
  fi
}

run_test() {
  local dir=$1 test=$2 build=${3:-build} kind module testcase seed status results logs state
  IFS=: read -r kind module testcase seed <<< "$test"
  logs=$(test_logs "$dir" "$test")
  if [[ $kind == top ]]; then
    if [[ $build == build ]]; then
      state=$(build_top "$dir")
      [[ $state == built ]] || { echo "$state"; return; }
    fi
    mkdir -p "$dir/build/dv/runs"
    (cd "$dir" && timeout "$WALL" python3 dv/test_top.py --sim "$module" "$testcase" "$seed" \
      > "${logs%% *}" 2>&1)
    status=$?
    results=$(ls "$dir/build/dv/runs/$module.$testcase.s$seed/results.xml" 2>/dev/null)
  else
    (cd "$dir" && COCOTB_TEST_FILTER="\\.${testcase}\$" timeout "$WALL" \
      python3 -m pytest -q -s -p no:cacheprovider "dv/unit/$module" > run.log 2>&1)
    status=$?
    results=$(find "$dir/build" -name '*result*.xml' 2>/dev/null)
  fi
  if (( status == 124 )); then
    echo timeout
    return
  fi
  # shellcheck disable=SC2086
  if grep -rqs --include="*.log" "mutant watchdog: stopped" $logs; then
    echo watchdog
    return
  fi
  if [[ -z $results ]]; then
    # A unit bench builds inside pytest, so a missing result there may be a build error
    if [[ $kind == unit ]] && { grep -qs '%Error' "$dir/run.log" || ! grep -qs 'cocotb' "$dir/run.log"; }; then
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
  # shellcheck disable=SC2046
  grep -rhos --include="*.log" "mutant watchdog: [0-9]* cycles" $(test_logs "$1" "$2") |
    awk '{ if ($3 > max) max = $3 } END { print max + 0 }'
}

# -----------------------------------------------------------------------------
# Baseline of one test on the unmutated tree
# -----------------------------------------------------------------------------
# Every named test must pass on the unmutated design before its mutants count.
# Top-level tests share one build, each unit test gets its own copy.
baseline() {
  local test=$1 dir tag state
  tag=$(tr ':/' '__' <<< "$test")
  if [[ $test == top:* ]]; then
    dir=$WORK/base/top
    state=$(cat "$WORK/base/top.state")
    [[ $state == built ]] && state=$(run_test "$dir" "$test" skip)
  else
    dir=$WORK/base/$tag
    make_copy "$dir" "" 0 "" "$(bench_file "$test")" "$(test_top "$test")" 2000000000
    state=$(run_test "$dir" "$test")
  fi
  if [[ $state == passed ]]; then
    cycles_of "$dir" "$test" > "$WORK/base/$tag.cycles"
  else
    echo "baseline $state" > "$WORK/base/$tag.cycles"
  fi
  printf 'baseline\t%s\t%s\n' "$test" "$state"
}

# -----------------------------------------------------------------------------
# One row: killed, killed by the watchdog, proved, waived or a failure
# -----------------------------------------------------------------------------
mutant() {
  local id unit class file line operator old new test note dir tag base state where found
  local harness control control_file control_line control_old control_new control_found
  IFS=$'\t' read -r id unit class file line operator old new test note <<< "$1"
  dir=$WORK/$id
  where="$file:$line"
  if ! found=$(locate "$file" "$line" "$old"); then
    state="line-gone (old text not found within $REACH lines of $where)"
  else
    [[ $found == "$line" ]] || where="$file:$found (moved from $line)"
    case $test in
      proof:*)
        # proof:HARNESS:CONTROL, where CONTROL is a killed row of the same file
        IFS=: read -r _ harness control <<< "$test"
        IFS=$'\t' read -r _ _ _ control_file control_line _ control_old control_new _ < \
          <(grep -v '^#' "$TABLE" | awk -F'\t' -v id="$control" '$1 == id')
        if [[ ${control_file:-} != "$file" ]]; then
          state="no control row $control in $file"
        elif ! control_found=$(locate "$file" "$control_line" "$control_old"); then
          state="control row $control has no line"
        elif dv/mutants/prove.sh "$harness" "$dir" "$file" "$found" "$new" "$control_found" "$control_new" \
          > "$WORK/$id.proof.log" 2>&1; then
          state="proved equivalent"
        else
          state="not proved ($(tail -1 "$WORK/$id.proof.log"))"
        fi
        ;;
      waived)
        make_copy "$dir" "$file" "$found" "$new" "" "" 0
        if (cd "$dir" && verilator --lint-only --timing -f rtl/snd_rc.f -f rtl/snd_rc_chk.f \
          --top-module snd_rc_top > lint.log 2>&1); then
          state="waived"
        else
          state=build-error
        fi
        ;;
      top:* | unit:*)
        tag=$(tr ':/' '__' <<< "$test")
        base=$(cat "$WORK/base/$tag.cycles")
        if [[ $base == baseline* ]]; then
          state="no-baseline ($base)"
        else
          make_copy "$dir" "$file" "$found" "$new" "$file" "$(test_top "$test")" $((base * 4 + 20000))
          state=$(run_test "$dir" "$test")
          case $state in
            failed)   state=killed ;;
            watchdog) state="killed (cycle watchdog)" ;;
            passed)   state=survived ;;
          esac
        fi
        ;;
      *)
        state="unknown test ($test)"
        ;;
    esac
  fi
  echo "$state" > "$WORK/$id.state"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$where" "$test" "$state"
}
export -f locate make_copy test_top bench_file build_top test_logs run_test cycles_of baseline mutant

# -----------------------------------------------------------------------------
# Rows, optionally limited to the ids given
# -----------------------------------------------------------------------------
start=$SECONDS
mkdir -p "$WORK/base"
rm -f "$WORK"/summary*.tsv "$WORK"/baseline*.tsv
table=$(grep -v '^#' "$TABLE" | tail -n +2)
rows=$table
if (( $# > 0 )); then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<< "$rows")
fi

# Table rules
problems=0
waived=$(awk -F'\t' '$9 == "waived"' <<< "$table" | wc -l)
if (( waived > WAIVERS_MAX )); then
  echo "run.sh: $waived waived rows, at most $WAIVERS_MAX allowed" >&2
  problems=1
fi
if awk -F'\t' '$9 == "waived" && $10 == "" { exit 1 }' <<< "$rows"; then :; else
  echo "run.sh: a waived row has no reason" >&2
  problems=1
fi

# -----------------------------------------------------------------------------
# Three streams side by side: proofs, top-level rows and the others
# -----------------------------------------------------------------------------
# Proofs need no baseline, and unit rows need only their own small builds, so
# both run while the unmutated top-level copy builds. A stream runs its
# baselines first and then its rows, JOBS at a time.
stream() {
  local name=$1 selected=$2
  : > "$WORK/baseline.$name.tsv"
  : > "$WORK/summary.$name.tsv"
  [[ -n $selected ]] || return 0
  if [[ $name == top ]]; then
    make_copy "$WORK/base/top" "" 0 "" rtl/top/snd_rc_top.sv snd_rc_top 2000000000
    build_top "$WORK/base/top" > "$WORK/base/top.state"
  fi
  awk -F'\t' '$9 ~ /^(top|unit):/ && !seen[$9]++ { print $9 }' <<< "$selected" |
    xargs -r -P "$JOBS" -n 1 bash -c 'baseline "$1"' _ > "$WORK/baseline.$name.tsv"
  xargs -r -P "$JOBS" -d '\n' -n 1 bash -c 'mutant "$1"' _ <<< "$selected" > "$WORK/summary.$name.tsv"
}

stream proof "$(awk -F'\t' '$9 ~ /^proof:/' <<< "$rows")" &
stream top "$(awk -F'\t' '$9 ~ /^top:/' <<< "$rows")" &
stream other "$(awk -F'\t' '$9 !~ /^(proof|top):/' <<< "$rows")"
wait

sort "$WORK"/baseline.*.tsv
cat "$WORK"/summary.*.tsv > "$WORK/summary.tsv"
sort "$WORK/summary.tsv"
awk -F'\t' '$5 ~ /^(build-error|line-gone)/ { print "run.sh: " $1 " does not build or its line is gone, so it leaves the table" }' \
  "$WORK/summary.tsv"
good=$(awk -F'\t' '$5 ~ /^(killed|proved equivalent$|waived$)/' "$WORK/summary.tsv" | wc -l)
total=$(wc -l < "$WORK/summary.tsv")
expected=$(grep -c . <<< "$rows")
echo "$good of $total rows killed, proved or waived ($waived waived), $(( SECONDS - start )) s"
(( problems == 0 && good == total && total == expected ))
