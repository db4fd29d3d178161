TESTS += test-harq

HARQ_BUILD := $(BUILD)/harq

# The run takes seconds, so the model compiles without optimization, which cuts its build
# to about a fifth of the time at -O2
HARQ_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O2"

test-harq:
	mkdir -p $(HARQ_BUILD)
	verilator $(SIM_COVERAGE) --binary --timing -j 4 --assert -Wall -Wno-fatal -Wno-UNUSEDSIGNAL \
		--x-assign unique --x-initial unique $(HARQ_OPT) --Mdir $(HARQ_BUILD)/obj \
		--top-module tb_harq rtl/lint.vlt rtl/pkg/sfec_pkg.sv rtl/intf/*.sv \
		-f rtl/common/common.f -f rtl/common/common_sim.f -f rtl/harq/harq.f \
		dv/unit/harq/tb_harq.sv > $(HARQ_BUILD)/build.log 2>&1 \
		|| (cat $(HARQ_BUILD)/build.log; exit 1)
	$(HARQ_BUILD)/obj/Vtb_harq +verilator+rand+reset+2 +verilator+seed+1 $(SIM_COVERAGE_RUN)
	$(coverage_merge)
