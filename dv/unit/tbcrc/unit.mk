TESTS += test-tbcrc

TBCRC_BUILD := $(BUILD)/tbcrc
TBCRC_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-fatal \
	--x-assign unique --x-initial unique $(VERILATOR_OPT) -CFLAGS -std=c++17
TBCRC_SOURCES := rtl/pkg/sfec_pkg.sv rtl/pkg/sfec_tables_pkg.sv -f rtl/common/common.f \
	-f rtl/common/common_sim.f rtl/intf/sfec_desc_if.sv rtl/intf/sfec_cpl_if.sv \
	rtl/intf/sfec_cb_if.sv rtl/intf/sfec_hd_if.sv rtl/intf/sfec_dma_wr_if.sv \
	rtl/intf/sfec_evt_if.sv -f rtl/tbcrc/tbcrc.f dv/unit/tbcrc/tb_tbcrc.sv \
	dv/unit/tbcrc/tb_tbcrc.cpp

# Arguments: case seed, harness seed, harness options
tbcrc_run = SFEC_MODEL_SO=$(SFEC_MODEL_SO) $(PYTHON) dv/unit/tbcrc/gen_cases.py --seed $(1) --jobs 80 \
		--out $(TBCRC_BUILD)/cases$(1).txt && \
	$(TBCRC_BUILD)/obj/Vtb_tbcrc +verilator+rand+reset+2 +verilator+seed+$(2) \
		+cases=$(TBCRC_BUILD)/cases$(1).txt +seed=$(2) $(3)

.PHONY: test-tbcrc

test-tbcrc: $(SFEC_MODEL_SO)
	mkdir -p $(TBCRC_BUILD)
	verilator $(TBCRC_VERILATOR_FLAGS) $(SIM_COVERAGE) --Mdir $(TBCRC_BUILD)/obj --top-module tb_tbcrc \
		$(TBCRC_SOURCES) > $(TBCRC_BUILD)/build.log 2>&1 || (cat $(TBCRC_BUILD)/build.log; exit 1)
	$(call tbcrc_run,1,1,)
	$(call tbcrc_run,2,2,+fast)
	$(call tbcrc_run,3,3,+reset=9000)
	$(call tbcrc_run,4,4,+slow)
	$(call tbcrc_run,5,5,+fast +reset=20000)
	$(coverage_merge)
