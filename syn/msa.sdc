# times in ps and loads in fF, the units of the ASAP7 libraries

set clock_period 1739
create_clock -name aclk -period $clock_period [get_ports aclk]
set_clock_uncertainty -setup 60 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]
set_clock_transition 20 [get_clocks aclk]

# port budgets
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $clock_period}] -clock aclk $data_inputs
set_input_delay -min 50 -clock aclk $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock aclk [all_outputs]
set_output_delay -min -20 -clock aclk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# The resets are asserted asynchronously and released through the reset synchronizers, and qreqn
# passes a two-stage synchronizer, so no timed path starts at these ports.
set_false_path -from [get_ports {aresetn presetn qreqn}]
