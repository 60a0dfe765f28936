# Simulator, synthesis and equivalence commands used by the Makefile

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulator: one cocotb module per call, results checked by scripts/cocotb_results.py
COCOTB_RUN := $(TOOLS_DIR)run_cocotb.sh

# Elaboration check: no latch, loop, undriven or multiply driven net
ELAB_RUN = gatesyn lint --rules chip --no-latches --portable --top mch_top

# Synthesis of the full-size design for timing
SYNTH_RUN = gatesyn

# Full-size synthesis with timing reports in the given folder
SYNTH_SCRIPT := $(TOOLS_DIR)synth.tcl
