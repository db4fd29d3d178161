TESTS += test-pscl test-pscl-reduced test-pscl-smallest

PSCL_BUILD := $(BUILD)/pscl
PSCL_BIN := $(PSCL_BUILD)/obj/Vtb_pscl
PSCL_CASES := $(PSCL_BUILD)/cases.txt
PSCL_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-fatal \
	--x-assign unique --x-initial unique $(VERILATOR_OPT) -CFLAGS -std=c++17 \
	-CFLAGS -I$(SFEC_MODEL_INC) -LDFLAGS $(SFEC_MODEL_LIB)
PSCL_SOURCES := rtl/pkg/sfec_pkg.sv -f rtl/common/common.f -f rtl/common/common_sim.f \
	rtl/intf/sfec_polar_if.sv -f rtl/pscl/pscl.f dv/unit/pscl/tb_pscl.sv dv/unit/pscl/tb_pscl.cpp
PSCL_DEPENDS := $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/common/*.f rtl/intf/*.sv rtl/pscl/*) \
	dv/unit/pscl/tb_pscl.sv dv/unit/pscl/tb_pscl.cpp dv/unit/common/unit_tb.h dv/model/sfec_model.h $(SFEC_MODEL_LIB)
PSCL_RUN := +verilator+rand+reset+2

# Reduced sizes, as laid out: 16 lanes per path and codes up to 256. The case list carries
# them to the testbench's model.
PSCL_REDUCED_LANES := 16
PSCL_REDUCED_LOG2N := 8
PSCL_REDUCED_BUILD := $(BUILD)/pscl_reduced
PSCL_REDUCED_BIN := $(PSCL_REDUCED_BUILD)/obj/Vtb_pscl
PSCL_REDUCED_CASES := $(PSCL_REDUCED_BUILD)/cases.txt
PSCL_REDUCED_SIZES := --lanes $(PSCL_REDUCED_LANES) --max-log2n $(PSCL_REDUCED_LOG2N)
PSCL_REDUCED_PARAMS := -GLanes=$(PSCL_REDUCED_LANES) -GMaxLog2N=$(PSCL_REDUCED_LOG2N)

# The smallest legal sizes: 8 lanes per path and codes up to 128
PSCL_SMALLEST_LANES := 8
PSCL_SMALLEST_LOG2N := 7
PSCL_SMALLEST_BUILD := $(BUILD)/pscl_smallest
PSCL_SMALLEST_BIN := $(PSCL_SMALLEST_BUILD)/obj/Vtb_pscl
PSCL_SMALLEST_CASES := $(PSCL_SMALLEST_BUILD)/cases.txt
PSCL_SMALLEST_SIZES := --lanes $(PSCL_SMALLEST_LANES) --max-log2n $(PSCL_SMALLEST_LOG2N)
PSCL_SMALLEST_PARAMS := -GLanes=$(PSCL_SMALLEST_LANES) -GMaxLog2N=$(PSCL_SMALLEST_LOG2N)

BUILDS += $(PSCL_BIN) $(PSCL_REDUCED_BIN) $(PSCL_SMALLEST_BIN)

.PHONY: test-pscl test-pscl-reduced test-pscl-smallest

$(PSCL_BIN): $(PSCL_DEPENDS)
	mkdir -p $(PSCL_BUILD)
	$(VERILATOR) $(PSCL_VERILATOR_FLAGS) $(SIM_COVERAGE) --Mdir $(PSCL_BUILD)/obj --top-module tb_pscl \
		$(PSCL_SOURCES) $(COVERAGE_SOURCES) > $(PSCL_BUILD)/build.log 2>&1 || (tail -40 $(PSCL_BUILD)/build.log; exit 1)

# Rebuilt when COVERAGE changes, like the models that the coverage rules list
$(PSCL_REDUCED_BIN): $(PSCL_DEPENDS) $(BUILD)/coverage.mode
	mkdir -p $(PSCL_REDUCED_BUILD)
	$(VERILATOR) $(PSCL_VERILATOR_FLAGS) $(PSCL_REDUCED_PARAMS) $(SIM_COVERAGE) --Mdir $(PSCL_REDUCED_BUILD)/obj \
		--top-module tb_pscl $(PSCL_SOURCES) $(COVERAGE_SOURCES) > $(PSCL_REDUCED_BUILD)/build.log 2>&1 || \
		(tail -40 $(PSCL_REDUCED_BUILD)/build.log; exit 1)

$(PSCL_SMALLEST_BIN): $(PSCL_DEPENDS) $(BUILD)/coverage.mode
	mkdir -p $(PSCL_SMALLEST_BUILD)
	$(VERILATOR) $(PSCL_VERILATOR_FLAGS) $(PSCL_SMALLEST_PARAMS) $(SIM_COVERAGE) --Mdir $(PSCL_SMALLEST_BUILD)/obj \
		--top-module tb_pscl $(PSCL_SOURCES) $(COVERAGE_SOURCES) > $(PSCL_SMALLEST_BUILD)/build.log 2>&1 || \
		(tail -40 $(PSCL_SMALLEST_BUILD)/build.log; exit 1)

$(PSCL_CASES): dv/unit/pscl/cases.py $(SFEC_MODEL_SO)
	mkdir -p $(PSCL_BUILD)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) dv/unit/pscl/cases.py > $@.tmp && mv $@.tmp $@

$(PSCL_REDUCED_CASES): dv/unit/pscl/cases.py $(SFEC_MODEL_SO)
	mkdir -p $(PSCL_REDUCED_BUILD)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) dv/unit/pscl/cases.py $(PSCL_REDUCED_SIZES) > $@.tmp && mv $@.tmp $@

$(PSCL_SMALLEST_CASES): dv/unit/pscl/cases.py $(SFEC_MODEL_SO)
	mkdir -p $(PSCL_SMALLEST_BUILD)
	SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) dv/unit/pscl/cases.py $(PSCL_SMALLEST_SIZES) > $@.tmp && mv $@.tmp $@

# Random backpressure on two seeds, one of them with a reset in mid-decode, then the cycle target
test-pscl: $(PSCL_BIN) $(PSCL_CASES)
	$(PSCL_BIN) $(PSCL_RUN) +verilator+seed+11 --cases=$(PSCL_CASES) --seed=11 --gap=0.3 --stall=0.3
	$(PSCL_BIN) $(PSCL_RUN) +verilator+seed+12 --cases=$(PSCL_CASES) --seed=12 --gap=0.1 --stall=0.5 \
		--reset-at=30011
	$(PSCL_BIN) $(PSCL_RUN) +verilator+seed+13 --cases=$(PSCL_CASES) --seed=13 --measure
	$(coverage_merge)

# The same seeds on the reduced build, then the cycles of its largest code
test-pscl-reduced: $(PSCL_REDUCED_BIN) $(PSCL_REDUCED_CASES)
	$(PSCL_REDUCED_BIN) $(PSCL_RUN) +verilator+seed+11 --cases=$(PSCL_REDUCED_CASES) --seed=11 --gap=0.3 --stall=0.3
	$(PSCL_REDUCED_BIN) $(PSCL_RUN) +verilator+seed+12 --cases=$(PSCL_REDUCED_CASES) --seed=12 --gap=0.1 \
		--stall=0.5 --reset-at=20011
	$(PSCL_REDUCED_BIN) $(PSCL_RUN) +verilator+seed+13 --cases=$(PSCL_REDUCED_CASES) --seed=13 --measure
	$(coverage_merge)

# The same on the smallest build
test-pscl-smallest: $(PSCL_SMALLEST_BIN) $(PSCL_SMALLEST_CASES)
	$(PSCL_SMALLEST_BIN) $(PSCL_RUN) +verilator+seed+11 --cases=$(PSCL_SMALLEST_CASES) --seed=11 --gap=0.3 --stall=0.3
	$(PSCL_SMALLEST_BIN) $(PSCL_RUN) +verilator+seed+12 --cases=$(PSCL_SMALLEST_CASES) --seed=12 --gap=0.1 \
		--stall=0.5 --reset-at=20011
	$(PSCL_SMALLEST_BIN) $(PSCL_RUN) +verilator+seed+13 --cases=$(PSCL_SMALLEST_CASES) --seed=13 --measure
	$(coverage_merge)
