rtl/syn/bgn_syn_chk.sv
