rtl/dma/snd_us_dma_chk.sv
