TESTS += test-dma

DMA_BUILD := $(BUILD)/dma
DMA_SEEDS := 1 2 3 4 5
DMA_RUN := $(DMA_BUILD)/obj/Vsfec_dma_tb +verilator+rand+reset+2
DMA_VERILATOR_FLAGS := --cc --exe --build -j 4 --assert -Wall -Wno-fatal \
	--output-split 4000 --output-split-cfuncs 400 \
	--x-assign unique --x-initial unique $(VERILATOR_OPT) -CFLAGS -std=c++17

# The overlap probe lets HARQ reads ignore open HARQ writes, and passes only when the
# bound checker stops it.
test-dma:
	mkdir -p $(DMA_BUILD)
	verilator $(DMA_VERILATOR_FLAGS) $(SIM_COVERAGE) --Mdir $(DMA_BUILD)/obj --top-module sfec_dma_tb \
		rtl/pkg/sfec_pkg.sv -f rtl/common/common.f -f rtl/common/common_sim.f \
		rtl/intf/sfec_axi_if.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_dma_wr_if.sv \
		-f rtl/dma/dma.f dv/unit/dma/sfec_dma_tb.sv dv/unit/dma/tb_dma.cpp $(COVERAGE_SOURCES) \
		> $(DMA_BUILD)/build.log 2>&1 || (cat $(DMA_BUILD)/build.log; exit 1)
	for seed in $(DMA_SEEDS); do \
		$(DMA_RUN) +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
	if $(DMA_RUN) +verilator+seed+1 +seed=1 +overlap_probe > $(DMA_BUILD)/probe.log 2>&1; then \
		echo "overlap probe ran to the end"; exit 1; \
	fi
	grep -q "Assertion failed.*HARQ read" $(DMA_BUILD)/probe.log || (tail -5 $(DMA_BUILD)/probe.log; exit 1)
	@echo "overlap probe stopped by the HARQ read-after-write assertion"
	$(coverage_merge)
