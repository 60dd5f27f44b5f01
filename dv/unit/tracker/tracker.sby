# =============================================================================
# tracker.sby
# Tag ownership invariant of the tracker, bounded and inductive
# =============================================================================

[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 8
prove: mode prove

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang -D FORMAL --top formal_tracker snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_tag_if.sv snd_rxc_if.sv snd_txnp_if.sv snd_fence_if.sv snd_err_if.sv snd_ram_2p.sv snd_rr_arb.sv snd_cpl_free_list.sv snd_cpl_ring.sv snd_cpl_tracker.sv snd_cpl_tracker_chk.sv tb_tracker.sv formal_tracker.sv
hierarchy -top formal_tracker
# The ring only carries payload, which no property reads
blackbox snd_cpl_ring
prep -top formal_tracker

[files]
../../../rtl/pkg/snd_pkg.sv
../../../rtl/if/snd_cfg_if.sv
../../../rtl/if/snd_ctl_if.sv
../../../rtl/if/snd_tag_if.sv
../../../rtl/if/snd_rxc_if.sv
../../../rtl/if/snd_txnp_if.sv
../../../rtl/if/snd_fence_if.sv
../../../rtl/if/snd_err_if.sv
../../../rtl/lib/snd_ram_2p.sv
../../../rtl/lib/snd_rr_arb.sv
../../../rtl/tracker/snd_cpl_free_list.sv
../../../rtl/tracker/snd_cpl_ring.sv
../../../rtl/tracker/snd_cpl_tracker.sv
../../../rtl/tracker/snd_cpl_tracker_chk.sv
tb_tracker.sv
formal_tracker.sv
