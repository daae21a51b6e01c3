# nh_csr bench: make -C dv/tests/csr
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog

ifndef DESIGN_FILES
DESIGN_FILES := $(shell python3 $(ROOT)/dv/run_tests.py files $(ROOT)/rtl/common.f $(ROOT)/rtl/macros.f \
	$(ROOT)/rtl/csr.f)
ifneq ($(.SHELLSTATUS),0)
$(error the design file lists could not be read)
endif
endif
VERILOG_SOURCES = $(DESIGN_FILES) $(CURDIR)/tb_csr.sv

COCOTB_TOPLEVEL = tb_csr
COCOTB_TEST_MODULES = test_csr
export PYTHONPATH := $(CURDIR):$(PYTHONPATH)

SIM_BUILD ?= $(ROOT)/build/csr/sim_csr

# Random start state: every register and memory not reset starts from a seeded value
SEED ?= 1
COMPILE_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_JOBS ?= $(shell nproc)
COMPILE_ARGS += -j $(or $(BUILD_JOBS),2)
BUILD_ARGS += $(if $(BUILD_JOBS),-j $(BUILD_JOBS))
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_RANDOM_SEED ?= $(SEED)
export COCOTB_RANDOM_SEED

OUTPUT_GROUPS ?=
COMPILE_ARGS += $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))

include $(shell cocotb-config --makefiles)/Makefile.sim

# Only tb_csr's own ports are read from Python
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) --public-depth 1
