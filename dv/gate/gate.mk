# GATE-LEVEL TESTS (outside CI)
# GATE_NETLIST names the synthesized sfec_top of the same SFEC_LANES, SFEC_PSCL_LANES and
# SFEC_PSCL_LOG2N. Both targets read it with the cells of the flow's ASAP7 library and the
# macro models in rtl/common/macros.
GATE_NETLIST ?= $(abspath $(BUILD))/synth/$(SYN_NAME)/results/asap7/$(SYN_NAME)/base/1_2_yosys.v
GATE_DIR     := $(BUILD)/gate
GATE_BIN     := $(GATE_DIR)/obj/Vsfec_top
GATE_CASE    := dv/tests/cases/gate.case
GATE_CELLS    = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_,AO_RVT_TT_201020.v \
                INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GATE_MACROS   = $(shell $(FLIST) rtl/common/common_sim.f)
GATE_JOBS    ?= 2
# The harness gives the reference model the sizes that sized the build
GATE_SIZE_ARGS = +lanes=$(SFEC_LANES) +pscl_lanes=$(SFEC_PSCL_LANES) +pscl_max_log2n=$(SFEC_PSCL_LOG2N)

.PHONY: gate-test gate-reset gate-rtl

# THE SAME TEST ON THE RTL
# The top is built at the netlist's sizes with its checkers, so a reduced top is shown to work
# before its netlist exists
GATE_RTL_SIZES := $(SFEC_LANES)_$(PSCL_SIZES)

gate-rtl: $(call toptb_sized,$(GATE_RTL_SIZES))
	$(call toptb_gate,$(GATE_RTL_SIZES))

# HARNESS ON THE NETLIST
# The netlist holds no checkers, so the harness and the reference model do all the checking.
# Verilator is two-state, so each cell is taken as the function that the flow's Liberty files
# give it, read by Yosys. On the netlist of sfec_host the Verilog cell models gave 3.5 times
# the C++ and a third more Verilator memory.
# Even so, a netlist in one piece needs about 18 kB of Verilator memory per cell, so every
# kept module of GATE_BLOCK_CELLS cells or more is verilated on its own (--hierarchical).
# Escaped names are made plain first, because Verilator's wrappers for those blocks print port
# names unescaped, and every module gets its own file, so that each block reads only its own
# subtree through -y. Verilator hashes a module name of about 150 characters or more and then
# looks for a file of the hashed name, so longer names are cut and given a hash of their own.
GATE_LIBERTY  = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz \
                INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
                SEQ_RVT_TT_nldm_220123.lib)
GATE_SPLIT   := $(GATE_DIR)/netlist
GATE_BLOCK_CELLS ?= 5000
GATE_NAME_LENGTH := 96
GATE_OPT     ?= -O0

$(GATE_DIR)/cells.v:
	@mkdir -p $(GATE_DIR)
	$(YOSYS) -q -p "$(foreach lib,$(GATE_LIBERTY),read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@"

$(GATE_SPLIT)/sfec_top.v: $(GATE_NETLIST)
	rm -rf $(GATE_SPLIT)
	@mkdir -p $(GATE_SPLIT)
	perl -MDigest::MD5=md5_hex -pe 's/\\(\S+)/my $$n = $$1; $$n =~ s{([^A-Za-z0-9_])}{sprintf("_%02x_", ord($$1))}ge; $$n/ge;' \
	  -e 's/\b([A-Za-z_]\w{$(GATE_NAME_LENGTH),})/substr($$1, 0, 60) . "_h" . substr(md5_hex($$1), 0, 10)/ge' $< | \
	  awk '/^module /{name = $$2; sub(/\(.*/, "", name); file = "$(GATE_SPLIT)/" name ".v"} \
	       file {print > file} /^endmodule/ {close(file); file = ""}'
	test -f $@

$(GATE_DIR)/blocks.vlt: $(GATE_SPLIT)/sfec_top.v
	( echo '`verilator_config'; for file in $(GATE_SPLIT)/*.v; do \
	    cells=$$(grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' $$file); name=$$(basename $$file .v); \
	    if [ $$name != sfec_top ] && [ $$cells -ge $(GATE_BLOCK_CELLS) ]; then \
	      echo "hier_block -module \"$$name\""; fi; done ) > $@

# The first pass only plans the blocks. Verilator hands every block the top's file list, so
# each block would parse the whole netlist again (7 GB and several minutes a block). The
# pass therefore runs with its block launches turned into no-ops, the top's file is taken
# out of the blocks' argument files, and the plan's makefile then verilates the blocks one
# at a time, each reading only its own subtree through -y, and compiles with GATE_JOBS jobs.
GATE_PLAN    := $(GATE_DIR)/obj/Vsfec_top_hier.mk

$(GATE_BIN): $(GATE_DIR)/cells.v $(GATE_DIR)/blocks.vlt $(GATE_MACROS) $(TOPTB_DEPS) $(SFEC_MODEL_LIB)
	rm -rf $(GATE_DIR)/obj
	MAKEFLAGS="-- VM_HIER_VERILATOR=true" $(VERILATOR) --cc --exe --hierarchical -j 1 -Wno-fatal -Wno-lint \
	  -Wno-style --x-assign unique --x-initial unique --top-module sfec_top -Mdir $(GATE_DIR)/obj -o Vsfec_top \
	  -CFLAGS "-std=c++17 -I$(abspath dv/tb) -I$(SFEC_MODEL_INC) -I$(abspath include)" \
	  $(GATE_DIR)/blocks.vlt $(GATE_DIR)/cells.v $(GATE_MACROS) -y $(GATE_SPLIT) $(GATE_SPLIT)/sfec_top.v \
	  $(abspath $(TOPTB_SRCS)) $(SFEC_MODEL_LIB) > $(GATE_DIR)/build.log 2>&1 || (tail -40 $(GATE_DIR)/build.log; false)
	for file in $(GATE_DIR)/obj/*__hierMkArgs.f; do \
	  case $$file in */Vsfec_top__hierMkArgs.f) ;; *) sed -i '\|netlist/sfec_top\.v$$|d' $$file ;; esac; done
	$(MAKE) -C $(GATE_DIR)/obj -f $(notdir $(GATE_PLAN)) hier_verilation -j 1 >> $(GATE_DIR)/build.log 2>&1 \
	  || (tail -40 $(GATE_DIR)/build.log; false)
	$(MAKE) -C $(GATE_DIR)/obj -f $(notdir $(GATE_PLAN)) hier_build -j $(GATE_JOBS) OPT_FAST=$(GATE_OPT) \
	  OPT_SLOW=$(GATE_OPT) OPT_GLOBAL=$(GATE_OPT) >> $(GATE_DIR)/build.log 2>&1 || (tail -40 $(GATE_DIR)/build.log; false)

gate-test: $(GATE_BIN)
	@mkdir -p $(GATE_DIR)/cases
	$(PYTHON) dv/tests/encode_image.py $(GATE_CASE) $(GATE_DIR)/cases
	$(GATE_BIN) +test=gate +cases=$(GATE_DIR)/cases +seed=401 $(GATE_SIZE_ARGS) +verilator+rand+reset+2 \
	  +verilator+seed+401

# RESET FROM X
# Icarus keeps every flop and RAM word at X until the design sets it. Its elaboration needs
# about 11 kB per cell.
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 -o $(GATE_DIR)/reset.vvp -s sfec_gate_reset_tb dv/gate/sfec_gate_reset_tb.sv \
	  $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) > $(GATE_DIR)/reset_build.log 2>&1 \
	  || (tail -40 $(GATE_DIR)/reset_build.log; false)
	vvp -n $(GATE_DIR)/reset.vvp | tee $(GATE_DIR)/reset.log
	grep -q "^PASS gate-level reset" $(GATE_DIR)/reset.log
