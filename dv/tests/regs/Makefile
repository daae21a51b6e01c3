# nh_regs_tdesc and nh_regs bench: make -C dv/tests/regs
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog

ifndef DESIGN_FILES
DESIGN_FILES := $(shell python3 $(ROOT)/dv/run_tests.py files $(ROOT)/rtl/common.f $(ROOT)/rtl/macros.f \
	$(ROOT)/rtl/regs.f)
ifneq ($(.SHELLSTATUS),0)
$(error the design file lists could not be read)
endif
endif
VERILOG_SOURCES = $(DESIGN_FILES) $(CURDIR)/tb_regs.sv
ifeq ($(SIM),verilator)
VERILOG_SOURCES += $(CURDIR)/tb_regs.vlt
endif

COCOTB_TOPLEVEL = tb_regs
COCOTB_TEST_MODULES = test_tdesc,test_regs,test_counters
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/tests/red:$(PYTHONPATH)

SIM_BUILD ?= $(ROOT)/build/regs/sim_tdesc

# Random start state: every register and memory not reset starts from a seeded value
SEED ?= 1
COMPILE_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_JOBS ?= $(shell nproc)
COMPILE_ARGS += -j $(or $(BUILD_JOBS),2)
BUILD_ARGS += $(if $(BUILD_JOBS),-j $(BUILD_JOBS))
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_RANDOM_SEED ?= $(SEED)
export COCOTB_RANDOM_SEED

# OUTPUT_GROUPS=0 keeps every C++ file of Verilator on its own, so that the
# compiler cache of the mutation test gives back the files a fault leaves as they were
OUTPUT_GROUPS ?=
COMPILE_ARGS += $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))

include $(shell cocotb-config --makefiles)/Makefile.sim
