rtl/syn/bgn_syn.v
