rtl/sch/bgn_sch_v2c_lane.v
rtl/sch/bgn_sch_v2c.v
rtl/sch/bgn_sch_vnu_lane.v
rtl/sch/bgn_sch_vnu.v
rtl/sch/bgn_sch_syn_rot.v
rtl/sch/bgn_sch_syn.v
