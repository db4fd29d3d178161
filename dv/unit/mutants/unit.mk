MUTANT_UNITS := common host dma tbcrc ldrr ldctl ldcore

.PHONY: mutants $(addprefix mutants-,$(MUTANT_UNITS))

# Each target fails on a survivor without a waiver
mutants:
	$(PYTHON) dv/mutants/run.py

$(addprefix mutants-,$(MUTANT_UNITS)): mutants-%:
	$(PYTHON) dv/mutants/run.py --units $*
