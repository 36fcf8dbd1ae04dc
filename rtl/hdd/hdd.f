rtl/hdd/bgn_hdd_popcount.v
rtl/hdd/bgn_hdd_col.v
rtl/hdd/bgn_hdd_cnt.v
rtl/hdd/bgn_hdd_out.v
rtl/hdd/bgn_hdd.v
