`verilator_config
// The fast path neither demaps nor checks the job kind, so the die and kind
// fields of the job descriptor are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hdd/bgn_hdd.v" -match "*cmd_hdd_job*"
