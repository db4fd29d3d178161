TESTS += test-host

HOST_BUILD := $(BUILD)/host
HOST_SOURCES := $(shell $(FLIST) dv/unit/host/host_tb.f)
HOST_SEEDS := 1 2 3

$(HOST_BUILD)/obj/Vsfec_host_tb: $(HOST_SOURCES) dv/unit/host/host_tb.cpp include/sfec_regs.h
	mkdir -p $(HOST_BUILD)
	verilator $(SIM_COVERAGE) --cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
		$(VERILATOR_OPT) -CFLAGS "-I$(CURDIR)/include" --Mdir $(HOST_BUILD)/obj --top-module sfec_host_tb \
		$(HOST_SOURCES) dv/unit/host/host_tb.cpp > $(HOST_BUILD)/build.log 2>&1 \
		|| (cat $(HOST_BUILD)/build.log; exit 1)

test-host: $(HOST_BUILD)/obj/Vsfec_host_tb
	for seed in $(HOST_SEEDS); do \
		$(HOST_BUILD)/obj/Vsfec_host_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			> $(HOST_BUILD)/run_$$seed.log 2>&1 || { tail -30 $(HOST_BUILD)/run_$$seed.log; exit 1; }; \
		tail -1 $(HOST_BUILD)/run_$$seed.log; \
	done
	$(coverage_merge)
