# =============================================================================
# sched_chk.sby
# Scheduler checker immediate forms, by induction
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SND_FV_ORDER -D SND_FV_CREDIT -D SND_FV_CHK --top snd_ds_sched_fv snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_tlp_if.sv snd_txnp_if.sv snd_err_if.sv snd_fifo.sv snd_rr_arb.sv snd_fc_check.sv snd_ram_2p.sv snd_ds_stall.sv snd_ds_npq.sv snd_ds_pq.sv snd_ds_sched.sv snd_ds_sched_chk.sv snd_ds_sched_fv.sv
prep -top snd_ds_sched_fv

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
