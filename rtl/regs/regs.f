rtl/regs/snd_regs.sv
