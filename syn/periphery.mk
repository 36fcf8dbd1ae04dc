# Command unit, registers, output path and power unit
SYN_UNITS += cmd reg dma pwr
SYN_TOP_cmd := bgn_cmd
SYN_FILELISTS_cmd := rtl/common/common.f rtl/cmd/cmd.f
SYN_TOP_reg := bgn_reg
SYN_FILELISTS_reg := rtl/common/common.f rtl/reg/reg.f
SYN_INPUT_MACROS_reg := yes
SYN_TOP_dma := bgn_dma
SYN_FILELISTS_dma := rtl/dma/dma_lint.f
SYN_TOP_pwr := bgn_pwr
SYN_FILELISTS_pwr := rtl/common/common.f rtl/pwr/pwr.f
