rtl/hdd/bgn_hdd_chk.sv
