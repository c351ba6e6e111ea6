# times in ps and loads in fF, the units of the ASAP7 libraries

# clock
set clk_period 1739
create_clock -name aclk -period $clk_period [get_ports aclk]
set_clock_uncertainty -setup 60 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]
set_clock_transition 20 [get_clocks aclk]

# clock tree insertion delay
# The registers on the far side of every port hang on the same balanced tree as the block's own, so
# the ports are timed against a virtual copy of aclk that arrives with the block's insertion delay.
# The figure is the insertion delay of the layout of the front top at the WC corner. Until the tree
# is built, aclk itself carries the same figure as its ideal latency, so every port path is timed as
# before; the layout replaces it by the propagated latency.
set tree_latency 480
set_clock_latency $tree_latency [get_clocks aclk]
create_clock -name aclk_ports -period $clk_period
set_clock_latency -source $tree_latency [get_clocks aclk_ports]
set_clock_uncertainty -setup 60 [get_clocks aclk_ports]
set_clock_uncertainty -hold 20 [get_clocks aclk_ports]

# port budgets
set port_share 0.30
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set_input_delay -max [expr {$port_share * $clk_period}] -clock aclk_ports $data_inputs
set_input_delay -min 50 -clock aclk_ports $data_inputs
set_output_delay -max [expr {$port_share * $clk_period}] -clock aclk_ports $data_outputs
set_output_delay -min -20 -clock aclk_ports $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# qactive budget
# qactive is combinational from s_axis_tvalid and PSEL (apb_req_i bit 38), because a registered
# term could not wake a stopped clock. That path crosses the block within one clock, so it gets what
# the two port budgets leave: 40% of the period (696 ps) between the input and output pins. Its
# early side is met by the 50 ps early input against the 20 ps hold of the receiver.

# asynchronous inputs
# The resets are asserted asynchronously and released through the reset synchronizers, and qreqn
# passes a two-stage synchronizer, so no timed path starts at these ports. Their port delays stay
# so that every port has a minimum and a maximum.
set_false_path -from [get_ports {aresetn presetn qreqn}]

# resets before placement
# The synchronized resets reach every clear and set pin through one unbuffered net until the
# layout buffers them, so recovery and removal are left out until then. The layout takes this
# exception back ahead of clock tree synthesis.
set_false_path -to [all_registers -async_pins]
