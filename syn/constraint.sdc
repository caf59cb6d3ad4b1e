# Borax-CP timing constraints

set clk_period 2604
set clk_port_name clk_i
set reset_port_name rst_ni

# Port budgets in picoseconds
# A unit's ports face other units on the same clock, so each side of a port gets 30 percent of the period.
set input_delay_max 780
set output_delay_max 780
# The fastest neighbour is a flop with no logic behind it, and the receiving flop needs 20 ps of hold.
set input_delay_min 20
set output_delay_min -20

# Expected clock insertion delay of the flops on both sides of a port
# The neighbouring unit's flops are clocked as late as this unit's, so the port delays are given on a virtual clock
# with that latency. Before clock tree synthesis the real clock is given the same ideal latency, which leaves the
# synthesis and placement numbers unchanged.
set clock_insertion [expr {[info exists ::env(BX_CLOCK_INSERTION)] ? $::env(BX_CLOCK_INSERTION) : 0}]

# Create the clocks
create_clock -name clk -period $clk_period [get_ports $clk_port_name]
create_clock -name clk_ports -period $clk_period
set_clock_latency $clock_insertion [get_clocks clk]
set_clock_latency -source $clock_insertion [get_clocks clk_ports]
set_clock_uncertainty 20 [get_clocks {clk clk_ports}]

# Constrain the inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [lsearch -all -inline -not -exact $data_inputs [get_ports $reset_port_name]]

# Constrain the outputs
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]
set_load 4 [all_outputs]

# Leave out recovery and removal until placement buffers the reset net
# The reset net has one unbuffered driver until repair_design runs, so its checks are added back before clock tree
# synthesis (reset_timing.tcl).
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
