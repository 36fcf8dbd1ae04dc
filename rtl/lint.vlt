`verilator_config
// Every unit includes the whole shared definition file, so most of its localparams are unused in any one module
lint_off -rule UNUSEDPARAM -file "*/rtl/include/bgn_defs.vh"
lint_off -rule UNUSEDPARAM -file "rtl/include/bgn_defs.vh"
