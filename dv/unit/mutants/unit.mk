# One target per row of the table, and CI runs them all
MUTANT_ROWS    := $(shell awk -F'\t' 'NR > 2 && NF >= 8 {print $$1 ":" $$2}' dv/mutants/mutants.tsv)
MUTANT_TOP     := $(shell awk -F'\t' 'NR > 2 && NF >= 8 && $$8 ~ /^test-top-/ {print "mutant-" $$1}' \
                    dv/mutants/mutants.tsv)
mutant_unit     = $(lastword $(subst :, ,$(1)))
MUTANT_ALL     := $(foreach row,$(MUTANT_ROWS),mutant-$(firstword $(subst :, ,$(row))))
MUTANT_TARGETS := $(MUTANT_TOP) $(filter-out $(MUTANT_TOP),$(MUTANT_ALL))
MUTANT_SHARES  := $(addprefix mutants-,$(sort $(foreach row,$(MUTANT_ROWS),$(call mutant_unit,$(row)))))
MUTANT_CACHE   := $(abspath $(BUILD))/ccache
MUTANT_FLAGS    = --work $(BUILD)/mutants --model $(dir $(SFEC_MODEL_LIB)) --ccache $(MUTANT_CACHE) \
                  $(if $(COVERAGE_ON),--make-args COVERAGE=1)

# Rows with a top-level test share one clean build of the top in the compiler cache, so a
# copy recompiles only the C++ that its fault changes. mutants-cache fills it ahead of them.
# CI sets MUTANT_WARM empty, because its own builds fill the cache with the same variables.
MUTANT_WARM := --warm build/toptb/obj/Vsfec_top
$(MUTANT_TOP) mutants-cache: MUTANT_FLAGS += $(MUTANT_WARM)

.PHONY: mutants mutants-cache $(MUTANT_SHARES) $(MUTANT_ALL)

mutants-cache: $(SFEC_MODEL_LIB)
	$(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) --no-clean --warm-only

# Each target fails on a survivor without a waiver. mutants and the unit shares run the
# clean tests first and follow moved lines in the table.
mutants: $(SFEC_MODEL_LIB)
	$(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) --relocate

$(MUTANT_SHARES): mutants-%: $(SFEC_MODEL_LIB)
	$(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) --relocate --units $*

# A single row runs against its test alone, which CI runs on the clean tree beside it
$(MUTANT_ALL): mutant-%: $(SFEC_MODEL_LIB)
	$(PYTHON) dv/mutants/run.py $(MUTANT_FLAGS) --no-clean --jobs 1 --ids $* \
	  --results $(BUILD)/mutants/results-$*.tsv
