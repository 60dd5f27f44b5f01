# =============================================================================
# tracker_reach.sby
# Reduced tag pool fills, drains and reuses values
# =============================================================================

[options]
mode cover
depth 16
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SND_FV_COVER --top snd_cpl_tracker_fv snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_tag_if.sv snd_rxc_if.sv snd_txnp_if.sv snd_fence_if.sv snd_err_if.sv snd_ram_2p.sv snd_rr_arb.sv snd_cpl_free_list.sv snd_cpl_ring.sv snd_cpl_tracker.sv snd_cpl_tracker_chk.sv snd_cpl_tracker_fv.sv
hierarchy -top snd_cpl_tracker_fv
blackbox snd_cpl_ring
prep -top snd_cpl_tracker_fv
memory_map
opt -fast

[files]
../rtl/pkg/snd_pkg.sv
../rtl/if/snd_cfg_if.sv
../rtl/if/snd_ctl_if.sv
../rtl/if/snd_tag_if.sv
../rtl/if/snd_rxc_if.sv
../rtl/if/snd_txnp_if.sv
../rtl/if/snd_fence_if.sv
../rtl/if/snd_err_if.sv
../rtl/lib/snd_ram_2p.sv
../rtl/lib/snd_rr_arb.sv
../rtl/tracker/snd_cpl_free_list.sv
../rtl/tracker/snd_cpl_ring.sv
../rtl/tracker/snd_cpl_tracker.sv
../rtl/tracker/snd_cpl_tracker_chk.sv
snd_cpl_tracker_fv.sv
