# lcov stays off REQUIRED_TOOLS while coverage is not in CI; coverage.sh fails without it
REQUIRED_TOOLS += verilator_coverage

# The model bench tests the Python model and has no RTL, so it is left out
COVERAGE_BENCHES ?= $(filter-out model,$(BENCHES))

coverage:
	PYTHON=$(PYTHON) dv/coverage/coverage.sh --benches $(BENCH_DIR) --known $(KNOWN_ISSUES) \
	  --out $(BUILD)/coverage $(COVERAGE_BENCHES) -- $(TEST_ARGS)
