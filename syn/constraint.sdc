# Timing constraints, one clock at 600 MHz

# ASAP7 libraries count time in picoseconds.
set clock_port clk
set clock_period 1667
set input_delay_max [expr {$clock_period * 0.30}]
set input_delay_min [expr {$clock_period * 0.05}]
set output_delay_max [expr {$clock_period * 0.30}]
set output_delay_min [expr {$clock_period * 0.05}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Bound every port at both ends of its window
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
