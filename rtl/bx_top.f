rtl/bx_pkg.sv
rtl/bx_lmode_pkg.sv
rtl/bx_link_rx_pkg.sv
rtl/bx_hist_pkg.sv
rtl/common/bx_fifo.sv
rtl/common/bx_reg_slice.sv
rtl/common/bx_ram_sp.sv
rtl/common/bx_ram_1r1w.sv
rtl/common/bx_fifo_ram.sv
rtl/common/bx_reset_sync.sv
rtl/common/bx_time_era.sv
rtl/common/bx_fork.sv
rtl/bx_crc32.sv
rtl/bx_link_rx_frame.sv
rtl/bx_link_rx_buffer.sv
rtl/bx_link_rx_time.sv
rtl/bx_link_rx_watchdog.sv
rtl/bx_link_rx_counters.sv
rtl/bx_link_rx.sv
rtl/bx_calib.sv
rtl/bx_reorder.sv
rtl/bx_merge_lane.sv
rtl/bx_merge_node.sv
rtl/bx_merge_tree.sv
rtl/bx_frame_gate.sv
rtl/bx_merge.sv
rtl/bx_window.sv
rtl/bx_row_compare.sv
rtl/bx_expander.sv
rtl/bx_engine_tail.sv
rtl/bx_coinc.sv
rtl/bx_delay_line.sv
rtl/bx_delay.sv
rtl/bx_lor_merge.sv
rtl/bx_lor_recip.sv
rtl/bx_lor_tables.sv
rtl/bx_lor_geometry.sv
rtl/bx_lor_index.sv
rtl/bx_lor.sv
rtl/bx_hist_tags.sv
rtl/bx_hist_mshr.sv
rtl/bx_hist_pending.sv
rtl/bx_hist_update.sv
rtl/bx_hist_lookup.sv
rtl/bx_hist_access.sv
rtl/bx_hist_write.sv
rtl/bx_hist_watch.sv
rtl/bx_hist.sv
rtl/bx_stats_bank.sv
rtl/bx_stats_burst.sv
rtl/bx_stats.sv
rtl/bx_lmode_format.sv
rtl/bx_lmode_place.sv
rtl/bx_lmode_fetch.sv
rtl/bx_lmode_write.sv
rtl/bx_lmode.sv
rtl/bx_ctrl_regs.sv
rtl/bx_ctrl_tables.sv
rtl/bx_ctrl_frame.sv
rtl/bx_ctrl.sv
rtl/bx_top.sv
