rtl/cont/snd_containment_cov.sv
rtl/sched/snd_ds_sched_cov.sv
rtl/tracker/snd_cpl_tracker_cov.sv
rtl/rx/snd_rx_check_cov.sv
rtl/dma/snd_us_dma_cov.sv
rtl/host/snd_host_bridge_cov.sv
rtl/regs/snd_regs_cov.sv
