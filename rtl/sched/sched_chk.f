rtl/sched/snd_ds_sched_chk.sv
