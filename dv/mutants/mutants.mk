MUTANT_IDS ?=

.PHONY: mutants

# every row is a deliberate test bug, applied to a copy under build/mutants
mutants: $(SPIKE)
	dv/mutants/run.sh $(MUTANT_IDS)
