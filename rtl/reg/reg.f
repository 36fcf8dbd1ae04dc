rtl/reg/bgn_reg_loader.v
rtl/reg/bgn_reg_code.v
rtl/reg/bgn_reg_llr.v
rtl/reg/bgn_reg_stats.v
rtl/reg/bgn_reg.v
