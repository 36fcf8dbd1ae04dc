rtl/common/bgn_ram_1r1w.v
rtl/common/bgn_gf_mul.v
rtl/common/bgn_gf_inv.v
rtl/common/bgn_gf_mul_col.v
rtl/common/bgn_rot_col.v
rtl/common/bgn_col_acc.v
rtl/hdd/bgn_hdd_popcount.v
rtl/hdd/bgn_hdd_col.v
rtl/hdd/bgn_hdd_out.v
rtl/hdd/bgn_hdd.v
