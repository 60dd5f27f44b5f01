rtl/host/snd_host_pkg.sv
rtl/host/snd_host_fifo.sv
rtl/host/snd_host_decode.sv
rtl/host/snd_host_rd.sv
rtl/host/snd_host_wq.sv
rtl/host/snd_host_np.sv
rtl/host/snd_host_wform.sv
rtl/host/snd_host_wsend.sv
rtl/host/snd_host_wr.sv
rtl/host/snd_host_resp.sv
rtl/host/snd_host_bridge.sv
