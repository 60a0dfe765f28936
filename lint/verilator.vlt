`verilator_config
// Lint waivers, each with its reason

// The row-hammer tracker is not built yet, so the top's tracker size has no user.
lint_off -rule UNUSEDPARAM -file "*/mch_top.sv" -match "*RH_ENTRIES*"
