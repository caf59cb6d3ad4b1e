# Table macro floorplan for bx_calib

# Place the two table columns in rows of eight left of the logic
# Every macro is turned so that its pins face right and its clock pin faces the channel between the rows. The macro
# clock tree then runs along the channel, and none of its buffers is placed on a macro.
set pitch 26.0
set left 3.026
set bottom 3.12
set top 202.9
for {set row 0} {$row < 8} {incr row} {
  set x [expr {$left + $row * $pitch}]
  place_macro -macro_name "u_table.g_macro.g_row\\\[$row\\\].g_column\\\[0\\\].g_2048x39.u_macro" \
    -location [list $x $bottom] -orientation MY
  place_macro -macro_name "u_table.g_macro.g_row\\\[$row\\\].g_column\\\[1\\\].g_2048x39.u_macro" \
    -location [list $x $top] -orientation R180
}
