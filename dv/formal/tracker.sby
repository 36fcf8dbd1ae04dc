[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. bgn_ram_1r1w.v bgn_cmd_tracker.v bgn_fv_reset.sv bgn_cmd_tracker_fv.sv --top bgn_cmd_tracker_fv
prep -top bgn_cmd_tracker_fv

[files]
../../rtl/include/bgn_size.vh
../../rtl/include/bgn_defs.vh
../../rtl/common/bgn_ram_1r1w.v
../../rtl/cmd/bgn_cmd_tracker.v
bgn_fv_reset.sv
bgn_cmd_tracker_fv.sv
