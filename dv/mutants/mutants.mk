# Mutation test, included by the root Makefile

MUTANT_BENCHES ?= common fp red fin cache pf upd top
REQUIRED_TOOLS += ccache

# Mutants run four at a time with two compile jobs each. The rows of a cocotb
# bench run on one build that holds every fault behind a switch, and a row
# whose line cannot take a switch gets its own copy, compiled with the
# compiler cache that the unmutated build fills. Under an outer make -jN each
# unmutated run and each mutant also takes one of its slots.
MUTANT_JOBS ?= 4
MUTANT_BUILD_JOBS ?= 2

# The top bench's model is compiled at -O1 for the mutation test only. Its
# rows share one build, so the tests cost more than the compile: at -O0 a
# row that hangs until its cycle watchdog took four to eight times as long.
# The unit benches keep their own setting.
MUTANT_OPT ?= -O1
MUTANT_OPT_BENCHES ?= top

# A mutant that hangs a bench runs until each test's cycle watchdog ends it,
# which took over 700 s for one red mutant on a loaded machine, so the
# wall-clock limit is set well above that
MUTANT_TIMEOUT ?= $(call scaled_limit,2400)

.PHONY: mutants

mutants:
	@test -n "$(strip $(MUTANT_BENCHES))" || { echo "make $@: MUTANT_BENCHES is empty, so no mutant ran" >&2; exit 1; }
	$(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(if $(MUTANT_OPT),--opt=$(MUTANT_OPT) --opt-benches=$(MUTANT_OPT_BENCHES)) $(MUTANT_BENCHES)
