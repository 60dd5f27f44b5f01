rtl/rx/snd_rx_check.sv
