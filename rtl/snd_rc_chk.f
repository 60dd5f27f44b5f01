rtl/lib/snd_ram_2p_chk.sv
-f rtl/host/host_chk.f
-f rtl/sched/sched_chk.f
-f rtl/tracker/tracker_chk.f
-f rtl/rx/rx_chk.f
-f rtl/dma/dma_chk.f
-f rtl/cont/cont_chk.f
-f rtl/regs/regs_chk.f
-f rtl/top/top_chk.f
