rtl/cnu/bgn_cnu_ecn.v
rtl/cnu/bgn_cnu_fwd_slot.v
rtl/cnu/bgn_cnu_bwd_slot.v
rtl/cnu/bgn_cnu_seq.v
rtl/cnu/bgn_cnu_lane.v
rtl/cnu/bgn_cnu.v
