[tasks]
bmc
cover
order

[options]
bmc: mode bmc
# Bound the conservation check at 21 cycles, which bitwuzla finishes in about 4 minutes. Each further cycle doubles
# the run time, so a second fill of the pending table (cycle 21) and of the write-back queue (cycle 26) and two fills
# of the read data register are left out.
bmc: depth 21
cover: mode cover
cover: depth 20
order: mode prove
multiclock off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices
order: abc pdr

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL bx_pkg.sv bx_hist_pkg.sv bx_fifo.sv bx_reg_slice.sv bx_ram_1r1w.sv bx_hist_tags.sv bx_hist_mshr.sv bx_hist_pending.sv bx_hist_update.sv bx_hist_lookup.sv bx_hist_access.sv bx_hist_write.sv bx_hist.sv hist_check.sv hist_formal.sv --top hist_formal
cover: read_slang -DSYNTHESIS -DFORMAL bx_pkg.sv bx_hist_pkg.sv bx_fifo.sv bx_reg_slice.sv bx_ram_1r1w.sv bx_hist_tags.sv bx_hist_mshr.sv bx_hist_pending.sv bx_hist_update.sv bx_hist_lookup.sv bx_hist_access.sv bx_hist_write.sv bx_hist.sv hist_check.sv hist_formal.sv --top hist_formal
order: read_slang -DSYNTHESIS -DFORMAL -DHIST_ORDER_PROOF bx_pkg.sv bx_hist_pkg.sv bx_fifo.sv bx_reg_slice.sv bx_ram_1r1w.sv bx_hist_tags.sv bx_hist_mshr.sv bx_hist_pending.sv bx_hist_update.sv bx_hist_lookup.sv bx_hist_access.sv bx_hist_write.sv bx_hist.sv hist_check.sv hist_formal.sv --top hist_formal
prep -top hist_formal

[files]
../../rtl/bx_pkg.sv
../../rtl/bx_hist_pkg.sv
../../rtl/common/bx_fifo.sv
../../rtl/common/bx_reg_slice.sv
../../rtl/common/bx_ram_1r1w.sv
../../rtl/bx_hist_tags.sv
../../rtl/bx_hist_mshr.sv
../../rtl/bx_hist_pending.sv
../../rtl/bx_hist_update.sv
../../rtl/bx_hist_lookup.sv
../../rtl/bx_hist_access.sv
../../rtl/bx_hist_write.sv
../../rtl/bx_hist.sv
../../dv/tests/hist/hist_check.sv
hist_formal.sv
