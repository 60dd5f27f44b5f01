#!/usr/bin/env bash
# =============================================================================
# draw.sh
# Draw mutant lines and faults into mutants.tsv
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

here=dv/mutants
table=$here/mutants.tsv
seed=$here/seed.txt
work=${MUT_WORK:-build/mut/draw}

if [[ -e $table ]]; then
  echo "draw.sh: $table exists, later draws only add rows by hand" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Quotas per unit: control lines, other lines
# -----------------------------------------------------------------------------
declare -A control_quota=([host]=4 [dma]=3 [rx]=2 [sched]=2 [tracker]=2 [cont]=1 [regs]=1)
declare -A data_quota=(   [host]=3 [dma]=3 [rx]=2 [sched]=2 [tracker]=2 [cont]=2 [regs]=1)

# Test run against each unit's rows until a better one is named by hand
declare -A default_test=(
  [host]=top:host_read:host_memory_reads:1
  [dma]=top:device_dma:device_memory_writes:1
  [rx]=top:device_dma:device_memory_writes:1
  [sched]=unit:sched:random_traffic
  [tracker]=unit:tracker:split_completions_rcb64
  [cont]=top:host_read:host_memory_reads:1
  [regs]=unit:regs:rw_readback
)

# -----------------------------------------------------------------------------
# Fault operators: name, line pattern, sed edit
# -----------------------------------------------------------------------------
operators=(
  "invert_condition%^ *(end else if|else if|if) \(.*\)( begin)?$%s/if (\(.*\))\( begin\)\{0,1\}$/if (!(\1))\2/"
  "eq_to_ne% == %s/ == / != /"
  "ne_to_eq% != %s/ != / == /"
  "and_to_or% && %s/ \&\& / || /"
  "or_to_and% \|\| %s/ || / \&\& /"
  "inc_to_dec% \+ 1([^0-9]|$)%s/ + 1\([^0-9]\|$\)/ - 1\1/"
  "dec_to_inc% - 1([^0-9]|$)%s/ - 1\([^0-9]\|$\)/ + 1\1/"
  "drop_inc% \+ 1([^0-9']|$)%s/ + 1\([^0-9']\|$\)/\1/"
  "swap_mux%\? [^:?]* : [^;?]*;$%s/? \([^:?]*\) : \([^;?]*\);$/? \2 : \1;/"
  "lt_to_le%[^<] < [^<]%s/\([^<]\) < \([^<]\)/\1 <= \2/"
  "gt_to_ge%[^>] > [^>]%s/\([^>]\) > \([^>]\)/\1 >= \2/"
  "ge_to_gt% >= %s/ >= / > /"
  "stuck_at_0%^ *(assign )?[A-Za-z_][][A-Za-z_0-9.:+ ]* (<=|=) .*;$%s/ \(<=\|=\) .*;$/ \1 '0;/"
  "stuck_at_1%^ *(assign )?[A-Za-z_][][A-Za-z_0-9.:+ ]* (<=|=) .*;$%s/ \(<=\|=\) .*;$/ \1 '1;/"
  "drop_not%[ (]![A-Za-z_(]%s/\([ (]\)!\([A-Za-z_(]\)/\1\2/"
  "bit_and_to_or% & %s/ \& / | /"
  "bit_or_to_and% \| %s/ | / \& /"
  "drop_invert%~[A-Za-z_(]%s/~\([A-Za-z_(]\)/\1/"
)

condition='^ *((end )?else if|if|unique case|case) [(]'
assignment='^ *(assign )?[A-Za-z_][][A-Za-z_0-9.:+ ]* (<=|=) '
control_name='(state|valid|vld|ready|rdy|(^|_)en($|_|\[)|enable|count|cnt|credit|ptr|head|tail|busy|pend)'

# -----------------------------------------------------------------------------
# Candidate lines per unit and class
# -----------------------------------------------------------------------------
mkdir -p "$work"
rm -rf "$work/tree"
mkdir -p "$work/tree"
cp -r rtl "$work/tree/"

candidates() {
  local unit=$1 class=$2 file
  for file in $(grep -v '_pkg\.sv$' "rtl/$unit/$unit.f"); do
    awk -v file="$file" -v class="$class" -v cond="$condition" -v asg="$assignment" -v ctl="$control_name" '
      /^ *\/\// { next }
      /^ *(localparam|parameter) / { next }
      /rst_n/ { next }
      {
        is_cond = ($0 ~ cond)
        is_asg  = ($0 ~ asg)
        if (!is_cond && !is_asg) next
        lhs = $0
        sub(/ (<=|=) .*/, "", lhs)
        is_ctl = is_cond || (is_asg && tolower(lhs) ~ ctl)
        if ((class == "control") == is_ctl) print file ":" FNR
      }' "$file"
  done
}

# Same warnings as the test builds, so a drawn fault never fails to compile
lints_clean() {
  verilator --lint-only --timing -f rtl/snd_rc.f -f rtl/snd_rc_chk.f --top-module snd_rc_top \
    </dev/null >/dev/null 2>&1
}

# A stuck-at that writes the constant already assigned is no fault
already_stuck() {
  local rhs ones
  rhs=$(sed -n 's/.* \(<=\|=\) \(.*\);$/\2/p' <<< "$2")
  if [[ $1 == stuck_at_0 ]]; then
    [[ $rhs =~ ^([0-9]*\'[bdh])?0+$ || $rhs == "'0" ]]
  else
    ones=${rhs#*\'b}
    [[ $rhs == "'1" || ($rhs =~ ^[0-9]+\'b1+$ && ${#ones} -eq ${rhs%%\'*}) ]]
  fi
}

# -----------------------------------------------------------------------------
# Draw, then try each line's operators in turn until one builds
# -----------------------------------------------------------------------------
printf '# Deliberate test bugs: each row is a one-line RTL fault that its test must catch\n' > "$table.new"
printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\n' >> "$table.new"
id=0
for unit in host sched tracker rx dma cont regs; do
  for class in control data; do
    if [[ $class == control ]]; then quota=${control_quota[$unit]}; else quota=${data_quota[$unit]}; fi
    taken=0
    while IFS=: read -r file line; do
      (( taken < quota )) || break
      old=$(sed -n "${line}p" "$file")
      count=${#operators[@]}
      for (( step = 0; step < count; step++ )); do
        IFS='%' read -r name pattern edit <<< "${operators[(line + step) % count]}"
        grep -Eq -- "$pattern" <<< "$old" || continue
        new=$(sed -e "$edit" <<< "$old")
        [[ $new != "$old" ]] || continue
        if [[ $name == stuck_at_* ]] && already_stuck "$name" "$old"; then
          continue
        fi
        cp "$file" "$work/tree/$file"
        awk -v line="$line" -v text="$new" 'FNR == line { print text; next } { print }' "$file" \
          > "$work/tree/$file"
        if (cd "$work/tree" && lints_clean); then
          id=$((id + 1))
          printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" "$name" \
            "$(sed 's/^ *//' <<< "$old")" "$(sed 's/^ *//' <<< "$new")" "${default_test[$unit]}" >> "$table.new"
          taken=$((taken + 1))
          cp "$file" "$work/tree/$file"
          break
        fi
        cp "$file" "$work/tree/$file"
      done
    done < <(candidates "$unit" "$class" | shuf --random-source="$seed")
    echo "$unit $class: $taken of $quota"
  done
done
mv "$table.new" "$table"
