# =============================================================================
# host_reads.sby
# Every host read table entry answered exactly once
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top snd_host_rd_fv snd_pkg.sv snd_host_pkg.sv snd_host_rd.sv snd_host_rd_fv.sv
prep -top snd_host_rd_fv
memory_map
opt -fast

[files]
../rtl/pkg/snd_pkg.sv
../rtl/host/snd_host_pkg.sv
../rtl/host/snd_host_rd.sv
snd_host_rd_fv.sv
