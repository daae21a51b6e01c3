# Mutation test, included by the root Makefile

# A bench joins in the landing where its own tests first pass
MUTANT_BENCHES ?= common fp red fin
MUTANT_JOBS ?= 2

.PHONY: mutants

mutants:
	@test -n "$(strip $(MUTANT_BENCHES))" || { echo "make $@: MUTANT_BENCHES is empty, so no mutant ran" >&2; exit 1; }
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_BENCHES)
