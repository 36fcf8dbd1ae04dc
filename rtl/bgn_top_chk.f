-f rtl/common/common_chk.f
-f rtl/reg/reg_chk.f
-f rtl/cmd/cmd_chk.f
-f rtl/pwr/pwr_chk.f
-f rtl/hdd/hdd_chk.f
-f rtl/syn/syn_chk.f
-f rtl/dma/dma_chk.f
-f rtl/enc/enc_chk.f
