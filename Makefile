# Machala-MC build and check targets

include tools/tools.mk
include tools/pnr.mk

BUILD_DIR ?= build
JOBS ?= $(shell nproc)

.PHONY: all ci lint test elab mutants mutants-draw model formal synth clean \
  pnr pnr-units equiv equiv-synth gate

all: lint test elab

ci: lint elab test mutants formal

lint:
	scripts/lint.sh

test:
	scripts/run_tests.py --jobs $(JOBS)

elab:
	mkdir -p $(BUILD_DIR)/elab
	$(ELAB_RUN) -F rtl/mch.f > $(BUILD_DIR)/elab/default.log 2>&1 || { cat $(BUILD_DIR)/elab/default.log; exit 1; }
	$(ELAB_RUN) -G NUM_HOSTS=1 -G NUM_CHANNELS=1 -G QUEUE_DEPTH=8 -G RH_ENTRIES=4 \
	  -F rtl/mch.f > $(BUILD_DIR)/elab/small.log 2>&1 || { cat $(BUILD_DIR)/elab/small.log; exit 1; }
	@echo "elab: both builds clean"

mutants:
	scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	scripts/mutants.py draw

model:
	scripts/model.sh $(BUILD_DIR)/model

formal:
	scripts/formal.sh $(BUILD_DIR)/formal

synth:
	mkdir -p $(BUILD_DIR)/synth
	$(SYNTH_RUN) $(SYNTH_SCRIPT) $(BUILD_DIR)/synth > $(BUILD_DIR)/synth/synth.log 2>&1 || { tail -20 $(BUILD_DIR)/synth/synth.log; exit 1; }
	@grep -E "slack" $(BUILD_DIR)/synth/worst_path.rpt

# Layout unit by unit, two at a time, each on NUM_CORES cores
# PNR_PARAMS_<unit> gives a unit's parameters as "NAME VALUE ..." pairs.
PNR_UNITS ?= mch_subchannel mch_ingress mch_host_arbiter mch_response mch_regs mch_error_log \
  mch_refresh_tick
NUM_CORES ?= 3
export NUM_CORES

pnr:
	-$(MAKE) -k -j2 pnr-units
	scripts/pnr_report.py $(addprefix $(BUILD_DIR)/pnr/,$(PNR_UNITS))

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	mkdir -p $(BUILD_DIR)/pnr
	$(PNR_UNIT_RUN) $(BUILD_DIR)/pnr/$* $* "$(PNR_PARAMS_$*)" > $(BUILD_DIR)/pnr/$*.log 2>&1 \
	  || { tail -30 $(BUILD_DIR)/pnr/$*.log; exit 1; }
	cat $(BUILD_DIR)/pnr/$*.log

# Each routed netlist against its RTL, at the parameters it was laid out at
# The units of EQUIV_VIA_SYNTH go through the netlist that their layout
# started from: that netlist against the RTL, then the routed one against it.
EQUIV_VIA_SYNTH ?= mch_subchannel

equiv:
	status=0; for unit in $(PNR_UNITS); do \
	  case " $(EQUIV_VIA_SYNTH) " in *" $$unit "*) run=$(EQUIV_VIA_SYNTH_RUN) ;; *) run=$(EQUIV_RUN) ;; esac; \
	  $$run $(BUILD_DIR)/pnr/$$unit $(BUILD_DIR)/equiv/$$unit $$unit || { status=1; echo "FAIL equivalence: $$unit"; }; \
	done; exit $$status

# Synthesis of each unit as its layout does it, and that netlist against its RTL
equiv-synth: $(addprefix equiv-synth-,$(PNR_UNITS))

equiv-synth-%:
	$(EQUIV_SYNTH_RUN) $(BUILD_DIR)/equiv-synth/$* $* "$(PNR_PARAMS_$*)"
	$(EQUIV_RUN) $(BUILD_DIR)/equiv-synth/$* $(BUILD_DIR)/equiv-synth/$*/equiv $* 1_2_yosys.v

# Gate-level test and reset from X on the small top
# The netlist is made again only when the RTL or the constraints change.
# GATE_CASES picks the cases, both by default.
GATE_NETLIST := $(BUILD_DIR)/gate/mch_top_small.v
GATE_CASES ?=

$(GATE_NETLIST): rtl/mch.f $(wildcard rtl/*.sv rtl/macros/*.sv) syn/mch_top.sdc
	$(GATE_RUN) synth $(BUILD_DIR)/gate

gate: $(GATE_NETLIST)
	$(GATE_RUN) sim $(BUILD_DIR)/gate $(GATE_CASES)

clean:
	rm -rf $(BUILD_DIR)

# Line, branch and cover-point coverage in Verilator, outside CI
COVERAGE_JOBS ?= 3

.PHONY: coverage

coverage:
	scripts/line_coverage.py --jobs $(COVERAGE_JOBS)
