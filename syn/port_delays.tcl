# Port delay budgets

# Build the budget table
# The table is made inside a proc, because the flow sources this file inside its own procs after clock tree
# synthesis, where top-level variables would be local to the caller.
proc bx_port_budget_table {} {
  # Budget levels in ps
  # The input maximum of a unit port and the output maximum of the port that drives it add up to the period less the
  # uncertainty (2,584 ps), so the layouts of two neighbouring units together bound every path between them. A boundary
  # through glue logic in bx_top adds up to 2,584 ps plus the glue's share. The registered split leaves 600 ps on the
  # flop's side because clock to output is up to 260 ps before placement (bx_ctrl frame_ctl_o).
  set bx_boundary 2584
  set bx_block_budget 780
  set bx_half_budget [expr {$bx_boundary / 2}]
  set bx_registered_budget 600
  set bx_open_budget [expr {$bx_boundary - $bx_registered_budget}]
  set bx_lane_glue_budget 100
  set bx_error_glue_budget 100

  # Lane handshake chain
  # bx_merge lane_ready_o, bx_reorder out_valid_o and bx_stats lane_room_o meet in the AND gates of bx_top, and the
  # ready passes combinationally through bx_reorder (out_ready_i to in_ready_o) into bx_calib.
  set bx_lane_driver_budget 1500
  set bx_lane_receiver_budget [expr {$bx_boundary + $bx_lane_glue_budget - $bx_lane_driver_budget}]
  set bx_lane_direct_budget [expr {$bx_boundary - $bx_lane_driver_budget}]
  set bx_reorder_ready_budget 800
  set bx_calib_ready_budget [expr {$bx_boundary - $bx_reorder_ready_budget}]

  # Budgets by unit
  # Each unit lists port name patterns, matched against the name without its bit index, and the maximum delay of the
  # first match, taken as input or output delay by the port's direction. Every other port gets the default.
  set bx_port_budgets [dict create]

  dict set bx_port_budgets bx_top default $bx_block_budget
  dict set bx_port_budgets bx_top ports {}

  dict set bx_port_budgets bx_link_rx default $bx_half_budget
  dict set bx_port_budgets bx_link_rx ports [list \
    rst_ni $bx_registered_budget \
    link_req_i $bx_block_budget \
    link_rsp_o $bx_block_budget \
    timebase_i $bx_block_budget \
    enable_i $bx_registered_budget \
    watchdog_limit_i $bx_registered_budget \
    horizon_i $bx_registered_budget]

  dict set bx_port_budgets bx_calib default $bx_half_budget
  dict set bx_port_budgets bx_calib ports [list \
    rst_ni $bx_registered_budget \
    timebase_i $bx_block_budget \
    watchdog_limit_i $bx_registered_budget \
    swap_time_i $bx_registered_budget \
    swap_era_i $bx_registered_budget \
    lane_floor_i $bx_registered_budget \
    lane_floor_era_i $bx_registered_budget \
    out_ready_i $bx_calib_ready_budget]

  dict set bx_port_budgets bx_reorder default $bx_half_budget
  dict set bx_port_budgets bx_reorder ports [list \
    rst_ni $bx_registered_budget \
    timebase_i $bx_block_budget \
    enable_i $bx_registered_budget \
    horizon_i $bx_registered_budget \
    lane_floor_o $bx_open_budget \
    lane_floor_era_o $bx_open_budget \
    out_valid_o $bx_lane_driver_budget \
    out_ready_i $bx_lane_receiver_budget \
    in_ready_o $bx_reorder_ready_budget]

  dict set bx_port_budgets bx_merge default $bx_half_budget
  dict set bx_port_budgets bx_merge ports [list \
    rst_ni $bx_registered_budget \
    lane_enable_i $bx_registered_budget \
    frame_ctl_i $bx_registered_budget \
    timebase_i $bx_block_budget \
    lane_valid_i $bx_lane_receiver_budget \
    lane_ready_o $bx_lane_driver_budget]

  dict set bx_port_budgets bx_coinc default $bx_half_budget
  dict set bx_port_budgets bx_coinc ports [list \
    rst_ni $bx_registered_budget \
    window_i $bx_registered_budget \
    policy_i $bx_registered_budget \
    sector_accept_i $bx_registered_budget]

  dict set bx_port_budgets bx_delay default $bx_half_budget
  dict set bx_port_budgets bx_delay ports [list \
    rst_ni $bx_registered_budget \
    window_i $bx_registered_budget \
    delay_i $bx_registered_budget \
    policy_i $bx_registered_budget \
    sector_accept_i $bx_registered_budget]

  dict set bx_port_budgets bx_lor default $bx_half_budget
  dict set bx_port_budgets bx_lor ports [list \
    rst_ni $bx_registered_budget \
    settings_i $bx_registered_budget \
    record_item_o $bx_open_budget]

  dict set bx_port_budgets bx_hist default $bx_half_budget
  dict set bx_port_budgets bx_hist ports [list \
    rst_ni $bx_registered_budget \
    axi_req_o $bx_block_budget \
    axi_rsp_i $bx_block_budget]

  dict set bx_port_budgets bx_stats default $bx_half_budget
  dict set bx_port_budgets bx_stats ports [list \
    rst_ni $bx_registered_budget \
    settings_i $bx_registered_budget \
    frame_ctl_i $bx_registered_budget \
    lane_valid_i $bx_lane_direct_budget \
    lane_ready_i $bx_lane_receiver_budget \
    lane_room_o $bx_lane_driver_budget \
    dump_beat_valid_o $bx_open_budget]

  dict set bx_port_budgets bx_lmode default $bx_half_budget
  dict set bx_port_budgets bx_lmode ports [list \
    rst_ni $bx_registered_budget \
    timebase_i $bx_block_budget \
    gate_i $bx_block_budget \
    axi_req_o $bx_block_budget \
    axi_rsp_i $bx_block_budget \
    settings_i $bx_registered_budget \
    frame_ctl_i $bx_registered_budget \
    in_item_i $bx_registered_budget \
    dump_beat_valid_i $bx_registered_budget]

  dict set bx_port_budgets bx_ctrl default $bx_half_budget
  dict set bx_port_budgets bx_ctrl ports [list \
    rst_ni $bx_registered_budget \
    lite_req_i $bx_block_budget \
    lite_rsp_o $bx_block_budget \
    irq_o $bx_block_budget \
    timebase_i $bx_block_budget \
    settings_o $bx_open_budget \
    frame_ctl_o $bx_open_budget \
    link_watchdog_i [expr {$bx_half_budget + $bx_error_glue_budget}] \
    link_error_i [expr {$bx_half_budget + $bx_error_glue_budget}]]

  return $bx_port_budgets
}

# Constrain every data port against the clock
# The fastest neighbour is a flop with no logic behind it, and the receiving flop needs 20 ps of hold, so the minimum
# delays are the same on every port. The options in args are passed on to each command. After clock tree synthesis
# they name a reference flop, so the neighbouring unit's flops are clocked as late as that flop at every corner.
proc bx_constrain_ports {args} {
  set bx_port_budgets [bx_port_budget_table]
  set design $::env(DESIGN_NAME)
  if {![dict exists $bx_port_budgets $design]} {
    error "port_delays: no budgets for $design"
  }
  set default [dict get $bx_port_budgets $design default]
  set rules [dict get $bx_port_budgets $design ports]
  set input_delay_min 20
  set output_delay_min -20

  # Group the ports by name without bit indices
  set family_ports {}
  set family_direction {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set family [regsub -all {\[[0-9]+\]} [get_full_name $port] {}]
    dict lappend family_ports $family $port
    dict set family_direction $family [get_property $port direction]
  }

  # Pick each family's budget
  set family_budget {}
  set matched {}
  set moved {}
  dict for {family ports} $family_ports {
    set budget $default
    foreach {pattern value} $rules {
      if {[string match $pattern $family]} {
        set budget $value
        dict set matched $pattern 1
        lappend moved [format "%s %s %d ps" $family [dict get $family_direction $family] $budget]
        break
      }
    }
    dict set family_budget $family $budget
  }
  foreach {pattern value} $rules {
    if {![dict exists $matched $pattern]} {
      error "port_delays: $pattern matches no port of $design"
    }
  }

  # Apply the budgets
  dict for {family ports} $family_ports {
    set budget [dict get $family_budget $family]
    if {[dict get $family_direction $family] eq "input"} {
      set_input_delay -max $budget -clock clk {*}$args $ports
      set_input_delay -min $input_delay_min -clock clk {*}$args $ports
    } else {
      set_output_delay -max $budget -clock clk {*}$args $ports
      set_output_delay -min $output_delay_min -clock clk {*}$args $ports
    }
  }

  # List the ports off the default
  puts "port_delays: $design, default $default ps, [llength $moved] of [dict size $family_ports] port names off the default"
  foreach line $moved {
    puts "port_delays: $design $line"
  }
}
