# Coverage, included by the root Makefile
#
# make test builds every bench with line and cover point coverage compiled in
# and leaves a coverage file beside each results file. make coverage runs make
# test first (once, when both are goals) and then only merges and checks.
REQUIRED_TOOLS += verilator_coverage lcov

# The model bench tests the Python model and has no RTL, so it is left out
COVERAGE_BENCHES ?= $(filter-out model,$(BENCHES))

test test-models: TEST_ARGS += --include dv/coverage/bench.mk

coverage: test
	PYTHON=$(PYTHON) dv/coverage/coverage.sh --results $(BUILD)/test --known $(KNOWN_ISSUES) \
	  --out $(BUILD)/coverage $(COVERAGE_BENCHES)
