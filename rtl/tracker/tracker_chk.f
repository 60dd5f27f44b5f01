rtl/tracker/snd_cpl_tracker_chk.sv
