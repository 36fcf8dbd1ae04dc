rtl/dma/bgn_dma_chk.sv
