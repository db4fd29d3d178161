# COVERAGE
# COVERAGE=1 builds every simulation model with line and branch coverage in its normal build
# folder. Each test target writes the points of all its runs to $(COVERAGE_DIR)/<target>.dat.
COVERAGE     ?=
COVERAGE_DIR := $(abspath $(BUILD))/coverage
COVERAGE_ON  := $(filter 1,$(COVERAGE))

# The cover points of the test plan, bound into the top-level build and into the DMA's and
# the list decoder's own. Their paths stay relative, because Verilator writes each point's
# file name into the model, and an absolute path would differ in every planted-fault copy
# and cost it a recompile of those files.
COVERAGE_DMA_POINTS  := dv/coverage/sfec_cover_dma_read.sv dv/coverage/sfec_cover_dma_unit.sv
COVERAGE_PSCL_POINTS := $(wildcard dv/coverage/sfec_cover_pscl_*.sv)
COVERAGE_POINTS      := $(filter-out %_unit.sv,$(wildcard dv/coverage/sfec_cover_*.sv))

# Tests that simulate no RTL write no data
COVERAGE_TESTS = $(filter-out test-model test-model-encode test-tables,$(TESTS))

# The planted-fault runner strips MAKEFLAGS and passes the caller's variables on its own
# command line, so COVERAGE stays out of the environment.
unexport COVERAGE

ifneq ($(COVERAGE_ON),)
SIM_COVERAGE     := --coverage-line --coverage-user
SIM_COVERAGE_RUN  = +verilator+coverage+file+$(COVERAGE_DIR)/$@/run.dat
$(TOPTB_BIN): COVERAGE_SOURCES = $(COVERAGE_POINTS)
$(PSCL_BIN): COVERAGE_SOURCES = $(COVERAGE_PSCL_POINTS)
test-dma: COVERAGE_SOURCES = $(COVERAGE_DMA_POINTS)
$(TOPTB_BIN): $(COVERAGE_POINTS)
$(PSCL_BIN): $(COVERAGE_PSCL_POINTS)
$(COVERAGE_TESTS): export SFEC_COVERAGE_DIR = $(COVERAGE_DIR)/$@
coverage_merge = set -- $(COVERAGE_DIR)/$@/*.dat; if [ $$\# -eq 1 ]; then mv $$1 $(COVERAGE_DIR)/$@.dat; \
  else verilator_coverage --write $(COVERAGE_DIR)/$@.dat $$@; fi && rm -rf $(COVERAGE_DIR)/$@
else
coverage_merge = true
endif

# Models built by file targets rebuild when COVERAGE changes. The mode file is rewritten
# only when it differs, so that parallel test runs leave it alone.
COVERAGE_MODE   := $(BUILD)/coverage.mode
COVERAGE_MODELS := $(TOPTB_BIN) $(HOST_BUILD)/obj/Vsfec_host_tb $(LDRR_BIN) $(PSCL_BIN) \
                   $(LDCORE_BUILD)/lanes128/Vsfec_ldcore_tb $(LDCORE_BUILD)/lanes384/Vsfec_ldcore_tb
$(COVERAGE_MODELS): $(COVERAGE_MODE)

$(COVERAGE_MODE): FORCE
	@mkdir -p $(dir $@)
	@[ "`cat $@ 2>/dev/null`" = "$(if $(COVERAGE_ON),coverage,plain)" ] || \
	  echo "$(if $(COVERAGE_ON),coverage,plain)" > $@

# Each test starts from an empty folder of its own
COVERAGE_CLEAR := $(addprefix coverage-clear-,$(COVERAGE_TESTS))
ifneq ($(COVERAGE_ON),)
$(foreach test,$(COVERAGE_TESTS),$(eval $(test): coverage-clear-$(test)))
endif

.PHONY: coverage coverage-check $(COVERAGE_CLEAR)

$(COVERAGE_CLEAR): coverage-clear-%:
	rm -rf $(COVERAGE_DIR)/$* $(COVERAGE_DIR)/$*.dat
	mkdir -p $(COVERAGE_DIR)/$*

coverage:
	$(MAKE) --no-print-directory COVERAGE=1 prebuild
	$(PYTHON) dv/scripts/run_tests.py --logs $(BUILD)/logs --make-args "COVERAGE=1" $(TESTS)
	$(MAKE) --no-print-directory coverage-check

coverage-check:
	$(PYTHON) dv/coverage/summary.py --folder $(COVERAGE_DIR) --tests "$(COVERAGE_TESTS)" \
	  --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst \
	  --missed $(COVERAGE_DIR)/missed.txt
