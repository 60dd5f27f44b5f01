rtl/tracker/snd_cpl_free_list.sv
rtl/tracker/snd_cpl_ring.sv
rtl/tracker/snd_cpl_tracker.sv
