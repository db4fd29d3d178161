# GATE-LEVEL TESTS (outside CI)
# GATE_NETLIST names the synthesized sfec_top of the same SFEC_LANES, SFEC_PSCL_LANES and
# SFEC_PSCL_LOG2N. Both targets read it with the ASAP7 cell models of the flow and the macro
# models in rtl/common/macros.
GATE_NETLIST ?= $(abspath $(BUILD))/synth/$(SYN_NAME)/results/asap7/$(SYN_NAME)/base/1_2_yosys.v
GATE_DIR     := $(BUILD)/gate
GATE_BIN     := $(GATE_DIR)/obj/Vsfec_top
GATE_CASE    := dv/tests/cases/gate.case
GATE_CELLS    = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_,AO_RVT_TT_201020.v \
                INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GATE_MACROS  := $(shell $(PYTHON) dv/scripts/flist.py rtl/common/common_sim.f)
GATE_JOBS    ?= 2

.PHONY: gate-test gate-reset gate-rtl

# THE SAME TEST ON THE RTL
# The top is built at the netlist's sizes with its checkers, so a reduced top is shown to work
# before its netlist exists. The flags are those of CI, which keep the compile short.
GATE_RTL_DIR  := $(BUILD)/gate_rtl/$(SFEC_LANES)_$(PSCL_SIZES)
GATE_RTL_BIN  := $(GATE_RTL_DIR)/obj/Vsfec_top
GATE_RTL_SIZE := -GLanes=$(SFEC_LANES) -GPsclLanes=$(SFEC_PSCL_LANES) -GPsclMaxLog2N=$(SFEC_PSCL_LOG2N)

$(GATE_RTL_BIN): $(SIM_FILES) $(TOPTB_DEPS) $(SFEC_MODEL_LIB)
	@mkdir -p $(GATE_RTL_DIR)
	$(VERILATOR) $(GATE_RTL_SIZE) $(CI_TOPTB_FLAGS) --cc --exe --build -j $(GATE_JOBS) --assert -Wall -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module $(TOP) -Mdir $(GATE_RTL_DIR)/obj -o Vsfec_top \
	  $(VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(abspath dv/tb) -I$(SFEC_MODEL_INC) -I$(abspath include)" \
	  rtl/lint.vlt $(SIM_FILES) $(abspath $(TOPTB_SRCS)) $(SFEC_MODEL_LIB) > $(GATE_RTL_DIR)/build.log 2>&1 \
	  || (tail -40 $(GATE_RTL_DIR)/build.log; false)

gate-rtl: $(GATE_RTL_BIN)
	@mkdir -p $(GATE_RTL_DIR)/cases
	$(PYTHON) dv/tests/encode_image.py $(GATE_CASE) $(GATE_RTL_DIR)/cases
	$(GATE_RTL_BIN) +test=gate +cases=$(GATE_RTL_DIR)/cases +seed=401 +verilator+rand+reset+2 +verilator+seed+401

# HARNESS ON THE NETLIST
# The netlist holds no checkers, so the harness and the reference model do all the checking.
# The cell models' specify blocks are ignored by Verilator, and their UDP tables are supported.
$(GATE_BIN): $(GATE_NETLIST) $(TOPTB_DEPS) $(SFEC_MODEL_LIB)
	@mkdir -p $(GATE_DIR)
	$(VERILATOR) --cc --exe --build -j $(GATE_JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique --top-module sfec_top -Mdir $(GATE_DIR)/obj -o Vsfec_top \
	  -CFLAGS "-std=c++17 -I$(abspath dv/tb) -I$(SFEC_MODEL_INC) -I$(abspath include)" \
	  $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) $(abspath $(TOPTB_SRCS)) $(SFEC_MODEL_LIB) \
	  > $(GATE_DIR)/build.log 2>&1 || (tail -40 $(GATE_DIR)/build.log; false)

gate-test: $(GATE_BIN)
	@mkdir -p $(GATE_DIR)/cases
	$(PYTHON) dv/tests/encode_image.py $(GATE_CASE) $(GATE_DIR)/cases
	$(GATE_BIN) +test=gate +cases=$(GATE_DIR)/cases +seed=401 +verilator+rand+reset+2 +verilator+seed+401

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
