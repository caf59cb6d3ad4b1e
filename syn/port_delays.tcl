# Port delay budgets

# Constrain every data port against the clock
# A unit's ports face other units on the same clock, so each side of a port gets 30 percent of the period. The
# fastest neighbour is a flop with no logic behind it, and the receiving flop needs 20 ps of hold. The options in
# args are passed on to each command. After clock tree synthesis they name a reference flop, so the neighbouring
# unit's flops are clocked as late as that flop at every corner.
proc bx_constrain_ports {args} {
  set input_delay_max 780
  set output_delay_max 780
  set input_delay_min 20
  set output_delay_min -20

  set data_inputs [all_inputs -no_clocks]
  set_input_delay -max $input_delay_max -clock clk {*}$args $data_inputs
  set_input_delay -min $input_delay_min -clock clk {*}$args $data_inputs
  set_output_delay -max $output_delay_max -clock clk {*}$args [all_outputs]
  set_output_delay -min $output_delay_min -clock clk {*}$args [all_outputs]
}
