# PORT CLOCK
# The neighbours of a unit sit on the same balanced tree of the instance, so once the unit's own
# tree is built its ports are timed from the clock as it reaches one of its registers, the one of
# median insertion delay. A reference pin is used instead of a virtual clock with source latency
# because it carries the tree's delay at each corner, and a source latency is one figure for all.
# The flow sources this file inside a procedure, and the budgets are global variables
uplevel #0 [list source $::env(BGN_PORT_BUDGETS)]
uplevel #0 [list source $::env(BGN_PORT_DELAYS)]

if {[llength [get_ports -quiet clk]] > 0} {
  set reference [bgn_port_reference]
  if {$reference eq ""} {
    error "no register clock pin of $::env(DESIGN_NAME) has a clock arrival after CTS"
  }
  bgn_port_delays $reference
  puts "bgn port clock $reference"
}

# TIMING REPAIR
# The flow's repair of this stage is skipped (SKIP_CTS_REPAIR_TIMING) and runs here instead,
# after the ports have moved, as the flow's own CTS script runs it.
estimate_parasitics -placement
repair_timing_helper
set result [catch {detailed_placement} message]
if {$result != 0} {
  error "detailed placement failed after the CTS repair: $message"
}
check_placement -verbose
