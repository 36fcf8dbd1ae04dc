# OpenSTA setup check of a synthesized unit at 400 MHz, slow corner.
# Environment: SYN_TOP, SYN_OUT, SYN_LIBS, SYN_MACRO_LIBS, optional SYN_IO_DELAY_PS.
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
# net before placement, so recovery and removal checks are left to the placed design
set async_pins [get_pins -quiet -hierarchical -filter "name == SETN || name == RESETN"]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}

# REPORTS
report_checks -path_delay max -group_path_count 5 -fields {fanout slew cap} \
  -digits 1 > $out/sta_paths.txt
report_worst_slack -max -digits 1 > $out/sta_worst.txt
report_tns -digits 1 >> $out/sta_worst.txt
