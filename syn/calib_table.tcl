# Table macro placement for bx_calib

# Table geometry in um, from the lower left corner of the unit die
# Table rows 0 to 3 go left of the logic and rows 4 to 7 right of it.
# Every macro is turned so that its pins face the logic strip in the middle and its clock pin faces the channel
# between the two table columns. A net then crosses at most three other macros, and the macro clock tree runs along
# the channel with none of its buffers on a macro.
# The pitch leaves a 12 um channel in front of each pin edge.
# The x positions keep every macro edge clear of the M5 power stripes, because a stripe across an edge gets no via to
# the macro power straps. A table placed elsewhere keeps that only when its offset is a whole number of stripe pitches
# (5.4 um) from the unit core origin (1.08 um).
# The variables sit in a namespace, because the flow sources some floorplan scripts inside its own procs.
namespace eval bx_calib_table {
  variable pitch 32.346
  variable left 3.618
  variable right 200.394
  variable bottom 3.12
  variable top 202.928
  variable macro_width 20.33
  variable core_origin 1.08
  variable stripe_pitch 5.4
}

# Place one table with the lower left corner of its unit die at (x_offset, y_offset)
proc bx_place_calib_table {table x_offset y_offset} {
  namespace upvar bx_calib_table pitch pitch left left right right bottom bottom top top
  set y_bottom [format %.3f [expr {$bottom + $y_offset}]]
  set y_top [format %.3f [expr {$top + $y_offset}]]
  for {set slot 0} {$slot < 4} {incr slot} {
    set x_left [format %.3f [expr {$left + $slot * $pitch + $x_offset}]]
    set x_right [format %.3f [expr {$right + $slot * $pitch + $x_offset}]]
    set row_left $slot
    set row_right [expr {4 + $slot}]

    # Face the left half right
    place_macro -macro_name "$table.g_row\\\[$row_left\\\].g_column\\\[0\\\].g_2048x39.u_macro" \
      -location [list $x_left $y_bottom] -orientation MY
    place_macro -macro_name "$table.g_row\\\[$row_left\\\].g_column\\\[1\\\].g_2048x39.u_macro" \
      -location [list $x_left $y_top] -orientation R180

    # Face the right half left
    place_macro -macro_name "$table.g_row\\\[$row_right\\\].g_column\\\[0\\\].g_2048x39.u_macro" \
      -location [list $x_right $y_bottom] -orientation R0
    place_macro -macro_name "$table.g_row\\\[$row_right\\\].g_column\\\[1\\\].g_2048x39.u_macro" \
      -location [list $x_right $y_top] -orientation MX
  }
}

# Give the x range of the logic strip between the two halves of a table placed at x_offset
proc bx_calib_strip {x_offset} {
  namespace upvar bx_calib_table pitch pitch left left right right macro_width macro_width
  return [list [expr {$left + 3 * $pitch + $macro_width + $x_offset}] [expr {$right + $x_offset}]]
}
