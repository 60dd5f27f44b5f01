#!/usr/bin/env bash
# =============================================================================
# prove.sh
# Sequential equivalence of one mutant with yosys-abc dprove
# =============================================================================
# Usage: prove.sh HARNESS WORK FILE LINE NEW
set -uo pipefail
cd "$(dirname "$0")/../.."

harness=$1
work=$2
file=$3
line=$4
new=$5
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
  snd_host_rd_eq)
    sources=(rtl/pkg/snd_pkg.sv rtl/host/snd_host_pkg.sv rtl/host/snd_host_rd.sv)
    ;;
  *)
    echo "prove.sh: unknown harness $harness"
    exit 1
    ;;
esac

# -----------------------------------------------------------------------------
# Mutant and control copies of the module
# -----------------------------------------------------------------------------
# The control copy comes out of reset with its first reset branch inverted. It
# must be found different, which shows that the assumptions leave traces.
rm -rf "$work"
mkdir -p "$work"
text=$(sed -n "${line}p" "$file")
awk -v line="$line" -v text="${text%%[! ]*}$new" 'FNR == line { print text; next } { print }' "$file" |
  sed "s/^module $module\$/module ${module}_mutant/" > "$work/mutant.sv"
sed "s/^module $module\$/module ${module}_mutant/" "$file" |
  awk '!done && /if \(!rst_n\) begin/ { sub(/if \(!rst_n\)/, "if (rst_n)"); done = 1 } { print }' \
  > "$work/control.sv"
if cmp -s "$file" <(sed "s/^module ${module}_mutant\$/module $module/" "$work/mutant.sv"); then
  echo "prove.sh: the mutant copy equals the original"
  exit 1
fi
if ! grep -q "^module ${module}_mutant\$" "$work/mutant.sv" || cmp -s "$work/mutant.sv" "$work/control.sv"; then
  echo "prove.sh: no mutant or control copy of $module"
  exit 1
fi

# -----------------------------------------------------------------------------
# Miter AIGs of the mutant and the control
# -----------------------------------------------------------------------------
for side in mutant control; do
  cat > "$work/$side.ys" <<EOF
read_slang -D FORMAL --top $harness ${sources[*]/#/$root/} $work/$side.sv $here/$harness.sv
hierarchy -top $harness
prep -top $harness
flatten
memory_map
opt -fast
async2sync
techmap
opt -fast
dffunmap
setundef -undriven -anyseq
aigmap
opt_clean
write_aiger -zinit $work/$side.aig
EOF
  if ! TMPDIR=/tmp timeout "$limit" yosys -q -l "$work/$side.yosys.log" "$work/$side.ys" > /dev/null 2>&1; then
    echo "prove.sh: yosys failed on the $side miter"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# dprove: CEC, BMC, induction with signal correspondence, interpolation, PDR
# -----------------------------------------------------------------------------
verdict() {
  TMPDIR=/tmp timeout "$limit" yosys-abc -c "read $work/$1.aig; fold; orpos; dprove -T $limit" \
    > "$work/$1.abc.log" 2>&1
  if grep -q 'Networks are equivalent' "$work/$1.abc.log"; then
    echo equivalent
  elif grep -q 'Networks are not equivalent' "$work/$1.abc.log"; then
    echo different
  else
    echo undecided
  fi
}

control=$(verdict control)
if [[ $control != different ]]; then
  echo "prove.sh: control copy $control, the harness shows nothing"
  exit 1
fi
result=$(verdict mutant)
echo "prove.sh: $module line $line $result"
[[ $result == equivalent ]]
