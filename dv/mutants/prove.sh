#!/usr/bin/env bash
# =============================================================================
# prove.sh
# Sequential equivalence of one mutant by k-induction
# =============================================================================
# Usage: prove.sh HARNESS WORK FILE LINE NEW CONTROL_LINE CONTROL_NEW
set -uo pipefail
cd "$(dirname "$0")/../.."

harness=$1
work=$2
file=$3
line=$4
new=$5
control_line=$6
control_new=$7
limit=${MUT_PROOF_LIMIT:-900}
root=$PWD
here=$root/dv/mutants/proof

module=$(basename "$file" .sv)

# -----------------------------------------------------------------------------
# Sources of each harness
# -----------------------------------------------------------------------------
case $harness in
  snd_cpl_tracker_eq)
    sources=(rtl/pkg/snd_pkg.sv rtl/if/snd_cfg_if.sv rtl/if/snd_ctl_if.sv rtl/if/snd_tag_if.sv
      rtl/if/snd_rxc_if.sv rtl/if/snd_txnp_if.sv rtl/if/snd_fence_if.sv rtl/if/snd_err_if.sv
      rtl/lib/snd_rr_arb.sv rtl/tracker/snd_cpl_free_list.sv dv/mutants/proof/snd_cpl_ring_stub.sv
      rtl/tracker/snd_cpl_tracker.sv)
    ;;
  snd_dma_rdq_eq)
    sources=(rtl/pkg/snd_pkg.sv rtl/dma/snd_dma_pkg.sv rtl/dma/snd_dma_rdq.sv)
    ;;
  *)
    echo "prove.sh: unknown harness $harness"
    exit 1
    ;;
esac

# -----------------------------------------------------------------------------
# Mutant and control copies of the module
# -----------------------------------------------------------------------------
# The control is another row of the same file that its test kills. A short BMC
# must tell it apart from the original, which shows that the assumptions of
# the harness leave traces to look at.
rm -rf "$work"
mkdir -p "$work"
edit() {
  local at=$1 text
  text=$(sed -n "${at}p" "$file")
  awk -v line="$at" -v text="${text%%[! ]*}$2" 'FNR == line { print text; next } { print }' "$file" |
    sed "s/^module $module\$/module ${module}_mutant/"
}
edit "$line" "$new" > "$work/mutant.sv"
edit "$control_line" "$control_new" > "$work/control.sv"
for side in mutant control; do
  if cmp -s "$file" <(sed "s/^module ${module}_mutant\$/module $module/" "$work/$side.sv") ||
    ! grep -q "^module ${module}_mutant\$" "$work/$side.sv"; then
    echo "prove.sh: no $side copy of $module"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Proof of the mutant, BMC of the control
# -----------------------------------------------------------------------------
# The mutant miter carries the harness's strengthening, the state both sides
# share, and is proved by k-induction. The control miter compares outputs only.
# Memories and other registers without reset start at zero on both sides.
run_sby() {
  local side=$1 mode=$2 depth=$3 defines=$4
  cat > "$work/$side.sby" <<EOF
[options]
mode $mode
depth $depth

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL $defines --top $harness ${sources[*]/#/$root/} $work/$side.sv $here/$harness.sv
prep -top $harness
memory_map
opt_clean
setundef -zero -init

[files]
EOF
  TMPDIR=/tmp timeout "$limit" sby -f -d "$work/$side" "$work/$side.sby" > "$work/$side.log" 2>&1
  awk '{ print $1; exit }' "$work/$side/status" 2>/dev/null
}

run_sby control bmc 8 "" > "$work/control.status" &
run_sby mutant prove 2 "-D SND_EQ_INDUCT" > "$work/mutant.status" &
wait
control=$(cat "$work/control.status")
result=$(cat "$work/mutant.status")

if [[ $control != FAIL ]]; then
  echo "prove.sh: control copy not told apart (${control:-no result}), the harness shows nothing"
  exit 1
fi
echo "prove.sh: $module line $line ${result:-no result}"
[[ $result == PASS ]]
