rtl/enc/bgn_enc_chk.sv
rtl/dma/bgn_dma_rd_chk.sv
