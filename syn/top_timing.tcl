# Timing between units after placement

source $::env(SCRIPTS_DIR)/load.tcl
source $::env(BX_SYN_DIR)/cell_count.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc

# Add the reset checks back, repair_design has buffered the reset nets
source $::env(BX_SYN_DIR)/reset_timing.tcl
estimate_parasitics -placement

set report_file $::env(REPORTS_DIR)/top_timing.txt
set detail_file $::env(REPORTS_DIR)/top_timing_paths.txt
set top $::env(DESIGN_NAME)
set path_limit 200000
set checks {setup max WC hold min WC hold min BC}

# Cells of bx_top itself, the engine fork and the reset synchronizers are glue, timed by no unit layout
set glue_units [list $top u_engine_fork u_reset_sync]

proc ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

# Name the unit of a cell
# Synthesis keeps each unit as a module, so its cells are named under the unit instance, and the cells of a module
# that synthesis flattened start with the instance name and a dot. Placement buffers get plain names at the top and
# belong to no unit.
proc unit_of_cell {name} {
  if {[regexp {^(input|output|place|rebuffer|split|clone|wire|max_length|max_cap|load_slew|gain)[0-9]+$} $name]} {
    return ""
  }
  regsub {/.*$} [string map {\\ {}} $name] {} name
  if {[regexp {^((g_[A-Za-z0-9_]+\[[0-9]+\]\.)*u_[A-Za-z0-9_]+)} $name -> unit]} {
    return $unit
  }
  return $::env(DESIGN_NAME)
}

proc unit_of_pin {name} {
  set slash [string last / $name]
  if {$slash < 0} {
    return port
  }
  return [unit_of_cell [string range $name 0 [expr {$slash - 1}]]]
}

# Name the hierarchical instance of a pin's cell
# A kept module ends at the last slash, and a module that synthesis flattened leaves its path in the cell name, up to
# the last dot.
proc instance_of_pin {name} {
  set slash [string last / $name]
  if {$slash < 0} {
    return port
  }
  set cell [string map {\\ {}} [string range $name 0 [expr {$slash - 1}]]]
  set slash [string last / $cell]
  set parent [expr {$slash < 0 ? "" : [string range $cell 0 [expr {$slash - 1}]]}]
  set leaf [string range $cell [expr {$slash + 1}] end]
  if {[regexp {^(.*)\.[^.]*$} $leaf -> prefix]} {
    set parent [expr {$parent eq "" ? $prefix : "$parent/$prefix"}]
  }
  if {$parent eq ""} {
    return $::env(DESIGN_NAME)
  }
  return $parent
}

# Split the delay of one path between the units it crosses
# A net or placement buffer between two units counts as the wire between them. The check at the end (setup, hold,
# recovery, removal or the output delay) is given on its own.
proc path_shares {path_end} {
  sta::redirect_string_begin
  sta::report_path_ends [list $path_end]
  set text [sta::redirect_string_end]
  set owners {}
  set delays {}
  set cells {}
  set margin ""
  set input_delay ""
  set cell_delay 0.0
  set wire_delay 0.0
  foreach line [split $text "\n"] {
    if {[regexp {data arrival time} $line]} {
      set arrived 1
    }
    if {[info exists arrived]} {
      if {[regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+library (\w+) time} $line -> delay check]} {
        set margin [list $check [expr {$check in {setup recovery} ? -$delay : $delay}]]
      } elseif {[regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+output external delay} $line -> delay]} {
        set margin [list "output delay" [expr {abs($delay)}]]
      }
      continue
    }
    if {[regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+[\^v]\s+input external delay} $line -> delay]} {
      set input_delay [format "input delay %.0f" $delay]
    }
    if {[regexp {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+[\^v]\s+(\S+)\s+\(} $line -> delay pin]} {
      set slash [string last / $pin]
      set cell [expr {$slash < 0 ? $pin : [string range $pin 0 [expr {$slash - 1}]]}]
      if {[llength $cells] > 0 && [lindex $cells end] eq $cell} {
        set cell_delay [expr {$cell_delay + $delay}]
      } else {
        set wire_delay [expr {$wire_delay + $delay}]
      }
      lappend cells $cell
      lappend owners [unit_of_pin $pin]
      lappend delays $delay
    }
  }
  if {[llength $delays] == 0} {
    error "top_timing: no path points parsed from\n$text"
  }

  # Label each step with its unit, or leave it open
  set labels {}
  for {set index 0} {$index < [llength $delays]} {incr index} {
    set owner [lindex $owners $index]
    set label ?
    if {$index == 0} {
      set label $owner
    } elseif {$owner ne "" && [lindex $cells $index] eq [lindex $cells [expr {$index - 1}]]} {
      set label $owner
    } elseif {$owner ne "" && $owner eq [lindex $owners [expr {$index - 1}]]} {
      set label $owner
    }
    lappend labels $label
  }

  # Give open steps to the unit on both sides, or to the wire between units
  set shares {}
  for {set index 0} {$index < [llength $delays]} {incr index} {
    set label [lindex $labels $index]
    if {$label eq "?"} {
      set before ""
      for {set back [expr {$index - 1}]} {$back >= 0 && $before eq ""} {incr back -1} {
        set before [lindex $owners $back]
      }
      set after ""
      for {set ahead $index} {$ahead < [llength $owners] && $after eq ""} {incr ahead} {
        set after [lindex $owners $ahead]
      }
      if {$before eq $after || $after eq ""} {
        set label $before
      } elseif {$before eq ""} {
        set label $after
      } else {
        set label between
      }
    }
    if {![dict exists $shares $label]} {
      dict set shares $label 0.0
    }
    dict set shares $label [expr {[dict get $shares $label] + [lindex $delays $index]}]
  }
  set parts {}
  if {$input_delay ne ""} {
    lappend parts $input_delay
  }
  dict for {label delay} $shares {
    lappend parts [format "%s %.0f" $label $delay]
  }
  if {$margin ne ""} {
    lappend parts [format "%s %.0f" {*}$margin]
  }
  set split [format "cells %.0f, wire %.0f" $cell_delay $wire_delay]
  return [list [join $parts ", "] $text $split]
}

# Set the report format for the path shares
sta::set_report_path_format full
sta::set_report_path_fields 1 0 0 0 0 0 0 0
sta::set_report_path_digits 1

set report [open $report_file w]
close [open $detail_file w]
puts $report "design $top build $::env(BX_CFG)"

# Count cells and macros
lassign [bx_cell_count] cell_count macro_count
puts $report "cells $cell_count macros $macro_count"
puts $report "clock ideal, no clock tree, placement parasitics"
puts $report "hold not repaired yet, the flow repairs it after clock tree synthesis"
puts $report "asynchronous reset and set pins timed [llength [all_registers -async_pins]]"

# Report the worst slack at each corner
puts "top_timing: worst slack and failing endpoints"
foreach {check min_max corner} {setup max WC setup max BC hold min WC hold min BC} {
  set paths [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    error "top_timing: no $check path at $corner"
  }
  puts $report "$check slack at $corner [ps [[lindex $paths 0] slack]] ps"
}
foreach {check min_max corner} $checks {
  set failing [llength [find_timing_paths -path_delay $min_max -corner $corner -slack_max 0 \
                          -group_path_count $path_limit -endpoint_path_count 1]]
  if {$failing >= $path_limit} {
    error "top_timing: $check at $corner fails at $path_limit endpoints or more"
  }
  puts $report "failing endpoints $check at $corner $failing"
}

# Sort the registers, macros and ports by unit
foreach cell [all_registers -cells] {
  set unit [unit_of_cell [get_full_name $cell]]
  lappend cells_of($unit) $cell
}
set units {}
set glue {}
foreach unit [lsort [array names cells_of]] {
  if {$unit in $glue_units} {
    lappend glue $unit
  } else {
    lappend units $unit
  }
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set glue_pins {}
foreach cell [get_cells *] {
  if {[unit_of_cell [get_full_name $cell]] in $glue_units} {
    lappend glue_pins {*}[get_pins -of_objects $cell -filter "direction == output"]
  }
}
if {![info exists cells_of($top)]} {
  lappend glue $top
}
puts $report "units [llength $units] glue [llength $glue] ports [expr {[llength $inputs] + [llength $outputs]}]"
puts "top_timing: units $units, glue $glue with [llength $glue_pins] cell outputs"

# Keep the worst path of each pair of units
# Each search starts from the cells of one unit and ends outside it, and a glue start ends anywhere. A last search
# finds the paths that leave a unit through glue and come back to it.
proc take_paths {path_ends check corner detail} {
  upvar pair_slack pair_slack pair_count pair_count pair_failing pair_failing pair_shares pair_shares \
    pair_split pair_split pair_example pair_example failing_ends failing_ends clock_ports clock_ports
  set worse {}
  foreach path_end $path_ends {
    set path [$path_end path]
    set end [get_full_name [$path_end pin]]
    set start [get_full_name [[$path start_path] pin]]
    if {$start in $clock_ports} {
      set start [get_full_name [lindex [$path pins] end-1]]
    }
    set key [list [unit_of_pin $start] [unit_of_pin $end]]
    set slack [$path_end slack]
    if {![info exists pair_count($key)]} {
      set pair_count($key) 0
      set pair_failing($key) 0
    }
    incr pair_count($key)
    if {$slack < 0} {
      incr pair_failing($key)
      set failing_ends($end) 1
    }
    if {![info exists pair_slack($key)] || $slack < $pair_slack($key)} {
      set pair_slack($key) $slack
      set pair_example($key) "$start -> $end"
      dict set worse $key $path_end
    }
  }
  dict for {key path_end} $worse {
    lassign [path_shares $path_end] pair_shares($key) text pair_split($key)
    puts $detail "$check at $corner, [join $key { -> }]\n$text"
  }
}

set detail [open $detail_file a]
foreach {check min_max corner} $checks {
  array unset pair_slack
  array unset pair_count
  array unset pair_failing
  array unset pair_shares
  array unset pair_split
  array unset pair_example
  array unset failing_ends
  set start_time [clock seconds]
  foreach start [concat port $units $glue] {
    if {$start eq "port"} {
      set from $inputs
    } elseif {[info exists cells_of($start)]} {
      set from $cells_of($start)
    } else {
      continue
    }
    if {$start in $glue || $start eq "port"} {
      set paths [find_timing_paths -path_delay $min_max -corner $corner -from $from \
                   -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    } else {
      set to $outputs
      foreach unit [array names cells_of] {
        if {$unit ne $start} {
          lappend to {*}$cells_of($unit)
        }
      }
      set paths [find_timing_paths -path_delay $min_max -corner $corner -from $from -to $to \
                   -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    }
    if {[llength $paths] >= $path_limit} {
      error "top_timing: $path_limit or more $check paths from $start at $corner"
    }
    puts "top_timing: $check at $corner from $start, [llength $paths] endpoints"
    take_paths $paths $check $corner $detail
  }
  if {[llength $glue_pins] > 0} {
    set paths [find_timing_paths -path_delay $min_max -corner $corner -through $glue_pins \
                 -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]
    take_paths $paths $check $corner $detail
  }
  puts "top_timing: $check at $corner, [array size pair_slack] pairs of units in\
[expr {[clock seconds] - $start_time}] s"

  # List the pairs from the worst slack up
  set order {}
  foreach key [array names pair_slack] {
    lappend order [list $pair_slack($key) $key]
  }
  puts $report "\n$check at $corner between units"
  puts $report [format "%-8s %-9s %-7s %s" slack_ps endpoints failing "start -> end, then the delay in each unit in ps"]
  foreach entry [lsort -real -index 0 $order] {
    set key [lindex $entry 1]
    puts $report [format "%-8s %-9d %-7d %s" [ps $pair_slack($key)] $pair_count($key) $pair_failing($key) \
      [join $key " -> "]]
    puts $report [format "%-26s %s" "" $pair_shares($key)]
    puts $report [format "%-26s %s" "" $pair_split($key)]
    puts $report [format "%-26s e.g. %s" "" $pair_example($key)]
  }
  if {[llength $order] == 0} {
    puts $report "no path between units"
  }
  puts $report "failing endpoints between units $check at $corner [array size failing_ends]"

  # Group the failing endpoints whose worst path stays in one unit by the instances at both ends
  # An endpoint can fail both here and between units, and the worst slack of the design can lie on such a path.
  array unset inside_slack
  array unset inside_count
  array unset inside_path
  array unset inside_example
  set failing [find_timing_paths -path_delay $min_max -corner $corner -slack_max 0 -group_path_count $path_limit \
                 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $failing {
    set end [get_full_name [$path_end pin]]
    set path [$path_end path]
    set start [get_full_name [[$path start_path] pin]]
    if {$start in $clock_ports} {
      set start [get_full_name [lindex [$path pins] end-1]]
    }
    set unit [unit_of_pin $end]
    if {[unit_of_pin $start] ne $unit || $unit in $glue_units || $unit eq "port"} {
      continue
    }
    set through_glue 0
    foreach pin [$path pins] {
      if {[unit_of_pin [get_full_name $pin]] in $glue_units} {
        set through_glue 1
        break
      }
    }
    if {$through_glue} {
      continue
    }
    set key [list [instance_of_pin $start] [instance_of_pin $end]]
    set slack [$path_end slack]
    if {![info exists inside_count($key)]} {
      set inside_count($key) 0
    }
    incr inside_count($key)
    if {![info exists inside_slack($key)] || $slack < $inside_slack($key)} {
      set inside_slack($key) $slack
      set inside_path($key) $path_end
      set inside_example($key) "$start -> $end"
    }
  }
  set order {}
  foreach key [array names inside_slack] {
    lappend order [list $inside_slack($key) $key]
  }
  puts "top_timing: $check at $corner, [llength $order] groups of failing endpoints inside units"
  puts $report "\n$check at $corner inside units"
  puts $report [format "%-8s %-7s %s" slack_ps failing "start instance -> end instance, then the delay in each unit in ps"]
  set inside_total 0
  foreach entry [lsort -real -index 0 $order] {
    set key [lindex $entry 1]
    lassign [path_shares $inside_path($key)] shares text split
    puts $detail "$check at $corner inside units, [join $key { -> }]\n$text"
    puts $report [format "%-8s %-7d %s" [ps $inside_slack($key)] $inside_count($key) [join $key " -> "]]
    puts $report [format "%-16s %s" "" $shares]
    puts $report [format "%-16s %s" "" $split]
    puts $report [format "%-16s e.g. %s" "" $inside_example($key)]
    incr inside_total $inside_count($key)
  }
  if {[llength $order] == 0} {
    puts $report "no failing endpoint inside units"
  }
  puts $report "failing endpoints inside units $check at $corner $inside_total"
}
close $detail
puts $report "\nend of report"
close $report

puts "top_timing: report in $report_file"
