# Top-level testbench of nh_top on Verilator

ROOT := $(abspath ../../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog

ifndef DESIGN_FILES
DESIGN_FILES := $(shell python3 $(ROOT)/dv/run_tests.py files $(ROOT)/rtl/macros.f $(ROOT)/rtl/nh.f)
ifneq ($(.SHELLSTATUS),0)
$(error the design file lists rtl/macros.f and rtl/nh.f could not be read)
endif
endif
VERILOG_SOURCES = $(DESIGN_FILES) $(CURDIR)/nh_tb_handshake_check.sv $(CURDIR)/nh_tb_top.sv
VERILOG_SOURCES += $(CURDIR)/nh_tb_cover.sv

COCOTB_TOPLEVEL = nh_tb_top
COCOTB_TEST_MODULES = test_top
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

SIM_BUILD ?= $(ROOT)/build/top/sim_build
COCOTB_RESULTS_FILE ?= $(CURDIR)/results.xml

# Random start state: every register and memory not reset starts from a seeded value
SEED ?= 1
COMPILE_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
BUILD_JOBS ?= $(shell nproc)
COMPILE_ARGS += -j $(BUILD_JOBS)
BUILD_ARGS += -j $(BUILD_JOBS)
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_RANDOM_SEED ?= $(SEED)
export COCOTB_RANDOM_SEED

# Tests that run for tens of minutes on Verilator form their own set, which
# make test-long runs; make test runs the rest. The filter is quoted because
# cocotb's makefile passes it through the shell.
TOP_SET ?= main
ifeq ($(TOP_SET),long)
COCOTB_TEST_FILTER := '^test_top\.(test_mean_long_bag|test_ecc_matrix|test_perf_)'
else
COCOTB_TEST_FILTER := '^test_top\.(?!test_mean_long_bag|test_ecc_matrix|test_perf_)'
endif

include $(shell cocotb-config --makefiles)/Makefile.sim
