-f rtl/common/common_chk.f
-f rtl/reg/reg_chk.f
-f rtl/cmd/cmd_chk.f
-f rtl/pwr/pwr_chk.f
-f rtl/hdd/hdd_chk.f
-f rtl/syn/syn_chk.f
-f rtl/dma/dma_chk.f
-f rtl/enc/enc_chk.f
-f rtl/llr/llr_chk.f
-f rtl/cnu/cnu_chk.f
-f rtl/sch/sch_chk.f
