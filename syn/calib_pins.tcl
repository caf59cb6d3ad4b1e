# Port sides for bx_calib

# Keep every port on the middle of the right edge
set_io_pin_constraint -region right:110-262 -pin_names [get_ports *]
