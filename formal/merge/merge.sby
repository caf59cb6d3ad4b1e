[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS bx_pkg.sv bx_merge_lane.sv bx_merge_node.sv bx_merge_tree.sv merge_formal.sv --top merge_formal
prep -top merge_formal

[files]
../../rtl/bx_pkg.sv
../../rtl/bx_merge_lane.sv
../../rtl/bx_merge_node.sv
../../rtl/bx_merge_tree.sv
merge_formal.sv
