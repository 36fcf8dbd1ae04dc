source $::env(BGN_PORT_BUDGETS)

# CLOCK
# A unit without a clock port is timed from inputs to outputs against a virtual clock
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $bgn_clock_ps $clock_port
} else {
  create_clock -name clk -period $bgn_clock_ps
}

# INPUTS
# The synchronized reset (rst_n) is an ordinary input here, so its net is buffered by the
# placement repair and the recovery and removal checks see the budgeted arrival.
set inputs [all_inputs -no_clocks]
set_input_delay -max $bgn_input_delay_max -clock clk $inputs
set_input_delay -min $bgn_input_delay_min -clock clk $inputs

# OUTPUTS
set_output_delay -max $bgn_output_delay_max -clock clk [all_outputs]
set_output_delay -min $bgn_output_delay_min -clock clk [all_outputs]
