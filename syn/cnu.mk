# Check-node unit: one lane is synthesized and elaborated. The top adds only wiring and the
# framing OR to the lane, and its elaboration takes minutes, so the lane stands in for it in
# elab. The sixteen-lane unit is linted inside bgn_top.
SYN_UNITS += cnu
SYN_TOP_cnu := bgn_cnu_lane
SYN_FILELISTS_cnu := rtl/common/common.f rtl/cnu/cnu.f

ELAB_TOPS += bgn_cnu_lane:rtl/cnu/cnu_lint.f
