# Lane floorplan for bx_top

source $::env(BX_SYN_DIR)/calib_table.tcl

# Give the unit die origin of the bx_calib table of a lane, in um
# Lanes 0 to 2 sit side by side on the bottom edge and lane 3 sits above lane 1, so every lane's logic strip is
# within about 400 um of the foot of the lane 1 strip, where the time base enters. A lane takes 59 stripe pitches
# across and 69 up (318.6 and 372.6 um), the unit die less part of its margin.
proc bx_lane_origin {lane} {
  namespace upvar bx_calib_table core_origin core_origin stripe_pitch stripe_pitch
  set grid {0 {0 0} 1 {1 0} 2 {2 0} 3 {1 1}}
  if {![dict exists $grid $lane]} {
    error "top_floorplan: no place for lane $lane"
  }
  lassign [dict get $grid $lane] column row
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {[$core xMin] / double($dbu) - $core_origin + $column * 59 * $stripe_pitch}]
  set y [expr {[$core yMin] / double($dbu) - $core_origin + $row * 69 * $stripe_pitch}]
  return [list [format %.3f $x] [format %.3f $y]]
}

# Place the macros whose names match a pattern in a row, from (x, y) to the right
# Each left edge keeps the phase of the table macros against the M5 stripes, and a macro whose right edge would land
# on a stripe stops the script.
proc bx_place_macro_row {pattern x y} {
  namespace upvar bx_calib_table left left core_origin core_origin stripe_pitch stripe_pitch
  set block [ord::get_db_block]
  set dbu [expr {double([$block getDbUnitsPerMicron])}]
  set core_x [expr {[[$block getCoreArea] xMin] / $dbu}]
  set phase [expr {$left - $core_origin}]
  set gap 4.0
  set placed 0
  set names {}
  foreach instance [$block getInsts] {
    if {[[$instance getMaster] isBlock] && [regexp $pattern [string map {\\ {}} [$instance getName]]]} {
      lappend names [$instance getName]
    }
  }
  foreach name [lsort -dictionary $names] {
    set width [expr {[[[$block findInst $name] getMaster] getWidth] / $dbu}]
    set steps [expr {ceil(($x - $core_x - $phase) / $stripe_pitch)}]
    set x_left [expr {$core_x + $phase + $steps * $stripe_pitch}]
    set right_phase [expr {fmod($x_left + $width - $core_x, $stripe_pitch)}]
    if {$right_phase > 0.2 && $right_phase < 0.52} {
      error "top_floorplan: $name would end on an M5 stripe"
    }
    place_macro -macro_name $name -location [list [format %.3f $x_left] [format %.3f $y]] -orientation R0
    set x [expr {$x_left + $width + $gap}]
    incr placed
  }
  if {$placed == 0} {
    error "top_floorplan: no macro matches $pattern"
  }
  return $placed
}
