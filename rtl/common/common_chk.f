rtl/common/bgn_ram_1p_chk.sv
rtl/common/bgn_ram_1r1w_chk.sv
rtl/common/bgn_rst_sync_chk.sv
rtl/common/bgn_fifo_chk.sv
rtl/common/bgn_col_acc_chk.sv
