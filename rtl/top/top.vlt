`verilator_config
// The synchronizer's last stage is the reset of the whole instance, and it is
// shifted in from the stage before it by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/bgn_rst_sync.v"
