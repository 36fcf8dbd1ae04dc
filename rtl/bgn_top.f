-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/cmd/cmd.f
-f rtl/pwr/pwr.f
-f rtl/hdd/hdd.f
-f rtl/syn/syn.f
-f rtl/dma/dma.f
-f rtl/enc/enc.f
rtl/top/bgn_top.v
