# nh_pf random bench with the prefetch cover points: make -C dv/tests/pf [test | clean] [SEED=n] [COVERAGE=1]
#
# It builds the bench of the nh_pf proof (formal/pf) on Verilator, so that the
# proof's properties run as SVA and the cover points are counted by make coverage.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BENCH_BUILD := $(ROOT)/build/pf
SEED ?= 1
COVERAGE ?= 0
RUN_TIMEOUT ?= 300

BENCH_FILES := $(shell grep -v '^//' $(ROOT)/formal/pf/sim.f)
VERILATOR_TOP := nh_fv_pf_tb

# X assignments and initial values become random, so nothing passes on lucky zeros
VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
	--x-assign unique --x-initial unique -j 0 --top-module $(VERILATOR_TOP)
SIM_FLAGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

ifeq ($(COVERAGE),1)
OBJ := $(BENCH_BUILD)/obj_dir_coverage
VERILATOR_FLAGS += --coverage-line --coverage-user
SIM_FLAGS += +verilator+coverage+file+$(BENCH_BUILD)/coverage.dat
else
OBJ := $(BENCH_BUILD)/obj_dir
endif

.PHONY: test clean

COCOTB_RESULTS_FILE ?= $(BENCH_BUILD)/results.xml

test: $(COCOTB_RESULTS_FILE)
	! grep -q '<failure' $<

# The test runner reads JUnit XML: one test case, passed when the bench printed
# its finished line and no error
$(COCOTB_RESULTS_FILE): $(OBJ)/$(VERILATOR_TOP)
	mkdir -p $(BENCH_BUILD)
	cd $(BENCH_BUILD) && (timeout $(RUN_TIMEOUT) $(OBJ)/$(VERILATOR_TOP) $(SIM_FLAGS) 2>&1 || true) | tee $(BENCH_BUILD)/sim.log
	python3 $(ROOT)/dv/tests/pf/log_to_junit.py $(BENCH_BUILD)/sim.log $@

$(OBJ)/$(VERILATOR_TOP): $(addprefix $(ROOT)/,$(BENCH_FILES))
	mkdir -p $(BENCH_BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(OBJ) $(BENCH_FILES) -o $(VERILATOR_TOP)

clean:
	rm -rf $(BENCH_BUILD)
