rtl/dma/snd_dma_pkg.sv
rtl/dma/snd_dma_post.sv
rtl/dma/snd_dma_wr.sv
rtl/dma/snd_dma_rdq.sv
rtl/dma/snd_dma_rd.sv
rtl/dma/snd_dma_cplgen.sv
rtl/dma/snd_dma_cplout.sv
rtl/dma/snd_us_dma.sv
