rtl/pkg/snd_pkg.sv
rtl/if/snd_tlp_if.sv
rtl/if/snd_rxc_if.sv
rtl/if/snd_np_if.sv
rtl/if/snd_post_if.sv
rtl/if/snd_fence_if.sv
rtl/if/snd_tag_if.sv
rtl/if/snd_txnp_if.sv
rtl/if/snd_err_if.sv
rtl/if/snd_ctl_if.sv
rtl/if/snd_cfg_if.sv
rtl/if/snd_csr_if.sv
rtl/lib/snd_fifo.sv
rtl/lib/snd_rr_arb.sv
rtl/lib/snd_fc_check.sv
rtl/lib/snd_ram_2p.sv
-f rtl/host/host.f
-f rtl/sched/sched.f
-f rtl/tracker/tracker.f
-f rtl/rx/rx.f
-f rtl/dma/dma.f
-f rtl/cont/cont.f
-f rtl/regs/regs.f
rtl/top/snd_rc_top.sv
