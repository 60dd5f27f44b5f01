# =============================================================================
# sched_reach.sby
# Reduced scheduler queues fill, drain and make TLPs wait
# =============================================================================

[options]
mode cover
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SND_FV_COVER --top snd_ds_sched_fv snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_tlp_if.sv snd_txnp_if.sv snd_err_if.sv snd_fifo.sv snd_rr_arb.sv snd_fc_check.sv snd_ram_2p.sv snd_ds_stall.sv snd_ds_npq.sv snd_ds_pq.sv snd_ds_sched.sv snd_ds_sched_chk.sv snd_ds_sched_fv.sv
prep -top snd_ds_sched_fv
chformal -remove a:src=snd_ds_sched_chk.sv:*

[files]
../rtl/pkg/snd_pkg.sv
../rtl/if/snd_cfg_if.sv
../rtl/if/snd_ctl_if.sv
../rtl/if/snd_tlp_if.sv
../rtl/if/snd_txnp_if.sv
../rtl/if/snd_err_if.sv
../rtl/lib/snd_fifo.sv
../rtl/lib/snd_rr_arb.sv
../rtl/lib/snd_fc_check.sv
../rtl/lib/snd_ram_2p.sv
../rtl/sched/snd_ds_stall.sv
../rtl/sched/snd_ds_npq.sv
../rtl/sched/snd_ds_pq.sv
../rtl/sched/snd_ds_sched.sv
../rtl/sched/snd_ds_sched_chk.sv
snd_ds_sched_fv.sv
