rtl/llr/bgn_llr_chk.sv
