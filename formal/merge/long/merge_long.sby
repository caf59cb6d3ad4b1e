# Merge lane flush check at a greater depth

# This file sits below formal/merge because formal/run.sh runs only the .sby files one folder below formal/, and the
# task takes too long for make ci.
[tasks]
flush_deep

[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
exec -- bash reduce_pkg.sh bx_pkg.sv bx_pkg_reduced.sv 4
read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv bx_time_era.sv bx_merge.sv flush_formal.sv -G WINDOW=2 --top flush_formal
prep -top flush_formal

[files]
../reduce_pkg.sh
../../../rtl/bx_pkg.sv
../../../rtl/common/bx_ram_1r1w.sv
../../../rtl/common/bx_fifo_ram.sv
../../../rtl/common/bx_time_era.sv
../../../rtl/bx_merge_lane.sv
../../../rtl/bx_merge_node.sv
../../../rtl/bx_merge_tree.sv
../../../rtl/bx_frame_gate.sv
../../../rtl/bx_merge.sv
../flush_formal.sv
../merge_harness.svh
