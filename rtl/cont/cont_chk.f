rtl/cont/snd_containment_chk.sv
