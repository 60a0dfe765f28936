`verilator_config
// Lint waivers, each with its reason

// The row-hammer tracker is not built yet, so the top's tracker size has no user.
lint_off -rule UNUSEDPARAM -file "*/mch_top.sv" -match "*RH_ENTRIES*"

// Alert replay is not built yet, so the sequencer does not read the alert input.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_seq.sv" -match "*dfi_seq_alert_n_i*"
// The sequencer takes the whole timing struct but needs only the latencies.
lint_off -rule UNUSEDSIGNAL -file "*/mch_phy_seq.sv" -match "*regs_phy_timing_i*"
