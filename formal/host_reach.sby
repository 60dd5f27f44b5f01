# =============================================================================
# host_reach.sby
# Reduced read table fills, wraps and answers every kind
# =============================================================================

[options]
mode cover
depth 12
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SND_FV_COVER --top snd_host_rd_fv snd_pkg.sv snd_host_pkg.sv snd_host_rd.sv snd_host_rd_fv.sv
prep -top snd_host_rd_fv
memory_map
opt -fast

[files]
../rtl/pkg/snd_pkg.sv
../rtl/host/snd_host_pkg.sv
../rtl/host/snd_host_rd.sv
snd_host_rd_fv.sv
