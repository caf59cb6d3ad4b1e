# Layout sign-off report

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(BX_SYN_DIR)/cell_count.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [get_clocks clk]

# Time the macros with the clock uncertainty of the constraints
# The wider hold uncertainty on the macro clock pins is a repair target only.
foreach pin [all_registers -clock_pins] {
  set instance [sta::sta_to_db_inst [get_cells -of_objects $pin]]
  if {[[$instance getMaster] isBlock]} {
    unset_clock_uncertainty -hold $pin
  }
}

# Use the extracted parasitics of the final layout
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "layout_report: no $spef"
}
read_spef $spef

set report_file $::env(REPORTS_DIR)/layout.txt
set report [open $report_file w]
puts $report "design $::env(DESIGN_NAME) build $::env(BX_CFG)"

# Count cells and macros
lassign [bx_cell_count] cells macros
puts $report [format "cells %d macros %d" $cells $macros]
puts $report [format "area %.0f um2" [expr {[rsz::design_area] * 1e12}]]

# Count signal nets that have pins but no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

# Report the worst setup and hold slack at each corner
foreach name $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set paths [find_timing_paths -path_delay $min_max -corner $name -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "layout_report: no $check path at $name"
    }
    set slack [[lindex $paths 0] slack]
    puts $report [format "%s slack at %s %.0f ps" $check $name [expr {$slack * 1e12}]]
    report_checks -path_delay $min_max -corner $name -fields {fanout} -digits 0 \
      >> $::env(REPORTS_DIR)/layout_paths.txt
  }
}
close $report

puts [exec cat $report_file]
