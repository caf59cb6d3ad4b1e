# Table macro floorplan for bx_top

source $::env(BX_SYN_DIR)/top_floorplan.tcl

# Count the lanes by their first table macro
set lanes 0
foreach instance [[ord::get_db_block] getInsts] {
  if {[[$instance getMaster] isBlock] && [regexp {^g_lane\\?\[[0-9]+\\?\]\.u_calib/u_table/g_macro\.g_row\\?\[0\\?\]\.g_column\\?\[0\\?\]} [$instance getName]]} {
    incr lanes
  }
}
if {$lanes != 4} {
  error "top_macros: the floorplan has four lanes, the netlist $lanes"
}

# Place each lane's table as the bx_calib layout does
# The flow's macro placer then places the other macros around these, which it keeps fixed.
for {set lane 0} {$lane < $lanes} {incr lane} {
  lassign [bx_lane_origin $lane] x y
  puts "top_macros: lane $lane table at $x $y"
  bx_place_calib_table "g_lane\\\[$lane\\\].u_calib/u_table/g_macro" $x $y
}

# Place the small macros next to the lanes that use them
# The link receive buffers sit just above their lane, with the lane 1 pair beside lane 3. The
# merge FIFOs sit together right of lane 3, and the list-mode queues at the bottom right, within about 600 um of the
# time base pins, because the list-mode arm time is taken from timebase_i through 1 ns of logic.
set small {
  {^g_lane\[0\]\.u_link_rx/} 140 385
  {^g_lane\[1\]\.u_link_rx/} 280 385
  {^g_lane\[2\]\.u_link_rx/} 778 385
  {^g_lane\[3\]\.u_link_rx/} 460 757
  {^u_merge/} 650 385
  {^u_lmode/} 962 12
}
foreach {pattern x y} $small {
  puts "top_macros: [bx_place_macro_row $pattern $x $y] macros matching $pattern from $x $y"
}
