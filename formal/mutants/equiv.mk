# Equivalence proofs of surviving one-line faults, one per formal/mutants/M*.equiv,
# M*.eqy or M*.sby, run into build/mutants_equiv/. Rows whose lines are gone are
# reported and leave the table, as in the fault runner.

MUTANT_EQUIV_IDS := $(sort $(basename $(notdir $(wildcard formal/mutants/M*.equiv formal/mutants/M*.eqy formal/mutants/M*.sby))))

.PHONY: mutant-equiv

mutant-equiv:
	@mkdir -p build/mutants_equiv
	TMPDIR=/tmp $(PYTHON) formal/mutants/equiv.py --jobs $(NPROC) $(MUTANT_EQUIV_IDS) || [ $$? -eq 3 ]
