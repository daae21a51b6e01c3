# Mutation test, included by the root Makefile

# A bench joins in the landing where its own tests first pass
MUTANT_BENCHES ?= common fp red fin cache
MUTANT_JOBS ?= 3

# A mutant that hangs a bench runs until each test's cycle watchdog ends it,
# which took over 700 s for one red mutant on a loaded machine, so the
# wall-clock limit is set well above that
MUTANT_TIMEOUT ?= 2400

.PHONY: mutants

mutants:
	@test -n "$(strip $(MUTANT_BENCHES))" || { echo "make $@: MUTANT_BENCHES is empty, so no mutant ran" >&2; exit 1; }
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) $(MUTANT_BENCHES)
