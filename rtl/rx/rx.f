rtl/rx/snd_rx_pkg.sv
rtl/rx/snd_rx_decode.sv
rtl/rx/snd_rx_post_buf.sv
rtl/rx/snd_rx_check.sv
