# Post-synthesis timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/timing_wc.txt
set path_limit 2000
set family_limit 5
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
  foreach pin $pins {
    set instance [$pin instance]
    if {$instance ne "NULL" && $instance ne ""} {
      lappend cells [get_full_name $instance]
    }
  }
  return [expr {max(0, [llength [lsort -unique $cells]] - 2)}]
}

# Count cells, flops and area
set cells [get_cells *]
set flops [all_registers -cells]
set macros [get_cells -filter "ref_name =~ fake*" *]
puts $report "design $::env(DESIGN_NAME) build $::env(BX_CFG)"
puts $report "cells [llength $cells] flops [llength $flops] macros [llength $macros]"
puts $report "area [sta::format_area [rsz::design_area] 0] um2"

# Summarize setup at the slow corner
# Take both totals before finding paths, because a later search frees the path ends that are held.
set worst [sta::worst_slack_cmd max]
set total [sta::total_negative_slack_cmd max]
set failing [find_timing_paths -path_delay max -corner WC -group_path_count $path_limit \
  -endpoint_path_count 1 -sort_by_slack -slack_max 0]
puts $report [format "worst setup slack at WC %.0f ps" [expr {$worst * 1e12}]]
puts $report [format "failing endpoints %d%s" [llength $failing] \
  [expr {[llength $failing] >= $path_limit ? " or more" : ""}]]
puts $report [format "total negative slack %.0f ps" [expr {$total * 1e12}]]

# Group failing endpoints by start and end register, or show the worst ones when none fail
set paths $failing
set title "worst failing paths by start and end register"
if {[llength $failing] == 0} {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 500 -endpoint_path_count 1 -sort_by_slack]
  set title "worst paths by start and end register (none fails)"
}
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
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
close $report

# Detail the worst path of each group
set detail_file $::env(REPORTS_DIR)/timing_wc_paths.txt
set detail [open $detail_file w]
close $detail
foreach key [lrange $order 0 [expr {$family_limit - 1}]] {
  lassign [split [string map {" -> " "\x01"} $example($key)] "\x01"] start end
  if {[llength [get_pins -quiet $end]] > 0} {
    set to [get_pins $end]
  } else {
    set to [get_ports $end]
  }
  report_checks -path_delay max -corner WC -to $to -fields {fanout} -digits 0 >> $detail_file
}


puts [exec cat $report_file]
