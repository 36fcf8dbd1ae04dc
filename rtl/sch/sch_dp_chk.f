rtl/sch/bgn_sch_v2c_chk.sv
rtl/sch/bgn_sch_vnu_chk.sv
rtl/sch/bgn_sch_syn_chk.sv
