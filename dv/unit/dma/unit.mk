TESTS += test-dma

DMA_BUILD := build/dma
DMA_SEEDS := 1 2 3 4 5
DMA_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-fatal \
	--x-assign unique --x-initial unique -CFLAGS -O2 -CFLAGS -std=c++17

test-dma:
	mkdir -p $(DMA_BUILD)
	verilator $(DMA_VERILATOR_FLAGS) --Mdir $(DMA_BUILD)/obj --top-module sfec_dma_tb \
		rtl/pkg/sfec_pkg.sv -f rtl/common/common.f -f rtl/common/common_sim.f \
		rtl/intf/sfec_axi_if.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_dma_wr_if.sv \
		-f rtl/dma/dma.f dv/unit/dma/sfec_dma_tb.sv dv/unit/dma/tb_dma.cpp \
		> $(DMA_BUILD)/build.log 2>&1 || (cat $(DMA_BUILD)/build.log; exit 1)
	for seed in $(DMA_SEEDS); do \
		$(DMA_BUILD)/obj/Vsfec_dma_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			|| exit 1; \
	done
