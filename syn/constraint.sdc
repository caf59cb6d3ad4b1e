# Borax-CP timing constraints

set clk_period 2604
set clk_port_name clk_i
set reset_port_name rst_ni

# Create the clock
create_clock -name clk -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 20 [get_clocks clk]

# Constrain the ports
# The clock is ideal until clock tree synthesis, which leaves the port paths with no insertion delay on either side.
# The hook after clock tree synthesis (clock_latency.tcl) gives the same budgets again, timed from a flop of the
# unit's own tree.
source $::env(BX_SYN_DIR)/port_delays.tcl
bx_constrain_ports
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [lsearch -all -inline -not -exact $data_inputs [get_ports $reset_port_name]]
set_load 4 [all_outputs]

# Leave out recovery and removal until placement buffers the reset net
# The reset net has one unbuffered driver until repair_design runs, so its checks are added back before clock tree
# synthesis (reset_timing.tcl).
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
