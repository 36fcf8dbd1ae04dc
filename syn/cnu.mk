# Check-node unit: one lane is synthesized and elaborated, and the sixteen-lane top is
# linted with its lanes. The top adds only wiring and the framing OR to the lane, and its
# elaboration takes minutes, so the lane stands in for it in elab.
SYN_UNITS += cnu
SYN_TOP_cnu := bgn_cnu_lane
SYN_FILELISTS_cnu := rtl/common/common.f rtl/cnu/cnu.f

LINT_BUILDS += bgn_cnu:rtl/cnu/cnu_lint.f
ELAB_TOPS += bgn_cnu_lane:rtl/cnu/cnu_lint.f
