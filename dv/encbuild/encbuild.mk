# Encoder lint build. The read engine is linted inside bgn_dma, and the top's elab
# covers the encoder, which bgn_top holds without parameter overrides.
LINT_BUILDS += bgn_enc:rtl/enc/enc_lint.f
