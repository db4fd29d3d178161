# FORMAL
# Each .sby job proves the properties of its wrapper. The same wrappers run in Verilator
# under random stimulus, where their concurrent assertions are checked.
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT := 900
FORMAL_JOBS    := fifo dma_read host_fetch host_cpl harq m33 m57 m62
FORMAL_SIMS    := fifo3 fifo4 skid ram_fifo ram_fifo_write_behind dma_read host_fetch host_cpl harq
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_JOBS)) formal-sim

FORMAL_FIFO_FILES := rtl/common/sfec_ram_1r1w.sv rtl/common/sfec_fifo.sv rtl/common/sfec_skid.sv \
  rtl/common/sfec_ram_fifo.sv dv/formal/sfec_fifo_formal.sv
FORMAL_HOST_FILES := rtl/pkg/sfec_pkg.sv rtl/host/sfec_host_pkg.sv rtl/intf/sfec_dma_rd_if.sv \
  rtl/intf/sfec_dma_wr_if.sv rtl/intf/sfec_desc_if.sv rtl/intf/sfec_cpl_if.sv \
  rtl/common/sfec_fifo.sv rtl/common/sfec_ram_1r1w.sv rtl/common/macros/fakeregfile_128x64.sv \
  rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv \
  rtl/host/sfec_host_queue.sv rtl/host/sfec_host_fetch.sv rtl/host/sfec_host_cpl.sv
FORMAL_SIM_fifo3      := -GDesign='"fifo"' -GDepth=3 $(FORMAL_FIFO_FILES)
FORMAL_SIM_fifo4      := -GDesign='"fifo"' -GDepth=4 $(FORMAL_FIFO_FILES)
FORMAL_SIM_skid       := -GDesign='"skid"' -GDepth=2 $(FORMAL_FIFO_FILES)
FORMAL_SIM_ram_fifo   := -GDesign='"ram_fifo"' -GDepth=4 -GCapacity=7 -GMaxWait=2 $(FORMAL_FIFO_FILES)
FORMAL_SIM_ram_fifo_write_behind := -GDesign='"ram_fifo"' -GDepth=4 -GCapacity=7 -GMaxWait=2 \
  -GWriteBehind=1 $(FORMAL_FIFO_FILES)
FORMAL_SIM_dma_read   := rtl/pkg/sfec_pkg.sv rtl/common/sfec_ram_1r1w.sv rtl/common/sfec_ram_1r1w_group.sv \
  rtl/common/sfec_skid.sv \
  rtl/common/macros/fakeregfile_128x64.sv rtl/common/macros/fakeregfile_64x64.sv \
  rtl/common/macros/fakeregfile_32x46.sv rtl/dma/sfec_dma_arbiter.sv rtl/dma/sfec_dma_read.sv \
  dv/formal/sfec_dma_read_formal.sv
FORMAL_SIM_host_fetch := $(FORMAL_HOST_FILES) dv/formal/sfec_formal_start.sv dv/formal/sfec_host_fetch_formal.sv
FORMAL_SIM_host_cpl   := $(FORMAL_HOST_FILES) dv/formal/sfec_formal_start.sv dv/formal/sfec_host_cpl_formal.sv
FORMAL_SIM_harq       := rtl/pkg/sfec_pkg.sv rtl/harq/sfec_harq_pkg.sv rtl/intf/sfec_cb_if.sv \
  rtl/intf/sfec_llr_if.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_dma_wr_if.sv \
  rtl/intf/sfec_evt_if.sv rtl/intf/sfec_status_if.sv rtl/common/sfec_fifo.sv rtl/common/sfec_skid.sv \
  rtl/common/sfec_ram_1r1w.sv rtl/common/sfec_ram_1r1w_group.sv \
  rtl/common/sfec_ram_1r1w_grouped.sv rtl/common/macros/fakeregfile_128x64.sv \
  rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_32x46.sv \
  rtl/common/sfec_ram_fifo.sv rtl/common/sfec_burst_split.sv rtl/harq/sfec_harq_front.sv \
  rtl/harq/sfec_harq_merge.sv rtl/harq/sfec_harq_reader.sv rtl/harq/sfec_harq_writer.sv \
  rtl/harq/sfec_harq_track.sv rtl/harq/sfec_harq.sv dv/formal/sfec_harq_formal.sv

FORMAL_TOP_fifo3      := sfec_fifo_formal
FORMAL_TOP_fifo4      := sfec_fifo_formal
FORMAL_TOP_skid       := sfec_fifo_formal
FORMAL_TOP_ram_fifo   := sfec_fifo_formal
FORMAL_TOP_ram_fifo_write_behind := sfec_fifo_formal
FORMAL_TOP_dma_read   := sfec_dma_read_formal
FORMAL_TOP_host_fetch := sfec_host_fetch_formal
FORMAL_TOP_host_cpl   := sfec_host_cpl_formal
FORMAL_TOP_harq       := sfec_harq_formal

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_JOBS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

formal: $(FORMAL_TARGETS)

# sby fails on a counterexample, an undecided proof and a time-out alike
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(FORMAL_DIR))/$* $*.sby \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1 \
	  || { grep -E "summary|DONE|ERROR" $(abspath $(FORMAL_DIR))/$*.log; exit 1; }
	@grep -E "DONE|summary: (engine|successful)" $(FORMAL_DIR)/$*.log

# The M33 job reads a copy of the merge with the planted fault applied and its module renamed
formal-m33: $(FORMAL_DIR)/sfec_harq_merge_m33.sv
formal-m33: export M33_SOURCE = $(abspath $(FORMAL_DIR))/sfec_harq_merge_m33.sv

$(FORMAL_DIR)/sfec_harq_merge_m33.sv: dv/mutants/mutants.tsv rtl/harq/sfec_harq_merge.sv dv/formal/planted_copy.py
	@mkdir -p $(FORMAL_DIR)
	python3 dv/formal/planted_copy.py M33 $@

# The M57 job reads the scheduler beside a copy with the planted fault applied and renamed
formal-m57: $(FORMAL_DIR)/sfec_ldctl_sched_m57.sv
formal-m57: export M57_SOURCE = $(abspath $(FORMAL_DIR))/sfec_ldctl_sched_m57.sv

$(FORMAL_DIR)/sfec_ldctl_sched_m57.sv: dv/mutants/mutants.tsv rtl/ldctl/sfec_ldctl_sched.sv dv/formal/planted_copy.py
	@mkdir -p $(FORMAL_DIR)
	python3 dv/formal/planted_copy.py M57 $@

# The M62 job reads the dispatch beside a copy with the planted fault applied and renamed
formal-m62: $(FORMAL_DIR)/sfec_ldctl_dispatch_m62.sv
formal-m62: export M62_SOURCE = $(abspath $(FORMAL_DIR))/sfec_ldctl_dispatch_m62.sv

$(FORMAL_DIR)/sfec_ldctl_dispatch_m62.sv: dv/mutants/mutants.tsv rtl/ldctl/sfec_ldctl_dispatch.sv dv/formal/planted_copy.py
	@mkdir -p $(FORMAL_DIR)
	python3 dv/formal/planted_copy.py M62 $@

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIMS))

$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%:
	@mkdir -p $(FORMAL_DIR)/sim-$*
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wall -Wno-fatal --x-assign unique \
	  --x-initial unique --prefix Vformal --top-module $(FORMAL_TOP_$*) \
	  -Mdir $(FORMAL_DIR)/sim-$* -o Vformal $(VERILATOR_OPT) $(FORMAL_SIM_$*) \
	  $(abspath dv/formal/formal_sim.cpp) > $(FORMAL_DIR)/sim-$*/build.log 2>&1 \
	  || { tail -30 $(FORMAL_DIR)/sim-$*/build.log; exit 1; }
	$(FORMAL_DIR)/sim-$*/Vformal +verilator+rand+reset+2 +verilator+seed+1 +seed=1
