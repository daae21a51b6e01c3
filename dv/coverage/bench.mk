# Coverage settings for every bench of make test, read after the bench's own Makefile

# A run writes its coverage file next to its results file and removes the old
# one first, so a coverage file found after the run came from that run. The
# top bench keeps the results file it merges in RESULTS.
COVERAGE_RESULTS := $(or $(RESULTS),$(COCOTB_RESULTS_FILE))
COVERAGE_DATA := $(dir $(COVERAGE_RESULTS))coverage.dat

# The library and nh_pf benches have their own Verilator rule, the others are
# cocotb benches
ifdef VERILATOR_TOP
VERILATOR_FLAGS += --coverage-line --coverage-user
SIM_FLAGS += +verilator+coverage+file+$(COVERAGE_DATA)
COVERAGE_BUILD := $(OBJ)/$(VERILATOR_TOP)
else
COMPILE_ARGS += --coverage-line --coverage-user
COCOTB_PLUSARGS += +verilator+coverage+file+$(COVERAGE_DATA)
COVERAGE_BUILD := $(SIM_BUILD)/Vtop.mk
endif

# A build left from a run without coverage is built again
$(COVERAGE_BUILD): $(dir $(COVERAGE_BUILD))coverage.stamp
$(dir $(COVERAGE_BUILD))coverage.stamp:
	mkdir -p $(@D) && touch $@

.PHONY: coverage-clear
$(COVERAGE_RESULTS): | coverage-clear
coverage-clear:
	rm -f $(COVERAGE_DATA)
