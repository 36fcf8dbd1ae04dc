rtl/common/bgn_ram_1p.v
rtl/common/bgn_ram_1r1w.v
rtl/common/bgn_clk_gate.v
rtl/common/bgn_rst_sync.v
rtl/common/bgn_fifo.v
rtl/common/bgn_gf_mul.v
rtl/common/bgn_gf_inv.v
rtl/common/bgn_gf_mul_col.v
rtl/common/bgn_rot_col.v
rtl/common/bgn_rot_win16.v
rtl/common/bgn_crc32c_256.v
rtl/common/bgn_col_acc.v
