LDCORE_DIR := dv/unit/ldcore
LDCORE_BUILD := $(BUILD)/ldcore
LDCORE_TABLES = rtl/pkg/sfec_tables_pkg.sv
LDCORE_RTL = rtl/pkg/sfec_pkg.sv $(LDCORE_TABLES) \
  $(shell $(FLIST) rtl/common/common.f) \
  $(shell $(FLIST) rtl/common/common_sim.f) \
  rtl/intf/sfec_llr_if.sv rtl/intf/sfec_hd_if.sv rtl/intf/sfec_status_if.sv \
  $(shell $(FLIST) rtl/ldctl/ldctl.f) \
  $(shell $(FLIST) rtl/ldcore/ldcore.f) \
  $(LDCORE_DIR)/sfec_ldcore_tb.sv
LDCORE_VLT = $(LDCORE_DIR)/ldcore.vlt
LDCORE_VFLAGS = --cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  --top-module sfec_ldcore_tb --output-split 20000 --output-split-cfuncs 2000 --unroll-count 8 $(VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(SFEC_MODEL_INC)" -LDFLAGS "$(SFEC_MODEL_LIB)"
LDCORE_RUN = +verilator+rand+reset+2 +verilator+seed+7

TESTS += test-ldcore
BUILDS += $(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_BUILD)/lanes384/Vsfec_ldcore_tb

.PHONY: test-ldcore

$(LDCORE_BUILD)/lanes%/Vsfec_ldcore_tb: $(LDCORE_RTL) $(LDCORE_DIR)/tb_ldcore.cpp $(SFEC_MODEL_LIB)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(LDCORE_VFLAGS) $(SIM_COVERAGE) -GLanes=$* -Mdir $(dir $@) -o Vsfec_ldcore_tb $(LDCORE_VLT) \
	  $(LDCORE_RTL) $(LDCORE_DIR)/tb_ldcore.cpp > $(dir $@)/build.log 2>&1 || \
	  { tail -30 $(dir $@)/build.log; exit 1; }

$(LDCORE_BUILD)/%.cases: $(LDCORE_DIR)/%.spec $(LDCORE_DIR)/gen_cases.py dv/tests/ldpc_image.py
	@mkdir -p $(dir $@)
	$(PYTHON) $(LDCORE_DIR)/gen_cases.py $< $@

# The 384-lane model is built after the 128-lane runs, so that a planted fault they catch
# costs one build. CI builds both beforehand. The third and fourth runs hold the hard
# decisions back so long that read-outs wait for lanes of the output buffer that are still
# draining. The fourth fails unless a read-out passes over such a segment and a bank loads
# while four committed blocks wait. Each run also fails unless every kind of group in its
# cases (Z = 2, Z = 384, packed two, packed four) has bypassed reads at all four distances.
# The narrow and wide runs need a read held back because a running segment lacks the
# writing row, and every run needs a bypass from the last row of an iteration into row 0.
LDCORE_NARROW_EXPECT = --expect-bypass=z2,two,four --expect-skip-wait --expect-wrap
test-ldcore: $(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb \
    $(LDCORE_BUILD)/narrow.cases $(LDCORE_BUILD)/drain.cases $(LDCORE_BUILD)/wide.cases \
    $(LDCORE_BUILD)/throughput.cases
	$(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/narrow.cases \
	  --gap=0.2 --stall=0.3 --seed=3 $(LDCORE_NARROW_EXPECT)
	$(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/narrow.cases \
	  --gap=0.3 --stall=0.5 --seed=4 --reset-at=7001 $(LDCORE_NARROW_EXPECT)
	$(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/narrow.cases \
	  --gap=0 --stall=0.97 --seed=6 $(LDCORE_NARROW_EXPECT)
	$(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/drain.cases \
	  --gap=0 --stall=0.97 --seed=6 --expect-pass-over --expect-full-load --expect-bypass=four --expect-wrap
	$(MAKE) --no-print-directory $(LDCORE_BUILD)/lanes384/Vsfec_ldcore_tb
	$(LDCORE_BUILD)/lanes384/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/wide.cases \
	  --gap=0.1 --stall=0.2 --seed=5 --expect-bypass=z2,z384,two,four --expect-skip-wait --expect-wrap
	$(LDCORE_BUILD)/lanes384/Vsfec_ldcore_tb $(LDCORE_RUN) --cases=$(LDCORE_BUILD)/throughput.cases \
	  --measure --seed=9 --expect-bypass=z384 --expect-wrap
	$(coverage_merge)
