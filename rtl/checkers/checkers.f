// Bound checkers of every unit, simulation only
mch_age_matrix_chk.sv
mch_arb_select_chk.sv
mch_bank_tracker_chk.sv
mch_error_log_chk.sv
mch_fifo_chk.sv
mch_host_arbiter_chk.sv
mch_ingress_chk.sv
mch_oldest_pick_chk.sv
mch_phy_seq_chk.sv
mch_phy_guard_chk.sv
mch_phy_window_chk.sv
mch_phy_head_chk.sv
mch_phy_recovery_chk.sv
mch_queues_chk.sv
mch_ram_1r1w_chk.sv
mch_read_path_chk.sv
mch_read_queue_chk.sv
mch_read_return_chk.sv
mch_refresh_chk.sv
mch_refresh_debt_chk.sv
mch_refresh_tick_chk.sv
mch_regs_chk.sv
mch_regs_host_chk.sv
mch_regs_status_chk.sv
mch_response_chk.sv
mch_rh_tracker_chk.sv
mch_rmw_merge_chk.sv
mch_rr_pick_chk.sv
mch_rs_decoder_chk.sv
mch_rs_encoder_chk.sv
mch_rs_syndrome_chk.sv
mch_scheduler_chk.sv
mch_scrubber_chk.sv
mch_top_chk.sv
mch_write_buffer_chk.sv
mch_write_path_chk.sv
mch_write_queue_chk.sv
