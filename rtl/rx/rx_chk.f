rtl/rx/snd_rx_check_chk.sv
