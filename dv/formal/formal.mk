# FORMAL
# Each .sby job proves the properties of its wrappers. The same wrappers run in Verilator
# under random stimulus, where their concurrent assertions are checked.
FORMAL_DIR  := $(BUILD)/formal
FORMAL_JOBS := fifo dma_read
FORMAL_SIMS := fifo3 fifo4 skid ram_fifo dma_read

FORMAL_FIFO_FILES := rtl/common/sfec_ram_1r1w.sv rtl/common/sfec_fifo.sv rtl/common/sfec_skid.sv \
  rtl/common/sfec_ram_fifo.sv dv/formal/sfec_fifo_formal.sv
FORMAL_SIM_fifo3    := -GDesign='"fifo"' -GDepth=3 $(FORMAL_FIFO_FILES)
FORMAL_SIM_fifo4    := -GDesign='"fifo"' -GDepth=4 $(FORMAL_FIFO_FILES)
FORMAL_SIM_skid     := -GDesign='"skid"' -GDepth=2 $(FORMAL_FIFO_FILES)
FORMAL_SIM_ram_fifo := -GDesign='"ram_fifo"' -GDepth=4 -GCapacity=7 -GMaxWait=2 $(FORMAL_FIFO_FILES)
FORMAL_SIM_dma_read := rtl/pkg/sfec_pkg.sv rtl/common/sfec_ram_1r1w.sv rtl/common/sfec_skid.sv \
  rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv \
  rtl/common/macros/fakeregfile_32x46.sv rtl/dma/sfec_dma_arbiter.sv rtl/dma/sfec_dma_read.sv \
  dv/formal/sfec_dma_read_formal.sv

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

formal: $(addprefix formal-,$(FORMAL_JOBS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

# sby fails on a counterexample, an undecided proof and its own time-out alike
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	cd dv/formal && sby -f --prefix $(abspath $(FORMAL_DIR))/$* $*.sby > $(abspath $(FORMAL_DIR))/$*.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*.log; exit 1; }
	@grep -E "DONE|summary: (engine|successful)" $(FORMAL_DIR)/$*.log

$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%:
	@mkdir -p $(FORMAL_DIR)/sim-$*
	$(VERILATOR) --cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique \
	  --x-initial unique --prefix Vformal --top-module $(if $(filter dma_read,$*),sfec_dma_read_formal,sfec_fifo_formal) \
	  -Mdir $(FORMAL_DIR)/sim-$* -o Vformal -CFLAGS -O2 $(FORMAL_SIM_$*) \
	  $(abspath dv/formal/formal_sim.cpp) > $(FORMAL_DIR)/sim-$*/build.log 2>&1 \
	  || { tail -30 $(FORMAL_DIR)/sim-$*/build.log; exit 1; }
	$(FORMAL_DIR)/sim-$*/Vformal +verilator+rand+reset+2 +verilator+seed+1 +seed=1
