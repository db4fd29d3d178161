TESTS += test-ldrr

LDRR_BUILD := $(BUILD)/ldrr
LDRR_BIN := $(LDRR_BUILD)/obj/Vtb_ldrr
LDRR_SEEDS := 1 2 3 4
LDRR_MODEL_LIB := $(SFEC_MODEL_LIB)
LDRR_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-fatal \
	--x-assign unique --x-initial unique $(VERILATOR_OPT) -CFLAGS -std=c++17 \
	-CFLAGS -I$(abspath dv/model) -LDFLAGS $(LDRR_MODEL_LIB)
LDRR_SOURCES := rtl/pkg/sfec_pkg.sv -f rtl/common/common.f -f rtl/common/common_sim.f \
	rtl/intf/sfec_cb_if.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_llr_if.sv \
	rtl/intf/sfec_evt_if.sv -f rtl/ldrr/ldrr.f dv/unit/ldrr/tb_ldrr.sv dv/unit/ldrr/tb_ldrr.cpp
LDRR_DEPENDS := $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/common/*.f rtl/intf/*.sv rtl/ldrr/*) \
	dv/unit/ldrr/tb_ldrr.sv dv/unit/ldrr/tb_ldrr.cpp dv/unit/common/unit_tb.h dv/model/sfec_model.h $(LDRR_MODEL_LIB)

BUILDS += $(LDRR_BIN)

.PHONY: test-ldrr

$(LDRR_BIN): $(LDRR_DEPENDS)
	mkdir -p $(LDRR_BUILD)
	verilator $(LDRR_VERILATOR_FLAGS) $(SIM_COVERAGE) --Mdir $(LDRR_BUILD)/obj --top-module tb_ldrr \
		$(LDRR_SOURCES) > $(LDRR_BUILD)/build.log 2>&1 || (cat $(LDRR_BUILD)/build.log; exit 1)

test-ldrr: $(LDRR_BIN)
	$(PYTHON) dv/unit/ldrr/cases.py > $(LDRR_BUILD)/cases.txt
	for seed in $(LDRR_SEEDS); do \
		$(LDRR_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			$(LDRR_BUILD)/cases.txt || exit 1; \
	done
	$(coverage_merge)
