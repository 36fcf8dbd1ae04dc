# Soft-engine scheduler synthesis and lint.
SYN_UNITS += sch
SYN_TOP_sch := bgn_sch
SYN_FILELISTS_sch := rtl/common/common.f rtl/sch/sch.f

LINT_BUILDS += bgn_sch:rtl/sch/sch_lint.f
