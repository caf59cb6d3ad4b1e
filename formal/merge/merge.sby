[tasks]
tree harness
fifo_tree harness
full harness
gate harness
bmc harness
cover harness
tree_bmc
flush flush_harness
flush_cover flush_harness
flush_tree flush_tree_harness
flush_tree_cover flush_tree_harness

[options]
tree: mode prove
tree: depth 2
fifo_tree: mode prove
fifo_tree: depth 2
full: mode prove
full: depth 2
gate: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24
tree_bmc: mode bmc
tree_bmc: depth 10
flush: mode bmc
flush: depth 12
flush_cover: mode cover
flush_cover: depth 12
flush_tree: mode prove
flush_tree: depth 2
flush_tree_cover: mode cover
flush_tree_cover: depth 12

[engines]
tree: smtbmc bitwuzla
fifo_tree: smtbmc bitwuzla
full: smtbmc bitwuzla
gate: abc pdr
bmc: abc bmc3
cover: smtbmc yices
tree_bmc: abc bmc3
flush: smtbmc bitwuzla
flush_cover: smtbmc bitwuzla
flush_tree: smtbmc bitwuzla
flush_tree_cover: smtbmc bitwuzla

[script]
exec -- bash reduce_pkg.sh bx_pkg.sv bx_pkg_reduced.sv 4
tree: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 -G FIFO_DEPTH=0 -G WITH_GATE=0 -G HELPERS=1 --top merge_formal
fifo_tree: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 -G FIFO_DEPTH=2 -G WITH_GATE=0 -G HELPERS=1 --top merge_formal
full: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 -G FIFO_DEPTH=2 -G WITH_GATE=1 -G HELPERS=1 --top merge_formal
gate: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 -G ORDER_CHECKS=0 --top merge_formal
bmc: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 --top merge_formal
cover: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv merge_formal.sv -G WINDOW=2 --top merge_formal
tree_bmc: read_slang -D SYNTHESIS bx_pkg.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv tree_bmc.sv --top tree_bmc_formal
flush_harness: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_ram_1r1w.sv bx_fifo_ram.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv bx_frame_gate.sv bx_time_era.sv bx_merge.sv flush_formal.sv -G WINDOW=2 --top flush_formal
flush_tree_harness: read_slang -D SYNTHESIS bx_pkg_reduced.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv flush_tree_formal.sv --top flush_tree_formal
harness: prep -top merge_formal
tree_bmc: prep -top tree_bmc_formal
flush_harness: prep -top flush_formal
flush_tree_harness: prep -top flush_tree_formal

[files]
reduce_pkg.sh
../../rtl/bx_pkg.sv
../../rtl/common/bx_ram_1r1w.sv
../../rtl/common/bx_fifo_ram.sv
../../rtl/common/bx_time_era.sv
../../rtl/bx_merge_lane.sv
../../rtl/bx_merge_node.sv
../../rtl/bx_merge_tree.sv
../../rtl/bx_frame_gate.sv
../../rtl/bx_merge.sv
merge_formal.sv
tree_bmc.sv
flush_formal.sv
flush_tree_formal.sv
merge_harness.svh
