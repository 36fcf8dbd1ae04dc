`verilator_config
// The synchronizer's last stage is the reset of the whole instance, and it is
// shifted in from the stage before it by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/bgn_rst_sync.v"
// The scheduler keeps each window's context itself, so the demapper's user
// field is left open at the top.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/bgn_top.v" -match "*llr_out_user*"
