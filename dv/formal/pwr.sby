[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. bgn_clk_gate.v bgn_pwr.v bgn_fv_reset.sv bgn_pwr_fv.sv --top bgn_pwr_fv
prep -top bgn_pwr_fv

[files]
../../rtl/include/bgn_size.vh
../../rtl/common/bgn_clk_gate.v
../../rtl/pwr/bgn_pwr.v
bgn_fv_reset.sv
bgn_pwr_fv.sv
