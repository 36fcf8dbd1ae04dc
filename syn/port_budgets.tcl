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
# Hold is checked as if the far side launched or captured right at the clock edge
set bgn_input_delay_min  0
set bgn_output_delay_min 0
