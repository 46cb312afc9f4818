# Timing repair with a larger buffer allowance

# Every input of a unit may change 20 ps after the clock at its port, so hold is
# repaired on every input path against the unit's own clock tree. A unit with
# many inputs and few cells (the output framing) needs more hold buffers than
# the default allowance of 20 % of its instances, so the allowance is raised.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
