rtl/common/bgn_ram_1r1w.v
rtl/common/bgn_gf_mul.v
rtl/common/bgn_gf_inv.v
rtl/reg/bgn_reg_loader.v
rtl/reg/bgn_reg_code.v
rtl/reg/bgn_reg_llr.v
rtl/reg/bgn_reg_stats.v
rtl/reg/bgn_reg.v
