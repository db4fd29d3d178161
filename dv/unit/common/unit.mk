TESTS += test-common

COMMON_BUILD := $(BUILD)/common
COMMON_VERILATOR_FLAGS := --binary --timing -j 4 --assert -Wall -Wno-fatal \
	--x-assign unique --x-initial unique $(VERILATOR_OPT)

test-common:
	mkdir -p $(COMMON_BUILD)
	python3 dv/unit/common/crc_vectors.py > $(COMMON_BUILD)/crc_vectors.txt
	verilator $(COMMON_VERILATOR_FLAGS) $(SIM_COVERAGE) --Mdir $(COMMON_BUILD)/obj --top-module tb_common \
		rtl/pkg/sfec_pkg.sv -f rtl/common/common.f -f rtl/common/common_sim.f \
		dv/unit/common/tb_common.sv dv/unit/common/ref_common.cpp > $(COMMON_BUILD)/build.log 2>&1 \
		|| (cat $(COMMON_BUILD)/build.log; exit 1)
	$(COMMON_BUILD)/obj/Vtb_common +verilator+rand+reset+2 +verilator+seed+1 $(SIM_COVERAGE_RUN) \
		+vectors=$(COMMON_BUILD)/crc_vectors.txt
	$(coverage_merge)
