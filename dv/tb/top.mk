# TOP-LEVEL HARNESS
TOPTB_DIR  := $(BUILD)/toptb
TOPTB_BIN  := $(TOPTB_DIR)/obj/Vsfec_top
TOPTB_SRCS := $(wildcard dv/tb/*.cpp)
TOPTB_PROBES := dv/tb/sfec_probe_span.sv dv/tb/sfec_probe_group.sv
TOPTB_DEPS := $(TOPTB_SRCS) $(wildcard dv/tb/*.h) dv/tb/top.vlt include/sfec_regs.h
TOPTB_FLAGS ?=

# Each test runs with its own fixed seed, used for the harness and for the random flop state.
TOPTB_LIST := \
  regs:101 rings-invalid:102 dec-single:103 dec-multi:104 dec-c152:105 dec-qm:106 dec-rv:107 \
  dec-lbrm:108 dec-bg2-short:109 dec-z2:110 dec-z384:111 dec-zsweep:112 harq-b2b:113 invalid:114 \
  err-desc-fetch:115 err-llr-read:116 err-harq-read:117 err-harq-write:118 err-payload-write:119 \
  err-cpl-write:120 poison-sticky:121 reset-alone:122 reset-mid:123 reset-first-access:124 \
  mix-1:125 mix-2:126 mix-3:127 throughput:128 dr1-retx-latency:129 dr1-all-rings:145 dr2-rv3-wrap:130 \
  dr2-e-above-3ncb:131 dr3-packed-rows:132 dr4-packed-error:133 dr5-poison-harq-write:134 \
  dr5-poison-llr-read:135 dr6-unequal-e:136 dr9-early-term:137 rev2-span:138 rev2-own-read:139 \
  rev2-late-payload-error:140 rev2-rep-order:141 mix-errors:142 \
  rev2-payload-error-early:143 throughput-retx:144 \
  pdec-modes:201 pdec-sizes:202 pdec-pc:203 pdec-crc-fail:204 pdec-invalid:205 pdec-err-llr-read:206 \
  pdec-err-payload-write:207 pdec-reset-mid:208 pdec-mix:209 \
  enc-basic:301 enc-zsweep-bg1:302 enc-zsweep-bg2:303 enc-qm:304 enc-rv:305 enc-lbrm:306 \
  enc-multi:307 enc-c152:308 enc-bg2-short:309 enc-crc16:310 enc-invalid:311 enc-err-read:312 \
  enc-err-write:313 enc-reset-mid:314 enc-mix:315 enc-loop:316 enc-cycles:317 enc-bounds:318 \
  penc-a:331 penc-al:332 penc-pbch:333 penc-rnti:334 penc-e:335 penc-invalid:336 \
  penc-err-write:337 penc-reset-mid:338 penc-mix:339 gate:401 enc-cpl-hold:319 \
  cpl-window:146 dr1-all-slots:147

# HARQ poison table order and trimming, and retransmission throughput
TOPTB_LIST += harq-ring-order:146 harq-trim:147 harq-trim-edges:148 harq-split-sticky:149 harq-table-random:153 \
  harq-tag-wrap:154 harq-sticky-order:155 harq-clear-flight:157 harq-payload-error-held:160 harq-payload-error-multi:161 \
  throughput-retx1:150 throughput-z96:151 throughput-combine:152 throughput-z192:156 throughput-stall:158

# Short encode jobs with a watchdog near their clean length, for the planted faults that stall
# the encoder
TOPTB_LIST += enc-short:500

# Register writes back to back on one ring while all four rings have work
TOPTB_LIST += doorbell-storm:159

# Unpacked decodes of all 46 rows
TOPTB_LIST += cycles-46:162

# Every AW of the memory port waiting for W, on each ring
TOPTB_LIST += aw-waits-w:165

# Resets of one cycle in traffic on all four rings, on the case of dr1-all-rings
TOPTB_LIST += reset-one-cycle:166
TOPTB_CASE_reset-one-cycle := dr1-all-rings

# Packed groups closing full, on an incompatible block and after the hold on an idle engine,
# read from the group probe
TOPTB_LIST += dispatch-hold-z96:163 dispatch-hold-z192:164

# Tests that compare every decode span with the cycle model of the order tables, with the base
# graph, rows and iterations of their blocks. The count is taken from the committed tables when
# the test runs.
TOPTB_SPANS_throughput := 1 5 8
TOPTB_SPANS_cycles-46  := 1 46 8
toptb_span_count = $(if $(TOPTB_SPANS_$(1)),count=$$($(PYTHON) rtl/ldctl/gen_order.py rtl/ldctl/sfec_order_pkg.sv \
                   --cycles $(TOPTB_SPANS_$(1))) && )
toptb_span_model = $(if $(TOPTB_SPANS_$(1)),"+span_model=$(TOPTB_SPANS_$(1)) $$count")

TOPTB_NAMES   := $(foreach t,$(TOPTB_LIST),$(firstword $(subst :, ,$(t))))
toptb_case     = $(or $(TOPTB_CASE_$(1)),$(1))
TOPTB_TARGETS := $(addprefix test-top-,$(TOPTB_NAMES))
toptb_seed     = $(lastword $(subst :, ,$(filter $(1):%,$(TOPTB_LIST))))

TESTS  += $(TOPTB_TARGETS)
BUILDS += $(TOPTB_BIN)

# Test targets run in parallel and each depends on the binary, so the build runs under a
# lock and checks again inside it.
ifeq ($(TOPTB_LOCKED),)
$(TOPTB_BIN): $(SIM_FILES) $(TOPTB_PROBES) $(TOPTB_DEPS) $(SFEC_MODEL_LIB)
	@mkdir -p $(TOPTB_DIR)
	flock $(TOPTB_DIR)/build.lock $(MAKE) --no-print-directory TOPTB_LOCKED=1 $@
else
$(TOPTB_BIN): $(SIM_FILES) $(TOPTB_PROBES) $(TOPTB_DEPS) $(SFEC_MODEL_LIB)
	$(VERILATOR) $(SIM_COVERAGE) $(TOPTB_FLAGS) --cc --exe --build -j 4 --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module $(TOP) -Mdir $(TOPTB_DIR)/obj -o Vsfec_top \
	  $(VERILATOR_OPT) -CFLAGS "-std=c++17 -I$(abspath dv/tb) -I$(SFEC_MODEL_INC) -I$(abspath include)" \
	  rtl/lint.vlt dv/tb/top.vlt $(SIM_FILES) $(TOPTB_PROBES) $(COVERAGE_SOURCES) $(abspath $(TOPTB_SRCS)) $(SFEC_MODEL_LIB) > $(TOPTB_DIR)/build.log 2>&1 \
	  || (tail -40 $(TOPTB_DIR)/build.log; false)
endif

.PHONY: $(TOPTB_TARGETS) throughput
$(TOPTB_TARGETS): test-top-%: $(TOPTB_BIN)
	@mkdir -p $(TOPTB_DIR)/$*
	@case=dv/tests/cases/$(call toptb_case,$*).case; out=$(TOPTB_DIR)/$*; gen=dv/tests/ldpc_image.py; \
	case $(call toptb_case,$*) in pdec-*) gen=dv/tests/polar_image.py;; enc-*|penc-*|dr1-all-*|doorbell-storm|gate|aw-waits-w) gen=dv/tests/encode_image.py;; esac; \
	if [ -f $$case ] && ! { [ $$out/manifest.txt -nt $$case ] && [ $$out/manifest.txt -nt $$gen ] && \
	  [ $$out/manifest.txt -nt dv/tests/ldpc_image.py ]; }; then \
	  $(PYTHON) $$gen $$case $$out || exit 1; fi
	$(call toptb_span_count,$*)$(TOPTB_BIN) +test=$* +cases=$(TOPTB_DIR)/$* +seed=$(call toptb_seed,$*) \
	  +verilator+rand+reset+2 +verilator+seed+$(call toptb_seed,$*) $(call toptb_span_model,$*)
	$(coverage_merge)

throughput: test-top-throughput
