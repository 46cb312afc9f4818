# Timing repair from the unit's own flops

# Move the port budgets onto the built clock tree
# Repair runs after clock tree synthesis and again after global routing, and
# each time the reference flop is picked on the tree as it then stands.
source [file join [file dirname [info script]] clock_reference.tcl]

# Raise the buffer allowance
# A unit with many registered inputs and few cells (the output framing) can
# need more hold buffers than the default allowance of 20 % of its instances.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  clock_reference_apply
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
