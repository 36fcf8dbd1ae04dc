rtl/dma/bgn_dma_gearbox.v
rtl/dma/bgn_dma_wr.v
rtl/dma/bgn_dma_soft.v
rtl/dma/bgn_dma_fast.v
rtl/dma/bgn_dma_rd.v
rtl/dma/bgn_dma.v
