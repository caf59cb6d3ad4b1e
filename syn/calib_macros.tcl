# Table macro floorplan for bx_calib

source $::env(BX_SYN_DIR)/calib_table.tcl
bx_place_calib_table u_table.g_macro 0 0
