MUTANT_IDS ?=

.PHONY: mutants

# every row is a deliberate test bug, applied to a copy under build/mutants
mutants: $(SPIKE)
	dv/mutants/run.sh $(MUTANT_IDS)

.PHONY: mutants-equiv

# equivalence proofs of surviving rows, each a miter of the original and the mutated module
mutants-equiv:
	dv/mutants/equiv/prove.sh $(MUTANT_IDS)
