# Histogram merge proof at shallow build sizes

# This file sits below formal/hist because formal/run.sh runs only the .sby files one folder below formal/, and the
# task takes about six minutes, too long for make ci.
[tasks]
merge_shallow

[options]
mode prove
depth 4
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DHIST_MERGE_PROOF bx_pkg.sv bx_hist_pkg.sv bx_fifo.sv bx_reg_slice.sv bx_ram_1r1w.sv bx_hist_tags.sv bx_hist_mshr.sv bx_hist_pending.sv bx_hist_update.sv bx_hist_lookup.sv bx_hist_access.sv bx_hist_write.sv bx_hist.sv hist_check.sv hist_structure.sv hist_formal.sv -G SETS=4 -G WAYS=4 -G MSHRS=8 -G PENDING_DEPTH=8 -G WRITE_DEPTH=4 -G ADDRESS_W=7 --top hist_formal
prep -top hist_formal

[files]
../../../rtl/bx_pkg.sv
../../../rtl/bx_hist_pkg.sv
../../../rtl/common/bx_fifo.sv
../../../rtl/common/bx_reg_slice.sv
../../../rtl/common/bx_ram_1r1w.sv
../../../rtl/bx_hist_tags.sv
../../../rtl/bx_hist_mshr.sv
../../../rtl/bx_hist_pending.sv
../../../rtl/bx_hist_update.sv
../../../rtl/bx_hist_lookup.sv
../../../rtl/bx_hist_access.sv
../../../rtl/bx_hist_write.sv
../../../rtl/bx_hist.sv
../../../dv/tests/hist/hist_check.sv
../hist_structure.sv
../hist_formal.sv
