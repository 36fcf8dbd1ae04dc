# Output path and register file: lint and elaboration builds.
LINT_BUILDS += bgn_dma:rtl/dma/dma.f bgn_reg:rtl/reg/reg.f
ELAB_TOPS   += bgn_dma:rtl/dma/dma.f bgn_reg:rtl/reg/reg.f
