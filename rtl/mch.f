// Synthesizable RTL of mch_top, package first
mch_pkg.sv
mch_rs_tables_pkg.sv
mch_ram_1r1w.sv
mch_fifo.sv
mch_rr_pick.sv
mch_queue_release.sv
mch_age_matrix.sv
mch_regs_status.sv
mch_regs_host.sv
mch_regs.sv
mch_pool_check.sv
mch_addr_map.sv
mch_ingress_credit.sv
mch_ingress.sv
mch_arb_rotate.sv
mch_arb_pick_data.sv
mch_arb_select.sv
mch_host_arbiter.sv
mch_response.sv
mch_oldest_pick.sv
mch_read_queue.sv
mch_write_queue.sv
mch_queues.sv
mch_bank_tracker.sv
mch_sched_lookup.sv
mch_sched_flight.sv
mch_sched_pick.sv
mch_sched_order.sv
mch_sched_column.sv
mch_sched_page.sv
mch_scheduler.sv
mch_refresh_tick.sv
mch_refresh.sv
mch_phy_init.sv
mch_phy_wr_launch.sv
mch_phy_rd_align.sv
mch_phy_window.sv
mch_phy_head.sv
mch_phy_guard.sv
mch_phy_recovery.sv
mch_phy_seq.sv
mch_write_buffer.sv
mch_rmw_merge.sv
mch_rs_encoder.sv
mch_write_path.sv
mch_rs_syndrome.sv
mch_rs_decoder.sv
mch_read_return.sv
mch_read_path.sv
mch_scrubber.sv
mch_rh_tracker.sv
mch_subchannel.sv
mch_error_log.sv
mch_top.sv
// Simulation models of the PDK's RAM macros, replaced by their Liberty views in synthesis
macros/fakeregfile_32x46.sv
macros/fakeregfile_128x64.sv
