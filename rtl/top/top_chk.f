rtl/top/snd_rc_top_chk.sv
