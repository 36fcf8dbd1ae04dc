rtl/common/bgn_ram_1r1w_chk.sv
rtl/cnu/bgn_cnu_lane_chk.sv
rtl/cnu/bgn_cnu_chk.sv
