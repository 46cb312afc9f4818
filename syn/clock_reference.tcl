# Port budgets from the unit's flops

# Find the constraints beside this file
# The flow clears the variables of other stages, SDC_FILE among them, before
# the clock tree and routing steps.
set ::clock_reference_sdc [file join [file dirname [file normalize [info script]]] constraint.sdc]

# Find the register clock pin nearest the mean slow-corner arrival
# A pin's latest arrival over both corners is the slow corner's.
proc clock_reference_pick {} {
  set pins {}
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {![string is double -strict $arrival] || [string match -nocase *inf* $arrival]} {
      continue
    }
    lappend pins $pin
    lappend arrivals $arrival
  }
  if {[llength $pins] == 0} {
    error "clock_reference: no register clock pin is reached by the clock"
  }
  set mean [expr {[tcl::mathop::+ {*}$arrivals] / [llength $arrivals]}]
  set nearest {}
  set distance Inf
  foreach pin $pins arrival $arrivals {
    if {abs($arrival - $mean) < $distance} {
      set distance [expr {abs($arrival - $mean)}]
      set nearest $pin
    }
  }
  return [list [get_full_name $nearest] $mean [llength $pins]]
}

# Read a pin's early and late rise arrival at one corner
proc clock_reference_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 [get_pins $pin]
  set text [sta::redirect_string_end]
  if {![regexp {\(clk \^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late]} {
    error "clock_reference: no rise arrival at $pin for corner $corner"
  }
  return [list $early $late]
}

# Time every port from the reference pin
# An input or output delay keeps the reference it was created with, so the old
# delays are removed before the constraints are read again.
proc clock_reference_apply {} {
  lassign [clock_reference_pick] pin mean count
  unset_input_delay [all_inputs -no_clocks]
  unset_output_delay [all_outputs]
  set ::port_reference_pin $pin
  uplevel #0 [list source $::clock_reference_sdc]
  puts [format "clock_reference: %s, mean slow-corner arrival %.1f ps over %d clock pins" $pin $mean $count]
  return $pin
}
