# Port sides for bx_top

source $::env(BX_SYN_DIR)/top_floorplan.tcl

# Bring the time base in at the foot of the lane 1 logic strip
# Each bit fans out to every lane, and the buffer chain that repair_design builds along the net costs about 1 ps per
# um. The bx_reorder budget gives that wire no room beyond the block's own input delay.
lassign [bx_lane_origin 1] x
lassign [bx_calib_strip $x] strip_left strip_right
set region [format "bottom:%.0f-%.0f" [expr {$strip_left + 6}] [expr {$strip_right - 6}]]
puts "top_pins: timebase_i on $region"
set_io_pin_constraint -pin_names [get_ports timebase_i*] -region $region
