`verilator_config
// Lint waivers, each with its reason

// The sequencer takes the whole timing struct but needs only the latencies.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_seq.sv" -match "*regs_phy_timing_i*"

// The write buffer stores only line, mask and poison, so the insert's host,
// tag and address and the WR's return slot are not needed there.
lint_off -rule UNUSEDSIGNAL -file "*/mch_write_buffer.sv" -match "*arb_wbuf_insert_i*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_write_buffer.sv" -match "*sched_wbuf_issue_i*"
// At a queue depth of 8 the buffer is addressed with the low index bits only.
lint_off -rule UNUSEDSIGNAL -file "*/mch_write_buffer.sv" -match "*merge_wbuf_wb_index_i*"
// The decoder latency is read by the bound checker and the testbenches only.
lint_off -rule UNUSEDPARAM -file "*/mch_rs_decoder.sv" -match "*DECODER_LATENCY*"
// The decoder gets its failed chip from the syndrome stage, which has already
// used the straddle mark of each half.
lint_off -rule UNUSEDSIGNAL -file "*/mch_rs_decoder.sv" -match "*syn_dec_half_i*"
// The read return buffer keys slots by return slot, so the located chip, the
// retired entry index and the read queue index pass it by.
lint_off -rule UNUSEDSIGNAL -file "*/mch_read_return.sv" -match "*dec_ret_half_i*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_read_return.sv" -match "*phy_ret_retire_i*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_read_return.sv" -match "*queue_ret_alloc_i*"
// The slot pick reserves room in both output FIFOs, so their push ready is
// only checked by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/mch_read_return.sv" -match "*rsp_push_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_read_return.sv" -match "*merge_push_ready*"
// The head-state table reads only type, bank and row of a retiring command.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_head.sv" -match "*window_head_cmd_i*"
// The guard needs every latency but not the refresh interval.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_guard.sv" -match "*regs_guard_timing_i*"
// The replay-failure record names only the bank of the oldest command.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_recovery.sv" -match "*window_recovery_oldest_i*"
// A record keeps every field of its event except the valid bit.
lint_off -rule UNUSEDSIGNAL -file "*/mch_error_log.sv" -match "*source_event*"
// The arbiter's grant slot below the port bit and its flags of three free
// places and of room for two under a cap are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*/mch_host_arbiter.sv" -match "*grant_entry_q*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_host_arbiter.sv" -match "*group_cap_two_q*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_host_arbiter.sv" -match "*queue_room_q*"
lint_off -rule UNUSEDSIGNAL -file "*/mch_host_arbiter.sv" -match "*pool_room_q*"
