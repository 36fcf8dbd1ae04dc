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
# A gated clock that leaves the unit is part of the clock network, not data
set outputs {}
foreach port [all_outputs] {
  if {![bgn_clock_output $::env(DESIGN_NAME) [get_full_name $port]]} {
    lappend outputs $port
  }
}
set_output_delay -max $bgn_output_delay_max -clock clk $outputs
set_output_delay -min $bgn_output_delay_min -clock clk $outputs

# LANE PORTS
# A lane takes the shares of its port groups, as in the whole-instance synthesis
foreach port [concat $inputs $outputs] {
  set group [bgn_lane_port_group $::env(DESIGN_NAME) [get_full_name $port]]
  if {$group eq ""} {
    continue
  }
  if {[get_property $port direction] eq "input"} {
    set_input_delay -max [bgn_lane_drive_ps $group input] -clock clk $port
  } else {
    set_output_delay -max [expr {$bgn_clock_ps - [bgn_lane_drive_ps $group output]}] -clock clk $port
  }
}

# PORT-TO-PORT PATHS
# A budgeted path from an input to an output with no register on it gets its share of the
# cycle on top of the two port delays, as in the unit synthesis
foreach entry $bgn_port_paths {
  lassign $entry module input output share reason
  if {$module ne $::env(DESIGN_NAME)} {
    continue
  }
  set from {}
  set to {}
  foreach port [concat $inputs $outputs] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} base
    if {$base eq $input} {
      lappend from $port
    } elseif {$base eq $output} {
      lappend to $port
    }
  }
  if {[llength $from] == 0 || [llength $to] == 0} {
    error "port path $module $input -> $output names a port that the design does not have"
  }
  set_max_delay [expr {$bgn_input_delay_max + $share + $bgn_output_delay_max}] -from $from -to $to
}
