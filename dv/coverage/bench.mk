# Coverage settings for every bench of make test, read after the bench's own Makefile

# A run writes its coverage file next to its results file and removes the old
# one first, so a coverage file found after the run came from that run.
COVERAGE_FILE := $(dir $(COCOTB_RESULTS_FILE))coverage.dat

# The library bench has its own Verilator rule, the others are cocotb benches
ifdef LIB_FILES
VERILATOR_FLAGS += --coverage-line --coverage-user
SIM_FLAGS += +verilator+coverage+file+$(COVERAGE_FILE)
COVERAGE_BUILD := $(OBJ)/tb_common
else
COMPILE_ARGS += --coverage-line --coverage-user
COCOTB_PLUSARGS += +verilator+coverage+file+$(COVERAGE_FILE)
COVERAGE_BUILD := $(SIM_BUILD)/Vtop.mk
endif

# A build left from a run without coverage is built again
$(COVERAGE_BUILD): $(dir $(COVERAGE_BUILD))coverage.stamp
$(dir $(COVERAGE_BUILD))coverage.stamp:
	mkdir -p $(@D) && touch $@

.PHONY: coverage-clear
$(COCOTB_RESULTS_FILE): | coverage-clear
coverage-clear:
	rm -f $(COVERAGE_FILE)
