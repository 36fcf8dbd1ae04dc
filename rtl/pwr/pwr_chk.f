rtl/pwr/bgn_pwr_chk.sv
