# Mutation check of the FIR core, included from the top Makefile. `mutants-fir` applies each
# one-line fault of mutants.tsv (deliberate test bugs) to a copy of the tree in
# $(BUILD)/mutants/<id>/, runs the test named for it, and fails unless every mutant is killed,
# waived or proved equivalent.
MUTANTS_JOBS  ?= 4

.PHONY: mutants-fir
mutants-fir:
	TMPDIR=/tmp DSP_BUILD_DIR=$(BUILD) $(PYTHON) tests/fir/mutants/run_mutants.py --jobs $(MUTANTS_JOBS)
