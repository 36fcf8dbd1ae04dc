# Check-node unit: one lane is synthesized, the sixteen-lane unit is linted and elaborated.
SYN_UNITS += cnu
SYN_TOP_cnu := bgn_cnu_lane
SYN_FILELISTS_cnu := rtl/cnu/cnu.f

LINT_BUILDS += bgn_cnu:rtl/cnu/cnu.f
ELAB_TOPS += bgn_cnu:rtl/cnu/cnu.f
