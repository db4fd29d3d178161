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
GATE_MACROS   = $(shell $(FLIST) rtl/common/common_sim.f)
GATE_JOBS    ?= 2

.PHONY: gate-test gate-reset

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
