rtl/sched/snd_ds_stall.sv
rtl/sched/snd_ds_npq.sv
rtl/sched/snd_ds_pq.sv
rtl/sched/snd_ds_sched.sv
