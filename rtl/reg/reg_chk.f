rtl/reg/bgn_reg_chk.sv
