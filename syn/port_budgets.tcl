# Port budgets of a unit or lane run, in picoseconds.
# A path that crosses a unit or lane port is split there. The driving side gets
# bgn_drive_ps of the cycle and sees the rest as output delay, the receiving side
# gets bgn_receive_ps and sees the driver's share as input delay. The two shares
# add up to one cycle, so a crossing path is timed on both sides.
set bgn_clock_ps   2500
set bgn_drive_ps   1250
set bgn_receive_ps [expr {$bgn_clock_ps - $bgn_drive_ps}]

# MAXIMUM DELAYS
set bgn_input_delay_max  $bgn_drive_ps
set bgn_output_delay_max $bgn_receive_ps

# MINIMUM DELAYS
# The hold budget splits like the setup shares. A driving side promises that its output
# changes no earlier than bgn_hold_ps after the ideal clock edge, its own clock insertion
# delay and clock-to-output included, so its outputs get a minimum output delay of
# -bgn_hold_ps and the hold repair pads a driver whose clock tree is shallower. A
# receiving side counts on that promise with a minimum input delay of bgn_hold_ps, and
# pads an input only as far as its own clock insertion delay exceeds it. With 0 ps on
# both sides, every input of a laid-out unit was padded to the unit's whole fast-corner
# insertion delay (see the synthesis note, Layout).
set bgn_hold_ps 100
set bgn_input_delay_min  $bgn_hold_ps
set bgn_output_delay_min [expr {-$bgn_hold_ps}]

# LANE PORT GROUPS
# Every lane port other than clk and rst_n is listed with its group. A split port
# takes the shares above, and a number instead gives the driver's share of that
# port in picoseconds. A registered port goes straight into a flip-flop of the
# lane (or comes straight out of one), so the lane side keeps only
# bgn_register_ps and the other side gets the rest of the cycle. The lane run
# checks that every registered port is one.
# In layout the lane's share also holds the insertion delay of its own clock
# tree, while the far side is timed on an ideal clock, so it is 600 ps and not
# one flip-flop delay.
set bgn_register_ps 600
set bgn_lane_ports {
  bgn_cnu_lane     cnu_flush      split
  bgn_cnu_lane     cnu_in_valid   split
  bgn_cnu_lane     cnu_in_first   split
  bgn_cnu_lane     cnu_in_last    split
  bgn_cnu_lane     cnu_in_msg     split
  bgn_cnu_lane     cnu_out_valid  registered
  bgn_cnu_lane     cnu_out_first  registered
  bgn_cnu_lane     cnu_out_last   registered
  bgn_cnu_lane     cnu_out_c2v    registered
  bgn_cnu_lane     cnu_out_v2c    registered
  bgn_sch_v2c_lane lane_post      1050
  bgn_sch_v2c_lane lane_c2v       600
  bgn_sch_v2c_lane lane_c2v_zero  split
  bgn_sch_v2c_lane lane_coef      registered
  bgn_sch_v2c_lane lane_msg       registered
  bgn_sch_vnu_lane lane_c2v       550
  bgn_sch_vnu_lane lane_v2c       split
  bgn_sch_vnu_lane lane_coef_inv  split
  bgn_sch_vnu_lane lane_c2v_word  registered
  bgn_sch_vnu_lane lane_post      registered
  bgn_sch_vnu_lane lane_floor     registered
  bgn_sch_vnu_lane lane_dec       registered
}

# Group of a lane port (bus bits go by their bus), or an empty string if it has none
proc bgn_lane_port_group {module port} {
  global bgn_lane_ports
  regsub {\[[0-9]+\]$} $port {} base
  foreach {entry_module entry_port group} $bgn_lane_ports {
    if {$entry_module eq $module && $entry_port eq $base} {
      return $group
    }
  }
  return ""
}

# Share of the cycle taken by the side that drives a lane port
proc bgn_lane_drive_ps {group direction} {
  global bgn_clock_ps bgn_drive_ps bgn_register_ps
  if {$group eq "split"} {
    return $bgn_drive_ps
  }
  if {[string is integer -strict $group]} {
    return $group
  }
  if {$direction eq "input"} {
    return [expr {$bgn_clock_ps - $bgn_register_ps}]
  }
  return $bgn_register_ps
}

# CLOCK OUTPUTS
# bgn_pwr holds the engine clock gates and hands the gated clocks to bgn_top. They
# belong to the clock network, like clk itself, so they get no data delay.
set bgn_clock_outputs {
  bgn_pwr pwr_hdd_clk
  bgn_pwr pwr_out_clk
  bgn_pwr pwr_soft_clk
  bgn_pwr pwr_enc_clk
}

# Whether a port of a module is one of its clock outputs
proc bgn_clock_output {module port} {
  global bgn_clock_outputs
  foreach {entry_module entry_port} $bgn_clock_outputs {
    if {$entry_module eq $module && $entry_port eq $port} {
      return 1
    }
  }
  return 0
}
