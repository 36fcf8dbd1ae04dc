-f rtl/common/common.f
rtl/hdd/bgn_hdd_popcount.v
-f rtl/dma/dma.f
