# Machala-MC build and check targets

include tools/tools.mk

BUILD_DIR ?= build
JOBS ?= $(shell nproc)

.PHONY: all ci lint test elab mutants mutants-draw model formal synth clean

all: lint test elab

ci: lint elab test mutants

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

clean:
	rm -rf $(BUILD_DIR)

# Line, branch and cover-point coverage in Verilator, outside CI
COVERAGE_JOBS ?= 4

.PHONY: coverage

coverage:
	scripts/coverage.py --jobs $(COVERAGE_JOBS)
