# Fast-path decoder and syndrome unit: lint and elaboration builds.
LINT_BUILDS += bgn_hdd:rtl/hdd/hdd.f bgn_syn:rtl/syn/syn.f
ELAB_TOPS   += bgn_hdd:rtl/hdd/hdd.f bgn_syn:rtl/syn/syn.f
