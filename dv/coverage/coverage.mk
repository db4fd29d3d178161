# COVERAGE
# make coverage rebuilds every simulation model with line coverage in its own build folder,
# runs the unit and top-level tests there and merges their points. Verilator's line points
# include one for each branch of every if and case, so the figure counts lines and branches.
COVERAGE_DIR  := $(abspath $(BUILD))/coverage
COVERAGE_DATA := $(COVERAGE_DIR)/data
COVERAGE_TESTS = $(filter-out test-model test-tables,$(TESTS))
COVERAGE_MAKE  = BUILD=$(COVERAGE_DIR)/build COVERAGE_DIR=$(COVERAGE_DIR) SFEC_COVERAGE=1

# The cover points of the test plan are bound into the top-level build only
ifneq ($(SFEC_COVERAGE),)
SIM_COVERAGE     := --coverage-line --coverage-user
SIM_COVERAGE_RUN  = +verilator+coverage+file+$(COVERAGE_DATA)/$@.dat
export SFEC_COVERAGE_DIR := $(COVERAGE_DATA)
$(TOPTB_BIN): SIM_COVERAGE += $(abspath dv/coverage/sfec_cover.sv)
endif

.PHONY: coverage coverage-report

coverage:
	rm -rf $(COVERAGE_DATA)
	mkdir -p $(COVERAGE_DATA)
	$(MAKE) --no-print-directory $(COVERAGE_MAKE) prebuild
	$(PYTHON) dv/scripts/run_tests.py --logs $(COVERAGE_DIR)/logs \
	  --make-args "$(COVERAGE_MAKE)" $(COVERAGE_TESTS)
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)/*.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/annotate.log
	$(PYTHON) dv/coverage/summary.py $(COVERAGE_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --plan doc/verification.rst
