source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(PNR_STAGE)
load_design $stage.odb $::env(PNR_SDC).sdc
set sta_recovery_removal_checks_enabled 1

# PARASITICS
# The routed design is read with the extracted SPEF of the finish stage. Before routing the
# clock is ideal until CTS and the wires are estimated from placement.
set spef $::env(RESULTS_DIR)/6_final.spef
if {$stage eq "6_final" && [file exists $spef]} {
  set_propagated_clock [all_clocks]
  read_spef $spef
  set parasitics extracted
} else {
  if {[string index $stage 0] >= 4} {
    set_propagated_clock [all_clocks]
  }
  estimate_parasitics -placement
  set parasitics placement
}

# PORT CLOCK
# After CTS every port of a clocked unit is timed from one register clock pin (cts_ports.tcl)
set sdc [open $::env(RESULTS_DIR)/$::env(PNR_SDC).sdc]
set references [lsort -unique [regexp -all -inline {\-reference_pin \[get_pins \{[^\}]+\}\]} [read $sdc]]]
close $sdc
set clocked [expr {[llength [get_ports -quiet clk]] > 0}]
if {[llength $references] > 1} {
  error "ports of $::env(DESIGN_NAME) refer to more than one clock pin: $references"
}
if {[llength $references] == 1} {
  # A pin property read before the first timing update finds no timing graph
  sta::worst_slack -max
  regexp {\{([^\}]+)\}} [lindex $references 0] -> reference
  set pin [get_pins $reference]
  set port_clock [format "%s %.1f %.1f" $reference [get_property $pin arrival_max_rise] \
    [get_property $pin arrival_min_rise]]
} elseif {$clocked && [string index $stage 0] >= 4} {
  error "ports of $::env(DESIGN_NAME) are timed from the ideal clock edge after CTS"
} else {
  set port_clock ideal
}

# SLACK PER CORNER
set out [open $::env(REPORTS_DIR)/bgn_corners.txt w]
puts $out "stage $stage"
puts $out "parasitics $parasitics"
puts $out "port_clock $port_clock"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    set slack [sta::worst_slack -corner $corner $delay]
    puts $out [format "%s %s %.1f" $corner $check $slack]
  }

  # Register to register alone, because a path through the unit from port to port gets no budget
  set paths [find_timing_paths -from [all_registers] -to [all_registers] -path_delay max \
    -corner $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $out "$corner internal none"
  } else {
    puts $out [format "%s internal %.1f" $corner [get_property [lindex $paths 0] slack]]
  }
}
close $out

# WORST PATHS
set paths $::env(REPORTS_DIR)/bgn_paths.txt
file delete $paths
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -group_path_count 3 -fields {fanout cap slew} \
    -digits 1 >> $paths
  report_checks -corner $corner -path_delay min -group_path_count 3 -digits 1 >> $paths
}
