-f rtl/common/common.f
-f rtl/dma/dma.f
