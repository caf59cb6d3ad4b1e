# Port timing after clock tree synthesis

source $::env(BX_SYN_DIR)/port_delays.tcl

# Time the clock as built
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

# Split the clock sinks into flops and macros
set flop_latencies {}
set macro_latencies {}
set macro_pins {}
foreach pin [all_registers -clock_pins] {
  set instance [sta::sta_to_db_inst [get_cells -of_objects $pin]]
  set latency [get_property $pin arrival_max_rise]
  if {[[$instance getMaster] isBlock]} {
    lappend macro_latencies $latency
    lappend macro_pins $pin
  } else {
    lappend flop_latencies [list $latency $pin]
  }
}
if {[llength $flop_latencies] == 0} {
  error "clock_latency: no flop clock pins"
}

# Report the insertion delay at the slow corner
set flop_latencies [lsort -real -index 0 $flop_latencies]
set median [lindex $flop_latencies [expr {[llength $flop_latencies] / 2}]]
puts [format "clock_latency: %d flops from %.0f to %.0f ps, median %.0f ps" [llength $flop_latencies] \
  [lindex $flop_latencies 0 0] [lindex $flop_latencies end 0] [lindex $median 0]]
if {[llength $macro_latencies] > 0} {
  set macro_latencies [lsort -real $macro_latencies]
  puts [format "clock_latency: %d macros from %.0f to %.0f ps" [llength $macro_latencies] \
    [lindex $macro_latencies 0] [lindex $macro_latencies end]]
}

# Time the ports from the median flop
# A neighbouring unit's port flops are ordinary sinks of the same tree, so the median flop stands for them. The mean
# is pulled by the few sinks near the root, and the extremes would charge the whole skew of this tree to every port.
# Macros are left out because the tree builder balances them apart from the flops, while paths between a macro and a
# port are still timed with the macro's own latency. A reference pin keeps its latency at each corner, where a fixed
# source latency would be right at one corner only.
set reference [lindex $median 1]
puts "clock_latency: ports timed from [get_full_name $reference]"
bx_constrain_ports -reference_pin $reference

# Widen the hold margin of the macro inputs
# The uncertainty is written to 4_cts.sdc, so the repair after global routing uses it too.
if {[llength $macro_pins] > 0} {
  set_clock_uncertainty -hold $::env(MACRO_HOLD_UNCERTAINTY) $macro_pins
}

# Repair setup and hold with the ports retimed
# The flow's own repair is skipped (SKIP_CTS_REPAIR_TIMING) because it would run before the ports are retimed.
repair_timing_helper
detailed_placement
check_placement -verbose
