MUTANT_UNITS := common host dma tbcrc ldrr ldctl ldcore pscl

# One target per row of the table. CI takes the rows of the units listed above.
MUTANT_ROWS    := $(shell awk -F'\t' 'NR > 2 && NF >= 8 {print $$1 ":" $$2}' dv/mutants/mutants.tsv)
# Rows whose test is a top-level test need a full-top build each, so they run outside CI
MUTANT_TOP     := $(shell awk -F'\t' 'NR > 2 && NF >= 8 && $$8 ~ /^test-top-/ {print "mutant-" $$1}' \
                    dv/mutants/mutants.tsv)
mutant_unit     = $(lastword $(subst :, ,$(1)))
MUTANT_ALL     := $(foreach row,$(MUTANT_ROWS),mutant-$(firstword $(subst :, ,$(row))))
MUTANT_TARGETS := $(filter-out $(MUTANT_TOP),$(foreach row,$(MUTANT_ROWS),$(if $(filter \
                    $(call mutant_unit,$(row)),$(MUTANT_UNITS)),mutant-$(firstword $(subst :, ,$(row))))))
MUTANT_SHARES  := $(addprefix mutants-,$(sort $(foreach row,$(MUTANT_ROWS),$(call mutant_unit,$(row)))))
MUTANT_FLAGS    = --work $(BUILD)/mutants --model $(dir $(SFEC_MODEL_LIB))

.PHONY: mutants $(MUTANT_SHARES) $(MUTANT_ALL)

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
