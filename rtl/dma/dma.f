rtl/common/bgn_ram_1p.v
rtl/common/bgn_fifo.v
rtl/dma/bgn_dma_gearbox.v
rtl/dma/bgn_dma_wr.v
rtl/dma/bgn_dma.v
