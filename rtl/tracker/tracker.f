rtl/tracker/snd_cpl_tracker.sv
