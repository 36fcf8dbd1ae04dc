-f rtl/common/common.f
-f rtl/reg/reg.f
-f rtl/cmd/cmd.f
-f rtl/pwr/pwr.f
// The fast-path and syndrome lists also name the shared primitives they use,
// so only their own files are read here.
rtl/hdd/bgn_hdd_popcount.v
rtl/hdd/bgn_hdd_col.v
rtl/hdd/bgn_hdd_out.v
rtl/hdd/bgn_hdd.v
rtl/syn/bgn_syn.v
-f rtl/dma/dma.f
-f rtl/enc/enc.f
rtl/top/bgn_top.v
