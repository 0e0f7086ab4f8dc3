# CLOCK
set clock_period 10.417
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGET
# The MAC client, the AXI host port and the APB bus are clocked by clk and
# registered on their far side, so each side is given 30 % of the period and
# our own logic keeps the rest. Minimum delays of 0 take the far flops to have
# no hold margin of their own, so the router has to cover it. rst_n gets the
# same delays, though its paths are false (RESET below).
set port_budget [expr {0.3 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

set_input_delay -max $port_budget -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $port_budget -clock clk $data_outputs
set_output_delay -min 0 -clock clk $data_outputs

# PORT DRIVE AND LOAD
# Every partner is taken to drive our inputs from a medium buffer and to load
# each output with four such buffer inputs, the wire to it included. The load
# is the A pin capacitance of sg13g2_buf_4 at the slow corner, 3.46 fF, in the
# library's unit of pF.
set port_driver_cell sg13g2_buf_4
set port_load [expr {4 * 0.00346}]

set_driving_cell -lib_cell $port_driver_cell -pin X $data_inputs
set_load $port_load $data_outputs

# RESET
# rst_n is asynchronous and only reaches the reset synchronizer, whose
# assertion needs no timing, so paths from it are false.
set_false_path -from [get_ports rst_n]

# The synchronized reset drives every reset pin through one net until the
# reset tree is built during placement. Its recovery and removal are false
# until then, and the layout flow takes this exception back before clock tree
# synthesis, so the tree is timed from there on.
set_false_path -to [all_registers -async_pins]
