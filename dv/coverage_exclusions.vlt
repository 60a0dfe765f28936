`verilator_config
// Coverage exclusions of make coverage, each with its reason

// The bound checkers are simulation-only assertions, not design logic
coverage_off -file "*/rtl/checkers/*_chk.sv"

// The RAM macros' simulation models are replaced by the PDK's views in
// synthesis, so their lines are not part of the design
coverage_off -file "*/rtl/macros/*"
