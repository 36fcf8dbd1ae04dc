rtl/enc/bgn_enc_chk.sv
rtl/enc/bgn_dma_rd_chk.sv
