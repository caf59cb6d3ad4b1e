# Port sides for bx_calib

# Keep every port on the right edge
set_io_pin_constraint -region right:* -pin_names [get_ports *]
