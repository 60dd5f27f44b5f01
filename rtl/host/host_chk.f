rtl/host/snd_host_bridge_chk.sv
