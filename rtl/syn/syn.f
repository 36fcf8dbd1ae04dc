rtl/common/bgn_gf_mul.v
rtl/common/bgn_gf_mul_col.v
rtl/common/bgn_rot_col.v
rtl/common/bgn_col_acc.v
rtl/common/bgn_crc32c_256.v
rtl/syn/bgn_syn.v
