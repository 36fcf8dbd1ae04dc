# OpenSTA setup check of a synthesized unit at 400 MHz, slow corner.
# Environment: SYN_TOP, SYN_OUT, SYN_LIBS, SYN_MACRO_LIBS, optional SYN_IO_DELAY_PS and SYN_KEEP
# (instances of the top kept as hierarchy, each reported with its worst path).
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set clock_ps 2500
set io_delay 0
if {[info exists ::env(SYN_IO_DELAY_PS)]} {
  set io_delay $::env(SYN_IO_DELAY_PS)
}

foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top

# CONSTRAINTS
# Resets are left untimed because they are not buffered before placement
# A unit without a clock is timed from inputs to outputs against a virtual one
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_ps [get_ports clk]
} else {
  create_clock -name clk -period $clock_ps
}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "rst_n"} {
    set_false_path -from $port
  } elseif {$name ne "clk"} {
    set_input_delay $io_delay -clock clk $port
  }
}
set_output_delay $io_delay -clock clk [all_outputs]

# The synchronized reset reaches every asynchronous set and reset pin through an unbuffered
# net before placement, so recovery and removal checks are left to the placed design. Paths through
# the nets that drive those pins (the reset distribution, also where it enters clear and enable
# logic) are not timed either: one inverter drives thousands of loads until the net is buffered.
set async_pins [get_pins -quiet -hierarchical -filter "name == SETN || name == RESETN"]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
  set reset_nets [get_nets -quiet -of_objects $async_pins]
  set_false_path -through $reset_nets
  set f [open $out/sta_reset.txt w]
  puts $f "asynchronous pins [llength $async_pins] nets [llength $reset_nets]"
  close $f
}

# REPORTS
report_checks -path_delay max -group_path_count 5 -fields {fanout slew cap} \
  -digits 1 > $out/sta_paths.txt
report_worst_slack -max -digits 1 > $out/sta_worst.txt
report_tns -digits 1 >> $out/sta_worst.txt

# One line per kept instance: instance, module and the slack of the worst path that ends in it
if {[info exists ::env(SYN_KEEP)] && [llength $::env(SYN_KEEP)] > 0} {
  set f [open $out/sta_units.txt w]
  foreach inst $::env(SYN_KEEP) {
    set cell [get_cells $inst]
    set leaves [get_cells -quiet $inst/*]
    set ends [find_timing_paths -path_delay max -to $leaves -group_path_count 1 -endpoint_path_count 1]
    set slack INF
    foreach end $ends {
      set s [get_property $end slack]
      if {$slack eq "INF" || $s < $slack} {
        set slack $s
      }
    }
    puts $f "$inst [get_property $cell ref_name] [llength $leaves] $slack"
  }
  close $f
}
