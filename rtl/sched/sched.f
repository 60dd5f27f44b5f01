rtl/sched/snd_ds_sched.sv
