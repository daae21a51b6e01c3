# Shared RTL library testbench: make -C dv/tests/common [test | lint | clean] [SEED=n] [COVERAGE=1]

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD := $(ROOT)/build/common
SEED ?= 1
COVERAGE ?= 0
RUN_TIMEOUT ?= 300

# nh_pkg.sv is the whole design's package. Nothing in this library imports it,
# and it is linted with the design, so it is left out here.
VERILATOR_TOP := tb_common
LIB_FILES := $(filter-out %/nh_pkg.sv,$(shell grep -v '^//' $(ROOT)/rtl/common.f))
MACRO_FILES := $(shell grep -v '^//' $(ROOT)/rtl/macros.f)
TB_FILES := $(addprefix dv/tests/common/,tb_common_pkg.sv tb_secded.sv tb_secded_wide.sv \
	tb_ram_1rw.sv tb_ram_1r1w.sv tb_fifo.sv tb_skid.sv tb_rr_arb.sv tb_wrr_arb.sv \
	tb_vector.sv tb_ecc_inject.sv tb_common.sv)

# X assignments and initial values become random, so nothing passes on lucky zeros
VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -j 0 --top-module tb_common
SIM_FLAGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

ifeq ($(COVERAGE),1)
OBJ := $(BUILD)/obj_dir_coverage
VERILATOR_FLAGS += --coverage-line --coverage-user
SIM_FLAGS += +verilator+coverage+file+$(BUILD)/coverage.dat
else
OBJ := $(BUILD)/obj_dir
endif

.PHONY: test lint clean

COCOTB_RESULTS_FILE ?= $(BUILD)/results.xml

test: $(OBJ)/tb_common
	cd $(BUILD) && timeout $(RUN_TIMEOUT) $(OBJ)/tb_common $(SIM_FLAGS) | tee $(BUILD)/sim.log
	grep -q '^tb_common: [0-9]* passed, 0 failed$$' $(BUILD)/sim.log

# The test runner reads JUnit XML: one test case per PASS or FAIL line of the log
$(COCOTB_RESULTS_FILE): $(OBJ)/tb_common
	cd $(BUILD) && (timeout $(RUN_TIMEOUT) $(OBJ)/tb_common $(SIM_FLAGS) || true) | tee $(BUILD)/sim.log
	python3 $(ROOT)/dv/tests/common/log_to_junit.py $(BUILD)/sim.log $@

$(OBJ)/tb_common: $(addprefix $(ROOT)/,$(LIB_FILES) $(MACRO_FILES) $(TB_FILES))
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(OBJ) \
		$(LIB_FILES) $(MACRO_FILES) $(TB_FILES) -o tb_common

# The library on its own has no single top, so MULTITOP is waived in the first
# run. The second run lints every parameter set the testbench instantiates.
lint:
	cd $(ROOT) && verilator --lint-only -Wall -Wno-MULTITOP $(LIB_FILES) $(MACRO_FILES)
	cd $(ROOT) && verilator --lint-only -Wall --timing --timescale 1ns/1ps \
		--top-module tb_common $(LIB_FILES) $(MACRO_FILES) $(TB_FILES)
	cd $(ROOT) && slang -Werror --quiet $(LIB_FILES) $(MACRO_FILES)
	cd $(ROOT) && slang -Werror --quiet --top tb_common $(LIB_FILES) $(MACRO_FILES) $(TB_FILES)

clean:
	rm -rf $(BUILD)
