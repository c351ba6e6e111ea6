# times in ps and loads in fF, the units of the ASAP7 libraries

# clock
set clk_period 1739
create_clock -name aclk -period $clk_period [get_ports aclk]
set_clock_uncertainty -setup 60 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]
set_clock_transition 20 [get_clocks aclk]

# port reference
# The registers on the far side of every port hang on the same balanced tree as the block's own, so
# every port delay counts from the arrival of aclk at one register of the block, not from the clock
# port. Once the tree is built, that arrival is the propagated insertion delay of the layout at each
# corner (440 ps WC and 250 ps BC in the front top), so no latency figure is written here. The
# register is the sampling stage of the APB reset synchronizer, which runs on the free-running clock
# and keeps its name in both tops from synthesis to the routed netlist. Before the tree is built the
# clock is ideal, and the ports are timed from the clock edge as in synthesis.
set port_reference [get_pins -hierarchical {u_apb_reset.sample*/CLK}]
if {[llength $port_reference] != 1} {
  error "port reference: expected one clock pin, found [llength $port_reference]"
}

# port budgets
set port_share 0.30
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set port_budget [expr {$port_share * $clk_period}]
set_input_delay -max $port_budget -clock aclk -reference_pin $port_reference $data_inputs
set_input_delay -min 50 -clock aclk -reference_pin $port_reference $data_inputs
set_output_delay -max $port_budget -clock aclk -reference_pin $port_reference $data_outputs
set_output_delay -min -20 -clock aclk -reference_pin $port_reference $data_outputs

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# qactive budget
# qactive is combinational from s_axis_tvalid and PSEL (apb_req_i bit 38), because a registered
# term could not wake a stopped clock. That path crosses the block within one clock, so it gets what
# the two port budgets leave: 40% of the period (696 ps) between the input and output pins. Its
# early side is met by the 50 ps early input against the 20 ps hold of the receiver.

# asynchronous inputs
# Each reset pin passes a synchronizer on both its edges, so its assertion reaches the registers
# three clock edges after the pin falls and its release two edges after the pin rises. qreqn passes
# a two-stage synchronizer. No timed path therefore starts at these ports. Their port delays stay
# so that every port has a minimum and a maximum.
set_false_path -from [get_ports {aresetn presetn qreqn}]

# resets before placement
# The synchronized resets reach every clear and set pin through one unbuffered net until the
# layout buffers them, so recovery and removal are left out until then. The layout takes this
# exception back ahead of clock tree synthesis.
set_false_path -to [all_registers -async_pins]
