# Timing constraints, one clock at 600 MHz

# ASAP7 libraries count time in picoseconds.
set clock_port clk
set clock_period 1666.67

# Unit boundary budgets
# Units are laid out one by one, so the port delays are all that stands for the
# path between two units. The driving unit gets 40 % of the period up to its
# output port and the receiving unit the other 60 % from its input port, so the
# two shares add up to one period. A path from an input port straight to an
# output port has no share and must be registered.
set driver_share 0.40
set input_delay_max [expr {$clock_period * $driver_share}]
set output_delay_max [expr {$clock_period * (1.0 - $driver_share)}]

# The receiving unit may assume that an input holds for 20 ps after the clock at
# its port, less than the clock-to-output of the smallest flop at the fast
# corner (about 27 ps). The driving unit is held to the same 20 ps by a negative
# minimum output delay.
set hold_budget 20.0
set input_delay_min $hold_budget
set output_delay_min [expr {-$hold_budget}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Bound every port at both ends of its window
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
