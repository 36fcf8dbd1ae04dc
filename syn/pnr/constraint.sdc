source $::env(BGN_PORT_BUDGETS)
source $::env(BGN_PORT_DELAYS)

# CLOCK
# A unit without a clock port is timed from inputs to outputs against a virtual clock
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $bgn_clock_ps $clock_port
} else {
  create_clock -name clk -period $bgn_clock_ps
}

# PORTS
# Until CTS the clock is ideal, so the ports are timed from its edge like the registers.
# cts_ports.tcl moves them onto the built tree.
bgn_port_delays {}
