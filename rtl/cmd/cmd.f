rtl/cmd/bgn_cmd_parser.v
rtl/cmd/bgn_cmd_gearbox.v
rtl/cmd/bgn_cmd_pages.v
rtl/cmd/bgn_cmd_pool.v
rtl/cmd/bgn_cmd_tracker.v
rtl/cmd/bgn_cmd_cplq.v
rtl/cmd/bgn_cmd.v
