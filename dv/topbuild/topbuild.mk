LINT_BUILDS += bgn_top:rtl/bgn_top.f bgn_cmd:rtl/cmd/cmd.f bgn_pwr:rtl/pwr/pwr.f
ELAB_TOPS   += bgn_top:rtl/bgn_top.f
