# Encoder and its read engine: lint and elaboration builds.
LINT_BUILDS += bgn_enc:rtl/enc/enc_lint.f bgn_dma_rd:rtl/enc/enc_lint.f
ELAB_TOPS   += bgn_enc:rtl/enc/enc_lint.f
