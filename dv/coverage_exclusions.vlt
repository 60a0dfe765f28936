`verilator_config
// Coverage exclusions of make coverage, each with its reason

// The bound checkers are simulation-only assertions, not design logic
coverage_off -file "*/rtl/checkers/*_chk.sv"

// The RAM macros' simulation models are replaced by the PDK's views in
// synthesis, so their lines are not part of the design
coverage_off -file "*/rtl/macros/*"

// sched_cfg_reset in the package runs only at elaboration, as the
// initialiser of the reset-value localparams of the register file and the
// subchannel, so no simulation can count its body
coverage_off -file "*/rtl/mch_pkg.sv" -lines 642-648

// timing_cfg only maps the timing registers onto the struct's fields. It is
// not dead code, because the register file's timing output calls it in every
// top-level case. Verilator gives the body one line point in the package but
// inlines each call (that one, and the subchannel's reset value at
// elaboration) without counting it, so the point can never be hit
coverage_off -file "*/rtl/mch_pkg.sv" -lines 651-677

// The cover modules (rtl/checkers/*_cov.sv) and the unit testbench tops
// (dv/unit/) are left out of the line and branch figures by the coverage
// script and not here, because coverage_off would drop the cover points too.

// Cover points that may stay unhit, one "unhit NAME: reason" comment each
