rtl/dma/shm_dma_funnel.sv
rtl/dma/shm_dma_split.sv
rtl/dma/shm_dma_rd_align.sv
rtl/dma/shm_dma_rd.sv
rtl/dma/shm_dma_wr.sv
rtl/dma/shm_dma.sv
