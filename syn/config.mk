# Layout of one Machala-MC unit on ASAP7 in the OpenROAD flow scripts
# DESIGN_NAME picks the unit and VERILOG_TOP_PARAMS its parameters.

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../rtl)

export PLATFORM = asap7
export DESIGN_NAME ?= mch_subchannel
export DESIGN_NICKNAME = machala
export VERILOG_TOP_PARAMS ?=

# Sources
# The simulation models of the register-file macros are left out, since the
# layout takes the macros' own views.
export VERILOG_FILES = $(addprefix $(RTL_DIR)/, \
  $(filter-out macros/%,$(shell grep -v '^//' $(RTL_DIR)/mch.f)))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export SDC_FILE = $(abspath $(SYN_DIR)/mch_top.sdc)

# Register-file macros of the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Slow and fast corners are both signed off, the slow one drives the steps.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10
export TNS_END_PERCENT = 100

# Pins
# The register file has more ports than every second track of its edge
# holds at this utilization, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair
# The register-file macros' clock pins are reached well before the
# registers', and the routed wires undercut the last repair's estimate, so
# hold is repaired to a margin.
export HOLD_SLACK_MARGIN = 10

# Reset timing
# The flow carries the SDC's cut of the reset on from synthesis and has no
# variable that lifts it, so this hook does that as the clock tree is built.
export PRE_CTS_TCL = $(abspath $(SYN_DIR)/time_reset.tcl)

# Figures for the report reader
# The flow's metrics merge the two corners, so this hook writes each one.
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)/corner_figures.tcl)
