PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     ?= build
TOP       := sfec_top

# The file-list script needs only the standard library, and Python started without its site
# packages takes a third less time, which every make run pays several times over
FLIST      = $(PYTHON) -S dv/scripts/flist.py

# Each file list is read once per make run, when it is first used
SIM_FILES   = $(eval SIM_FILES := $$(shell $$(FLIST) rtl/sfec_sim.f))$(SIM_FILES)
ELAB_FILES  = $(eval ELAB_FILES := $$(shell $$(FLIST) --no-checkers rtl/sfec_sim.f))$(ELAB_FILES)

TESTS  :=
BUILDS :=

# Only the evaluation code is optimized. Verilator's construction and coverage set-up
# code compiles without optimization, because at -O2 one of its files took longer than
# the rest of the top-level build.
VERILATOR_OPT := -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

.PHONY: all lint test elab prebuild
all: lint test elab

include dv/unit/model/unit.mk
include $(sort $(filter-out dv/unit/model/unit.mk,$(wildcard dv/unit/*/unit.mk)))
-include dv/tb/top.mk
include dv/tb/reduced.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint.vlt $(SIM_FILES)
	$(SLANG) --top $(TOP) -Weverything -Wno-unused $(SIM_FILES)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	sed 's|build/elab/|$(BUILD)/elab/|' syn/elab.ys > $(BUILD)/elab/elab.ys
	rm -f $(BUILD)/elab/yosys.log
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s $(BUILD)/elab/elab.ys > $(BUILD)/elab/yosys.out 2>&1 || \
	  { tail -20 $(BUILD)/elab/yosys.out; exit 1; }
	grep -q "^End of script" $(BUILD)/elab/yosys.log
	! grep -E "^(Warning:|ERROR)" $(BUILD)/elab/yosys.log | grep -v "Replacing memory"

$(BUILD)/elab/files.f: FORCE
	mkdir -p $(BUILD)/elab
	$(FLIST) --no-checkers rtl/sfec_sim.f > $@

elab: $(BUILD)/elab/files.f

# TESTS
prebuild: $(BUILDS)

test: prebuild
	$(PYTHON) dv/scripts/run_tests.py --logs $(BUILD)/logs $(TESTS)

.PHONY: FORCE
FORCE:

# CONTINUOUS INTEGRATION
# Lint, elaboration, the formal jobs, every test with coverage and every planted fault share
# one runner and its cores (nproc counts only the cores this process may use). The runner
# starts targets in the order given, so the longest go first. Every simulation model of CI is
# compiled through one compiler cache, and the planted-fault copies build with the same
# variables, so a copy recompiles only the C++ that its fault changes. The unit tests whose
# models prebuild does not make start ahead of their planted faults for the same reason, and
# the coverage merge runs after everything else.

# Flags of the top in CI and in every planted-fault copy, which must be the same for a copy
# to find the clean top's objects in the cache. Output groups would put most of the model
# into four large files, each recompiled whole for a fault in any line of it. Verilator's
# DFG optimizer is left out, because its cycle breaking takes half of the top's
# verilation, which every copy repeats. Large functions are split, because GCC at -O2 took
# over a minute on each sequential block of 10,000 lines or more, in the clean build and
# again in every copy whose fault lands in one. Temporaries are not localized, because a
# fault that changes the length of a split function moves its split points, and with them
# the set of temporaries left as members of the root class. Its header then changed, and
# every file of the top missed the cache (M42 recompiled the whole top, M41 two files).
CI_TOPTB_FLAGS := --output-groups 0 -fno-dfg --output-split-cfuncs 2000 -fno-localize
$(MUTANT_ALL) $(MUTANT_SHARES) mutants mutants-cache: export TOPTB_FLAGS = $(CI_TOPTB_FLAGS)

# Every make run of CI and of the planted-fault copies reads the interpreter's own path from
# the environment. A version manager's python3 wrapper cost each make run about 1.5
# processor-seconds in the file-list calls alone, and CI starts about 250 of them.
CI_PYTHON  = $(shell $(PYTHON) -c "import sys; print(sys.executable)")

CI_JOBS  := $(shell nproc)
CI_MAKE  := COVERAGE=1 MUTANT_WARM=
CI_ENV    = OBJCACHE=ccache CCACHE_DIR=$(MUTANT_CACHE) CCACHE_BASEDIR=$(CURDIR) CCACHE_NOHASHDIR=1 \
            CCACHE_MAXSIZE=8G TOPTB_FLAGS="$(CI_TOPTB_FLAGS)" PYTHON=$(CI_PYTHON)
CI_LONG  := elab test-ldcore test-pscl test-dma test-tbcrc test-common lint test-ldrr test-host test-harq \
            $(filter test-top-throughput%,$(TESTS))
CI_FIRST := $(CI_LONG) $(MUTANT_TOP)
CI_ORDER  = $(CI_FIRST) $(filter-out $(CI_FIRST),$(MUTANT_TARGETS) $(FORMAL_TARGETS) $(TESTS))

# The two tops are built first, so that their verilations, which run on one core each, overlap
# the unit builds rather than running alone at the end
CI_BUILDS = $(TOPTB_BIN) $(TOPTB_REDUCED_BIN) $(filter-out $(TOPTB_BIN) $(TOPTB_REDUCED_BIN),$(BUILDS))

.PHONY: ci
ci:
	$(CI_ENV) $(MAKE) --no-print-directory -j $(CI_JOBS) $(CI_MAKE) $(CI_BUILDS)
	$(CI_ENV) $(PYTHON) dv/scripts/run_tests.py --jobs $(CI_JOBS) --timeout 2400 --logs $(BUILD)/logs \
	  --make-args "$(CI_MAKE)" --last coverage-check $(CI_ORDER)

# SYNTHESIS AND LAYOUT (outside CI)
# SFEC_TOP may name a unit, which is then synthesized alone with its interface ports
# at the top. SFEC_LANES sets the engine width of sfec_top, sfec_ldctl and sfec_ldcore,
# and only their build folders carry it. SFEC_PSCL_LANES and SFEC_PSCL_LOG2N set the lanes
# per path and the largest code of sfec_pscl, alone or inside sfec_top.
# SFEC_CORES sets the flow's thread count, and fewer threads cut the memory that detailed
# routing takes. SFEC_PARAMETERS gives other parameters of SFEC_TOP as name and value pairs
# (for example "MaxLog2N 9 Lanes 16"), and the build folder carries them. SFEC_CUT names
# sub-modules of SFEC_TOP, by module or by instance, that are left out, their pins becoming
# ports of the top, and the build folder ends in _no_ and their names without the prefix,
# joined by dashes.
SFEC_TOP        ?= sfec_top
SFEC_LANES      ?= 384
SFEC_PSCL_LANES ?= 64
SFEC_PSCL_LOG2N ?= 10
SFEC_PARAMETERS ?=
SFEC_CUT        ?=
SFEC_CORES      ?= $(shell nproc)
LANE_UNITS       = sfec_top sfec_ldctl sfec_ldcore
SPACE           := $(subst ,, )
PSCL_SIZES       = $(SFEC_PSCL_LANES)_$(SFEC_PSCL_LOG2N)
PSCL_REDUCED     = $(filter-out 64_10,$(PSCL_SIZES))
# sfec_pscl's folder always carries its sizes, and sfec_top's only when they are reduced.
SYN_NAME         = $(SFEC_TOP)$(if $(filter $(SFEC_TOP),$(LANE_UNITS)),_$(SFEC_LANES))$(if \
                   $(filter sfec_pscl,$(SFEC_TOP)),_$(PSCL_SIZES))$(if \
                   $(filter sfec_top,$(SFEC_TOP)),$(if $(PSCL_REDUCED),_$(PSCL_SIZES)))$(if \
                   $(strip $(SFEC_PARAMETERS)),_$(subst $(SPACE),_,$(strip $(SFEC_PARAMETERS))))$(if \
                   $(strip $(SFEC_CUT)),_no_$(subst $(SPACE),-,$(strip $(patsubst sfec_%,%,$(SFEC_CUT)))))
SYN_PARAMS       = $(if $(filter $(SFEC_TOP),$(LANE_UNITS)),Lanes $(SFEC_LANES))$(if \
                   $(filter sfec_pscl,$(SFEC_TOP)),Lanes $(SFEC_PSCL_LANES) MaxLog2N $(SFEC_PSCL_LOG2N))$(if \
                   $(filter sfec_top,$(SFEC_TOP)),$(if $(PSCL_REDUCED), PsclLanes $(SFEC_PSCL_LANES) \
                   PsclMaxLog2N $(SFEC_PSCL_LOG2N))) $(SFEC_PARAMETERS)
SYN_DIR     = $(abspath $(BUILD))/synth/$(SYN_NAME)
FLOW        = $(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              SFEC_ROOT=$(CURDIR) SFEC_TOP=$(SFEC_TOP) SFEC_NAME=$(SYN_NAME) \
              SFEC_FILES=$(SYN_DIR)/files.f SFEC_PARAMS="$(strip $(SYN_PARAMS))" \
              SFEC_CUT="$(strip $(SFEC_CUT))" NUM_CORES=$(SFEC_CORES) WORK_HOME=$(SYN_DIR)

.PHONY: synth layout pnr pnr-report
$(SYN_DIR)/files.f: FORCE
	mkdir -p $(SYN_DIR)
	$(FLIST) --no-checkers rtl/sfec.f | sed 's|^|$(CURDIR)/|' > $@

synth: $(SYN_DIR)/files.f
	$(FLOW) synth
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing

# One layout of SFEC_TOP with the variables above and any flow setting given to make. The old
# corner report goes first, so that a run that stops early leaves none to pass the check.
layout: $(SYN_DIR)/files.f
	rm -f $(SYN_DIR)/reports/asap7/$(SYN_NAME)/base/6_corners.rpt
	$(FLOW)
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/syn/corners.tcl RUN_LOG_NAME_STEM=6_corners
	$(PYTHON) syn/pnr_report.py $(SYN_DIR)

# LAYOUT PIECES
# make pnr lays out every piece of syn/pieces.mk, goes on past a piece that fails, and then
# fails unless every piece is clean. make pnr-<piece> lays out one piece.
include syn/pieces.mk
PNR_PIECES = $(sort $(patsubst PIECE.%,%,$(filter PIECE.%,$(.VARIABLES))))
PNR_DIRS   = $(addprefix $(abspath $(BUILD))/synth/,$(PNR_PIECES))

pnr:
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_PIECES)); \
	  $(PYTHON) syn/pnr_report.py $(PNR_DIRS)

pnr-%:
	$(if $(PIECE.$*),,$(error no layout piece $*))
	$(MAKE) --no-print-directory layout $(PIECE.$*)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_DIRS)

include dv/gate/gate.mk
