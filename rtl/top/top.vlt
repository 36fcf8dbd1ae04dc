`verilator_config
// Each unit's file list names the shared primitives it uses, so the instance
// list reads some of them more than once.
lint_off -rule MODDUP -file "*rtl/common/*"
// The synchronizer's last stage is the reset of the whole instance, and it is
// shifted in from the stage before it by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/bgn_rst_sync.v"
