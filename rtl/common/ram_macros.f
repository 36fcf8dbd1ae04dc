rtl/common/bgn_ram_1p_macro.v
rtl/common/bgn_ram_1r1w_macro.v
