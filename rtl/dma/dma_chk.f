rtl/dma/bgn_dma_chk.sv
rtl/dma/bgn_dma_rd_chk.sv
