# Update unit bench: make -C dv/tests/upd
ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog

ifndef DESIGN_FILES
DESIGN_FILES := $(shell python3 $(ROOT)/dv/run_tests.py files $(ROOT)/rtl/upd_alone.f)
ifneq ($(.SHELLSTATUS),0)
$(error the design file list rtl/upd_alone.f could not be read)
endif
endif
VERILOG_SOURCES = $(DESIGN_FILES) $(CURDIR)/tb_upd.sv

COCOTB_TOPLEVEL = tb_upd
COCOTB_TEST_MODULES = test_upd,test_upd_unit
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/tests/red:$(ROOT)/dv/model:$(PYTHONPATH)

SIM_BUILD ?= $(ROOT)/build/upd/sim_upd

# The clock runs inside tb_upd, so Python wakes only at the start and end of a run
COMPILE_ARGS += --timing

# Operand and result files of the runs, beside the model
UPD_DIR ?= $(SIM_BUILD)/files
COCOTB_PLUSARGS += +upd_dir=$(UPD_DIR)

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

# Only tb_upd's own ports are read from Python. With every signal public,
# Verilator optimized the units less and the walks took twice as long.
COMPILE_ARGS := $(filter-out --public-flat-rw,$(COMPILE_ARGS)) --public-depth 1
