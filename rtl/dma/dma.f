rtl/dma/snd_us_dma.sv
