rtl/host/snd_host_bridge.sv
