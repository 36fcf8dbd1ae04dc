# Instance top and the command and power units: lint and elaboration builds.
LINT_BUILDS += bgn_top:rtl/bgn_top.f bgn_cmd:rtl/cmd/cmd_lint.f bgn_pwr:rtl/pwr/pwr.f
ELAB_TOPS   += bgn_top:rtl/bgn_top.f
