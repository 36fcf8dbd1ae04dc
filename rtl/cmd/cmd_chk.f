rtl/cmd/bgn_cmd_chk.sv
