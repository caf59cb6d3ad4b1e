rtl/bx_pkg.sv
rtl/common/bx_fifo.sv
rtl/common/bx_reg_slice.sv
rtl/common/bx_ram_sp.sv
rtl/common/bx_ram_1r1w.sv
rtl/common/bx_fifo_ram.sv
rtl/common/bx_reset_sync.sv
rtl/common/bx_time_era.sv
