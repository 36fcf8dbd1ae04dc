# Output path and register file: lint builds. The unit lists hold only the unit's own
# files, so these builds add the shared primitives in front. Both units sit in bgn_top
# without parameter overrides, so the top's elab covers them.
LINT_BUILDS += bgn_dma:rtl/dma/dma_lint.f bgn_reg:rtl/reg/reg_lint.f
