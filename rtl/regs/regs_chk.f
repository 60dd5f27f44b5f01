rtl/regs/snd_regs_chk.sv
