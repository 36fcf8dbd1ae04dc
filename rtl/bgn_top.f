-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/cmd/cmd.f
-f rtl/pwr/pwr.f
-f rtl/hdd/hdd.f
-f rtl/syn/syn.f
-f rtl/dma/dma.f
-f rtl/enc/enc.f
-f rtl/llr/llr.f
-f rtl/cnu/cnu.f
-f rtl/sch/sch.f
rtl/top/bgn_top.v
