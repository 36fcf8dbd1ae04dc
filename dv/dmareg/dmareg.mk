# Output path and register file: lint and elaboration builds. The unit lists hold only the
# unit's own files, so these builds add the shared primitives in front.
LINT_BUILDS += bgn_dma:rtl/dma/dma_lint.f bgn_reg:rtl/reg/reg_lint.f
ELAB_TOPS   += bgn_dma:rtl/dma/dma_lint.f bgn_reg:rtl/reg/reg_lint.f
