# =============================================================================
# dma_slots.sby
# Staging slots owned by one read and freed exactly once
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top snd_dma_slots_fv snd_pkg.sv snd_dma_pkg.sv snd_rr_arb.sv snd_dma_rdq.sv snd_dma_cplgen.sv snd_dma_slots_fv.sv
prep -top snd_dma_slots_fv
memory_map
opt -fast

[files]
../rtl/pkg/snd_pkg.sv
../rtl/dma/snd_dma_pkg.sv
../rtl/lib/snd_rr_arb.sv
../rtl/dma/snd_dma_rdq.sv
../rtl/dma/snd_dma_cplgen.sv
snd_dma_slots_fv.sv
