TESTS += test-host

HOST_BUILD := build/host
HOST_SOURCES := rtl/pkg/sfec_pkg.sv $(shell cat rtl/common/common.f) rtl/intf/sfec_axil_if.sv \
	rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_dma_wr_if.sv rtl/intf/sfec_desc_if.sv \
	rtl/intf/sfec_cpl_if.sv rtl/intf/sfec_status_if.sv $(shell cat rtl/host/host.f) \
	dv/unit/host/sfec_host_tb.sv

$(HOST_BUILD)/obj/Vsfec_host_tb: $(HOST_SOURCES) dv/unit/host/host_tb.cpp include/sfec_regs.h
	mkdir -p $(HOST_BUILD)
	verilator --cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
		-CFLAGS "-O2 -I$(CURDIR)/include" --Mdir $(HOST_BUILD)/obj --top-module sfec_host_tb \
		$(HOST_SOURCES) dv/unit/host/host_tb.cpp > $(HOST_BUILD)/build.log 2>&1 \
		|| (cat $(HOST_BUILD)/build.log; exit 1)

test-host: $(HOST_BUILD)/obj/Vsfec_host_tb
	$(HOST_BUILD)/obj/Vsfec_host_tb +verilator+rand+reset+2 +verilator+seed+1 +seed=1
