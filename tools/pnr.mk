# Layout, equivalence and gate-level commands used by the Makefile

PNR_TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# One unit: gatesyn, then laypnr in the OpenROAD flow scripts
PNR_UNIT_RUN := $(PNR_TOOLS_DIR)pnr_unit.sh

# Routed netlist of one unit against its RTL, by eqcheck
EQUIV_RUN := $(PNR_TOOLS_DIR)equiv.sh

# The same through the synthesized netlist, in two eqcheck jobs
EQUIV_VIA_SYNTH_RUN := $(PNR_TOOLS_DIR)equiv_via_synth.sh

# gatesyn as in the layout, for equivalence before layout
EQUIV_SYNTH_RUN := $(PNR_TOOLS_DIR)equiv_synth.sh

# gatesyn netlist of the small top, cocotb on Poppy
GATE_RUN := $(PNR_TOOLS_DIR)gate.sh
