`verilator_config
// The encoder reads only the tag, code and address of a job descriptor.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/bgn_enc_disp.v" -match "*enc_job_data*"
// The frame length in the order record and the solver's tag are read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/bgn_enc.v" -match "*info_data*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/bgn_enc.v" -match "*solve_tag*"
// The packer takes only the first beat of the shifted parity column.
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/bgn_enc_pack.v" -match "*source_shifted*"
// These FIFOs need no fill level.
lint_off -rule PINCONNECTEMPTY -file "*rtl/enc/bgn_enc.v" -match "*fifo_count*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/dma/bgn_dma_rd.v" -match "*fifo_count*"
// SLVERR and DECERR differ from OKAY and EXOKAY in RRESP bit 1 alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bgn_dma_rd.v" -match "*m_axi_rresp*"
// The burst tracker holds an entry whenever a burst is outstanding, so its valid is read only by
// the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/bgn_dma_rd.v" -match "*trk_out_valid*"
