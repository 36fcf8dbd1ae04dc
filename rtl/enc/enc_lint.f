-f rtl/common/common.f
-f rtl/enc/enc.f
rtl/dma/bgn_dma_rd.v
