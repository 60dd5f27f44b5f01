rtl/cont/snd_containment.sv
