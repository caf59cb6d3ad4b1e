# Post-synthesis timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/timing_wc.txt
set detail_file $::env(REPORTS_DIR)/timing_wc_paths.txt
set ports_file $::env(REPORTS_DIR)/timing_wc_ports.txt
set path_limit 2000
set family_limit 5
set net_limit 5
set buffer_above 64
set buffer_fanout 16
set buffer_cell BUFx4f_ASAP7_75t_R
set port_bit_limit 8192
set report [open $report_file w]

# Strip the bit index and the Yosys cell suffix from a flop or port name
proc family_name {name} {
  regsub {\$_[A-Z0-9_]+_(/[A-Za-z0-9]+)?$} $name {} name
  regsub {/[A-Za-z0-9]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# Count the cells between the start point and the end point
proc logic_depth {pins} {
  set cells {}
  set ends 0
  foreach pin $pins {
    set instance [$pin instance]
    if {$instance ne "NULL" && $instance ne ""} {
      lappend cells [get_full_name $instance]
      if {$pin eq [lindex $pins 0] || $pin eq [lindex $pins end]} {
        incr ends
      }
    }
  }
  return [expr {max(0, [llength [lsort -unique $cells]] - $ends)}]
}

proc ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# Summarize setup at the slow corner
# Take the totals before any path search, because a later search frees the path ends that are held.
proc setup_summary {report when} {
  puts $report "worst setup slack at WC $when [ps [sta::worst_slack_cmd max]] ps"
  puts $report "failing endpoints $when [sta::endpoint_violation_count max]"
  puts $report "total negative slack $when [ps [sta::total_negative_slack_cmd max]] ps"
}

# Count cells, flops and area as synthesized
# Leave the RAM macros out of the flop count, because all_registers returns them too.
set cells [get_cells *]
set macros [get_cells -filter "ref_name =~ fake*" *]
set flops 0
foreach cell [all_registers -cells] {
  if {![string match fake* [get_property $cell ref_name]]} {
    incr flops
  }
}
puts $report "design $::env(DESIGN_NAME) build $::env(BX_CFG)"
puts $report "cells [llength $cells] flops $flops macros [llength $macros]"
puts $report "area [sta::format_area [rsz::design_area] 0] um2"
unset cells flops macros

# Find the nets with the most sinks
# Constant nets are left out, because the floorplan splits their tie cells.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set fanouts {}
foreach net [[ord::get_db_block] getNets] {
  set sinks [expr {[$net getITermCount] + [$net getBTermCount] - 1}]
  if {$sinks <= $buffer_above || [lsearch -exact $clock_sources [$net getName]] >= 0} {
    continue
  }
  set driver ""
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver [[[$iterm getInst] getMaster] getName]
    }
  }
  if {![string match TIE* $driver]} {
    lappend fanouts [list $sinks [$net getName]]
  }
}
set fanouts [lsort -integer -decreasing -index 0 $fanouts]
puts $report "\nlargest fanout nets as synthesized"
puts $report [format "%-8s %s" sinks net]
foreach entry [lrange $fanouts 0 [expr {$net_limit - 1}]] {
  puts $report [format "%-8d %s" {*}$entry]
}
if {[llength $fanouts] == 0} {
  puts $report "none above $buffer_above sinks"
}

puts "timing_report: timing the netlist as synthesized"
puts $report "\nsetup as synthesized"
setup_summary $report "as synthesized"

# Buffer the high-fanout nets before timing
# Synthesis leaves every net on one driver, and each reset copy of bx_top still reaches up to a few thousand pins.
# Placement's repair_design buffers such nets, but on an unplaced netlist it only resizes, so each net above the
# limit gets a tree of buffers here. Wires carry no parasitics before placement, and the tree delay is a lower bound.
set instances_before [sta::network_leaf_instance_count]
set area_before [rsz::design_area]
set start [clock seconds]
set buffer_count 0
foreach entry $fanouts {
  set net [sta::find_net [lindex $entry 1]]
  set loads [get_pins -of_objects $net -filter "direction == input"]
  while {[llength $loads] > $buffer_fanout} {
    for {set first 0} {$first < [llength $loads]} {incr first $buffer_fanout} {
      # Name every buffer, because insert_buffer crashes when it has to make up a name.
      incr buffer_count
      insert_buffer -buffer_cell $buffer_cell -net $net \
        -load_pins [lrange $loads $first [expr {$first + $buffer_fanout - 1}]] \
        -buffer_name fanout_buffer_$buffer_count -net_name fanout_net_$buffer_count
    }
    set loads [get_pins -of_objects $net -filter "direction == input"]
  }
}
set tree_seconds [expr {[clock seconds] - $start}]
puts "timing_report: $buffer_count buffers in [llength $fanouts] trees in $tree_seconds s"

# Size the drivers against slew and load limits
set start [clock seconds]
set_dont_use $::env(DONT_USE_CELLS)
repair_design
set repair_seconds [expr {[clock seconds] - $start}]
puts "timing_report: repair_design took $repair_seconds s"

puts $report "\nbuffering before timing"
puts $report "nets above $buffer_above sinks buffered into trees of $buffer_cell with $buffer_fanout loads each\
($tree_seconds s), then repair_design without placement ($repair_seconds s), with no wire parasitics"
puts $report [format "%d nets buffered, cells added %d, area added %s um2" [llength $fanouts] \
  [expr {[sta::network_leaf_instance_count] - $instances_before}] \
  [sta::format_area [expr {[rsz::design_area] - $area_before}] 0]]
puts $report [format "max slew violations %d, max capacitance violations %d" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count]]
unset fanouts

puts "timing_report: timing the buffered netlist"
puts $report "\nsetup after buffering"
setup_summary $report "after buffering"

# Group failing endpoints by start and end register, or show the worst ones when none fail
set failing [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0]
set paths $failing
set title "worst failing paths after buffering by start and end register"
if {[llength $failing] == 0} {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 500 -endpoint_path_count 1 -sort_by_slack]
  set title "worst paths after buffering by start and end register (none fails)"
}
set order {}
foreach path_end $paths {
  set pins [lreverse [[$path_end path] pins]]
  if {[llength $pins] > 2 && [lsearch -exact $clock_sources [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }
  set start [get_full_name [lindex $pins 0]]
  set end [get_full_name [lindex $pins end]]
  set key "[family_name $start] -> [family_name $end]"
  if {![info exists count($key)]} {
    lappend order $key
    set count($key) 0
    set slack($key) [$path_end slack]
    set depth($key) [logic_depth $pins]
    set example($key) "$start -> $end"
  }
  incr count($key)
}
puts $report "\n$title"
puts $report [format "%-8s %-6s %-9s %s" slack_ps depth endpoints path]
foreach key [lrange $order 0 [expr {$family_limit - 1}]] {
  puts $report [format "%-8.0f %-6d %-9d %s" [expr {$slack($key) * 1e12}] $depth($key) $count($key) $key]
  puts $report [format "%-8s %-6s %-9s e.g. %s" "" "" "" $example($key)]
}
if {[llength $failing] > 0 && [llength $order] > $family_limit} {
  puts $report "[expr {[llength $order] - $family_limit}] more register pairs fail"
}
if {[llength $failing] >= $path_limit} {
  puts $report "pairs are counted over the worst $path_limit failing endpoints only"
}
unset failing paths

# Detail the worst path of each group
close [open $detail_file w]
foreach key [lrange $order 0 [expr {$family_limit - 1}]] {
  lassign [split [string map {" -> " "\x01"} $example($key)] "\x01"] start end
  if {[llength [get_pins -quiet $end]] > 0} {
    set to [get_pins $end]
  } else {
    set to [get_ports $end]
  }
  report_checks -path_delay max -corner WC -to $to -fields {fanout} -digits 0 >> $detail_file
}

# Gather the ports by name without bit indices
# Every search from the ports seeds every input, which takes more than half an hour past about ten thousand input bits
# (bx_stats and bx_ctrl with their counter buses). Such designs are reported as not timed at the ports.
set input_bits [llength [all_inputs -no_clocks]]
set time_ports [expr {$input_bits <= $port_bit_limit}]
if {$time_ports} {
  puts "timing_report: timing the port paths"
  foreach port [all_inputs -no_clocks] {
    lappend input_ports([family_name [get_full_name $port]]) $port
  }
}
set outputs [all_outputs]
set output_count [llength $outputs]
set period [sta::time_ui_sta [get_property [get_clocks clk] period]]

# Time every input family to the output ports
# A path from an input port is measured from the port, so the neighbour's delay given by the port constraint is left
# out.
foreach input [lsort [array names input_ports]] {
  foreach path_end [find_timing_paths -path_delay max -corner WC -from $input_ports($input) -to $outputs \
                      -group_path_count $output_count -endpoint_path_count 1] {
    set path [$path_end path]
    set delay [expr {[$path arrival] - [[$path start_path] arrival]}]
    set key "$input -> [family_name [get_full_name [$path pin]]]"
    if {![info exists through_delay($key)] || $delay > $through_delay($key)} {
      set through_delay($key) $delay
      set through_depth($key) [logic_depth [$path pins]]
    }
  }
}

# Time every input family to the registers
# The outputs are cut for this search only. The register end counts its setup time and the clock uncertainty as used.
set_false_path -to $outputs
set to_registers {}
foreach input [lsort [array names input_ports]] {
  set worst {}
  foreach path_end [find_timing_paths -path_delay max -corner WC -from $input_ports($input) \
                      -group_path_count 1 -endpoint_path_count 1] {
    set path [$path_end path]
    set used [expr {[$path arrival] - [[$path start_path] arrival] + $period + [$path_end target_clk_delay] \
                      - [$path_end data_required_time]}]
    if {$worst eq "" || $used > [lindex $worst 0]} {
      set worst [list $used $input [get_full_name [$path pin]]]
    }
  }
  if {$worst ne ""} {
    lappend to_registers $worst
  }
}
unset_path_exceptions -to $outputs

# Time the registers to every output family
if {$time_ports} {
  set_false_path -from [all_inputs -no_clocks]
  foreach path_end [find_timing_paths -path_delay max -corner WC -to $outputs \
                      -group_path_count $output_count -endpoint_path_count 1] {
    set path [$path_end path]
    set output [family_name [get_full_name [$path pin]]]
    set delay [expr {[$path arrival] - [$path_end target_clk_delay]}]
    if {![info exists from_delay($output)] || $delay > $from_delay($output)} {
      set from_delay($output) $delay
      set from_start($output) [get_full_name [[$path start_path] pin]]
    }
  }
  unset_path_exceptions -from [all_inputs -no_clocks]
}

# Write the port report
set ports [open $ports_file w]
if {!$time_ports} {
  puts $ports "ports not timed, $input_bits input bits exceed the limit of $port_bit_limit\n"
}
puts $ports "combinational paths from input ports to output ports, from the input pin"
puts $ports [format "%-8s %-6s %s" delay_ps depth path]
set through {}
foreach key [array names through_delay] {
  lappend through [list $through_delay($key) $key]
}
foreach entry [lsort -real -decreasing -index 0 $through] {
  lassign $entry delay key
  puts $ports [format "%-8s %-6d %s" [ps $delay] $through_depth($key) $key]
}
puts $ports "\ninput ports to registers, with setup and uncertainty"
puts $ports [format "%-8s %s" used_ps path]
foreach entry [lsort -real -decreasing -index 0 $to_registers] {
  lassign $entry used input end
  puts $ports [format "%-8s %s -> %s" [ps $used] $input $end]
}
puts $ports "\nregisters to output ports, from the clock pin"
puts $ports [format "%-8s %s" delay_ps path]
set from {}
foreach output [array names from_delay] {
  lappend from [list $from_delay($output) $output]
}
foreach entry [lsort -real -decreasing -index 0 $from] {
  lassign $entry delay output
  puts $ports [format "%-8s %s -> %s" [ps $delay] $from_start($output) $output]
}
close $ports

puts $report "\ncombinational paths from input ports to output ports"
if {!$time_ports} {
  puts $report "not timed, $input_bits input bits exceed the limit of $port_bit_limit"
} elseif {[llength $through] == 0} {
  puts $report "none"
} else {
  lassign [lindex [lsort -real -decreasing -index 0 $through] 0] delay key
  puts $report "[llength $through] port pairs, longest [ps $delay] ps $key"
}
puts $report "port paths in [file tail $ports_file]"
close $report

puts [exec cat $report_file]
