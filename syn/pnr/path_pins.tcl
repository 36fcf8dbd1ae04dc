# The flow sources this file inside a procedure, and the budgets are global variables
uplevel #0 [list source $::env(BGN_PORT_BUDGETS)]

# Bit names of a port, a bus taken whole
# OpenSTA stops with an error on a bit pattern of a scalar port, so that case is caught.
proc bgn_port_bits {name} {
  if {[catch {get_ports -quiet "$name\[*\]"} ports]} {
    set ports {}
  }
  if {[llength $ports] == 0} {
    set ports [get_ports -quiet $name]
  }
  if {[llength $ports] == 0} {
    error "pin group: $::env(DESIGN_NAME) has no port $name"
  }
  set bits {}
  foreach port $ports {
    lappend bits [get_full_name $port]
  }
  return $bits
}

# Ports of the budgeted port-to-port paths of a module, inputs and outputs by their bus names
proc bgn_path_ports {module} {
  global bgn_port_paths
  set names {}
  foreach entry $bgn_port_paths {
    lassign $entry entry_module input output
    if {$entry_module ne $module} {
      continue
    }
    foreach name [list $input $output] {
      if {$name ni $names} {
        lappend names $name
      }
    }
  }
  if {[llength $names] == 0} {
    error "pin group: $module has no budgeted port-to-port path"
  }
  return $names
}

# PORT-TO-PORT PINS
# A budgeted path from an input to an output has only its share of the cycle, so its pins are
# kept as one group in an interval at the middle of one die edge.
proc bgn_path_pins {edge} {
  set design $::env(DESIGN_NAME)
  set names [bgn_path_ports $design]
  set pins {}
  foreach name $names {
    lappend pins {*}[bgn_port_bits $name]
  }

  # EDGE AND LAYER
  # Pins on the top and bottom edges sit on the tracks of the vertical pin layer, and pins on
  # the sides on those of the horizontal one.
  set die [[ord::get_db_block] getDieArea]
  switch -- $edge {
    top - bottom {
      set layer_name [lindex $::env(BGN_PIN_LAYER_V) 0]
      set low [$die xMin]
      set high [$die xMax]
    }
    left - right {
      set layer_name [lindex $::env(BGN_PIN_LAYER_H) 0]
      set low [$die yMin]
      set high [$die yMax]
    }
    default {
      error "pin group: $edge is not a die edge"
    }
  }
  set layer [[ord::get_db_tech] findLayer $layer_name]
  if {$layer eq "NULL"} {
    error "pin group: no layer $layer_name"
  }
  set pitch [ord::dbu_to_microns [$layer getPitch]]
  set low [ord::dbu_to_microns $low]
  set high [ord::dbu_to_microns $high]

  # INTERVAL
  # The pin placer puts pins two tracks apart by default. The interval holds the group twice
  # over, so that the group can still move along the edge.
  set length [expr {[llength $pins] * 2 * 2 * $pitch}]
  if {$length > $high - $low} {
    error "pin group: [llength $pins] pins need [format %.3f $length] um, but the $edge edge of\
      $design is [format %.3f [expr {$high - $low}]] um long"
  }
  set middle [expr {($low + $high) / 2.0}]
  set begin [format %.3f [expr {$middle - $length / 2.0}]]
  set end [format %.3f [expr {$middle + $length / 2.0}]]

  set_io_pin_constraint -pin_names $pins -region $edge:$begin-$end -group
  puts "bgn pin group of [llength $pins] pins ([join $names]) on the $edge edge from $begin\
    to $end um on $layer_name"
}

bgn_path_pins $::env(BGN_PATH_PIN_EDGE)
