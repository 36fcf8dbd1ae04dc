# Check-node unit: one lane is synthesized and elaborated. The top adds only wiring and the
# framing OR to the lane, and its elaboration takes minutes, so the lane stands in for it in
# elab. The sixteen-lane unit is linted inside bgn_top.
SYN_UNITS += cnu
SYN_TOP_cnu := bgn_cnu_lane
SYN_FILELISTS_cnu := rtl/common/common.f rtl/cnu/cnu.f

ELAB_TOPS += bgn_cnu_lane:rtl/cnu/cnu_lint.f

# The lane at the reduced message length (BGN_REDUCED_NM) is the size that is laid out, so it
# is synthesized, linted and elaborated on its own as well.
SYN_UNITS += cnu_reduced
SYN_TOP_cnu_reduced := bgn_cnu_lane
SYN_FILELISTS_cnu_reduced := $(SYN_FILELISTS_cnu)
SYN_DEFINES_cnu_reduced := BGN_REDUCED_NM
SYN_BUDGETS_cnu_reduced := lane

LINT_BUILDS += bgn_cnu_lane:rtl/cnu/cnu_reduced.f bgn_cnu:rtl/cnu/cnu_reduced.f
ELAB_TOPS += bgn_cnu_lane:rtl/cnu/cnu_reduced.f
