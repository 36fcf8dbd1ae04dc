rtl/llr/bgn_llr_half.v
rtl/llr/bgn_llr_sym.v
rtl/llr/bgn_llr.v
