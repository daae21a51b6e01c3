# Read after a bench's own Makefile (with SIM=icarus) to run it on Poppy

SIM_SEED ?= 1
POPPY_ARGS ?=

# Poppy exits 0 when a cocotb test fails, so the runner reads results.xml. The
# first failed assertion ends the run, so that cocotb charges it to the test
# that was running.
.PHONY: poppy-results
poppy-results: $(VERILOG_SOURCES) | $(SIM_BUILD)
	rm -f $(COCOTB_RESULTS_FILE)
	$(COCOTB_ENV) poppy sim \
	  --top $(firstword $(COCOTB_TOPLEVEL)) \
	  --timescale $(COCOTB_HDL_TIMEUNIT)/$(COCOTB_HDL_TIMEPRECISION) \
	  -vpi $(shell $(PYTHON_BIN) -m cocotb_tools.config --lib-name-path vpi icarus) \
	  --seed $(SIM_SEED) \
	  --stop-after-errors 1 \
	  $(POPPY_ARGS) \
	  $(addprefix -I,$(VERILOG_INCLUDE_DIRS)) \
	  $(VERILOG_SOURCES)
