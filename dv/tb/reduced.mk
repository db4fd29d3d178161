# TOP-LEVEL HARNESS AT OTHER SIZES
# The folder name gives Lanes, PsclLanes and PsclMaxLog2N, joined by underscores. The top keeps
# its checkers and is built with the flags of CI.
toptb_sized   = $(BUILD)/toptb_$(1)/obj/Vsfec_top
toptb_size    = $(word $(1),$(subst _, ,$(2)))
toptb_params  = -GLanes=$(call toptb_size,1,$(1)) -GPsclLanes=$(call toptb_size,2,$(1)) \
                -GPsclMaxLog2N=$(call toptb_size,3,$(1))

# The harness gives the reference model the sizes that sized the build
toptb_size_args = +lanes=$(call toptb_size,1,$(1)) +pscl_lanes=$(call toptb_size,2,$(1)) \
                  +pscl_max_log2n=$(call toptb_size,3,$(1))

# Rebuilt when COVERAGE changes, like the models that the coverage rules list
$(BUILD)/toptb_%/obj/Vsfec_top: $(SIM_FILES) $(TOPTB_DEPS) $(SFEC_MODEL_LIB) $(BUILD)/coverage.mode
	@mkdir -p $(BUILD)/toptb_$*
	$(VERILATOR) $(call toptb_params,$*) $(SIM_COVERAGE) $(CI_TOPTB_FLAGS) --cc --exe --build -j 4 --assert -Wall \
	  -Wno-fatal --x-assign unique --x-initial unique --top-module $(TOP) -Mdir $(BUILD)/toptb_$*/obj -o Vsfec_top \
	  $(VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(abspath dv/tb) -I$(SFEC_MODEL_INC) -I$(abspath include)" \
	  rtl/lint.vlt $(SIM_FILES) $(abspath $(TOPTB_SRCS)) $(SFEC_MODEL_LIB) > $(BUILD)/toptb_$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/toptb_$*/build.log; false)

# The test gate on the top of the sizes in $(1)
define toptb_gate
@mkdir -p $(BUILD)/toptb_$(1)/gate
$(PYTHON) dv/tests/encode_image.py dv/tests/cases/gate.case $(BUILD)/toptb_$(1)/gate
$(call toptb_sized,$(1)) +test=gate +cases=$(BUILD)/toptb_$(1)/gate +seed=401 $(call toptb_size_args,$(1)) \
  +verilator+rand+reset+2 +verilator+seed+401
endef

# THE REDUCED TOP IN CI
# The sizes of the reduced top that is synthesized and run at gate level, where Z above the lanes and N
# above the list decoder's largest code are turned away
TOPTB_REDUCED     := 32_16_8
TOPTB_REDUCED_BIN := $(call toptb_sized,$(TOPTB_REDUCED))

TESTS  += test-top-reduced
BUILDS += $(TOPTB_REDUCED_BIN)

.PHONY: test-top-reduced
test-top-reduced: $(TOPTB_REDUCED_BIN)
	$(call toptb_gate,$(TOPTB_REDUCED))
	$(coverage_merge)
