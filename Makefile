PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     ?= build
TOP       := sfec_top

SIM_FILES   = $(shell $(PYTHON) dv/scripts/flist.py rtl/sfec_sim.f)
ELAB_FILES  = $(shell $(PYTHON) dv/scripts/flist.py --no-checkers rtl/sfec_sim.f)

TESTS  :=
BUILDS :=

.PHONY: all lint test elab prebuild
all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt $(SIM_FILES)
	$(SLANG) --top $(TOP) -Weverything -Wno-unused -Wno-padded-struct $(SIM_FILES)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys 2>&1 | tail -20
	! grep -E "^(Warning|ERROR)" $(BUILD)/elab/yosys.log | grep -v "Replacing memory"

$(BUILD)/elab/files.f: FORCE
	mkdir -p $(BUILD)/elab
	$(PYTHON) dv/scripts/flist.py --no-checkers rtl/sfec_sim.f > $@

elab: $(BUILD)/elab/files.f

# TESTS
prebuild: $(BUILDS)

test: prebuild
	$(PYTHON) dv/scripts/run_tests.py $(TESTS)

.PHONY: FORCE
FORCE:

# CONTINUOUS INTEGRATION
.PHONY: ci
ci:
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory test
