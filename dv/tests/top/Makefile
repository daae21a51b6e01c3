# Top-level testbench of nh_top on Verilator

ROOT := $(abspath ../../..)
PYTHON ?= python3

SIM ?= verilator
TOPLEVEL_LANG = verilog

ifndef DESIGN_FILES
DESIGN_FILES := $(shell $(PYTHON) $(ROOT)/dv/run_tests.py files $(ROOT)/rtl/macros.f $(ROOT)/rtl/nh.f)
ifneq ($(.SHELLSTATUS),0)
$(error the design file lists rtl/macros.f and rtl/nh.f could not be read)
endif
endif
BENCH_FILES := nh_tb_handshake_check.sv nh_tb_read_port.sv nh_tb_id_check.sv nh_tb_stall_count.sv nh_tb_top.sv \
  nh_tb_cover.sv nh_tb_delta_cover.sv nh_tb_update_cover.sv
VERILOG_SOURCES = $(DESIGN_FILES) $(addprefix $(CURDIR)/,$(BENCH_FILES))
ifeq ($(SIM),verilator)
VERILOG_SOURCES += $(CURDIR)/nh_tb.vlt
else
# A four-state simulator starts the design from x (Verilator from random values)
VERILOG_SOURCES += $(CURDIR)/nh_tb_x_start.sv
endif

# Every test_*.py here is a test module
COCOTB_TOPLEVEL = nh_tb_top
TEST_MODULES := $(basename $(notdir $(wildcard $(CURDIR)/test_*.py)))
comma := ,
empty :=
space := $(empty) $(empty)
COCOTB_TEST_MODULES = $(subst $(space),$(comma),$(TEST_MODULES))
export PYTHONPATH := $(CURDIR):$(ROOT)/dv/model:$(PYTHONPATH)

SIM_BUILD ?= $(ROOT)/build/top/sim_build
COCOTB_RESULTS_FILE ?= $(ROOT)/build/top/results.xml

# Random start state: every register and memory not reset starts from a seeded value
SEED ?= 1
COMPILE_ARGS += --assert --x-assign unique --x-initial unique -Wno-fatal
COCOTB_PLUSARGS += +verilator+rand+reset+2 +verilator+seed+$(SEED)
COCOTB_RANDOM_SEED ?= $(SEED)
export COCOTB_RANDOM_SEED

# One simulator process per test
#
# Each test runs alone, with its own results file and log under TEST_OUT, and
# the files are merged into COCOTB_RESULTS_FILE. make -jN runs N tests at once,
# the longest first. COCOTB_TEST_FILTER picks tests as usual. cocotb's own
# rule, which runs every test in one process, is kept for the file one.xml.
# The rules for Verilator are below. A run on another simulator can take TESTS
# and TEST_RESULTS into rules of its own.
RESULTS := $(COCOTB_RESULTS_FILE)
TEST_OUT ?= $(dir $(RESULTS))tests
TEST_FILTER := $(patsubst '%',%,$(value COCOTB_TEST_FILTER))
TESTS := $(shell $(PYTHON) $(ROOT)/dv/run_tests.py tests --filter '$(subst ','\'',$(TEST_FILTER))' \
  $(CURDIR)/test_*.py)
ifneq ($(.SHELLSTATUS),0)
$(error the tests in $(CURDIR) could not be listed)
endif
TEST_RESULTS := $(addprefix $(TEST_OUT)/,$(addsuffix .xml,$(TESTS)))

# Wall-clock limit of one test in seconds, none by default. The bench as a
# whole has its limit in run_tests.py.
TEST_TIMEOUT ?=

ifeq ($(SIM),verilator)
# Model build. Several tests run at once on one build, which scales better than
# threads inside one model, so the model runs on one thread. An empty
# BUILD_JOBS leaves the C++ compile to the jobserver of an outer make.
BUILD_JOBS ?= $(shell nproc)
SIM_THREADS ?= 1
OPT_FAST ?= -O3
COMPILE_ARGS += -j $(or $(BUILD_JOBS),2) --threads $(SIM_THREADS)

# Every C++ file of Verilator compiles on its own rather than joined into one
# file per build job, which takes less CPU time for this model and lets a
# compiler cache give back each file that a change to the design leaves as it was
OUTPUT_GROUPS ?= 0
COMPILE_ARGS += $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))
BUILD_ARGS += $(if $(BUILD_JOBS),-j $(BUILD_JOBS)) OPT_FAST=$(OPT_FAST)

override COCOTB_TEST_FILTER :=
override COCOTB_RESULTS_FILE := $(TEST_OUT)/one.xml
.DEFAULT_GOAL := $(RESULTS)
endif

include $(shell cocotb-config --makefiles)/Makefile.sim

ifeq ($(SIM),verilator)
# cocotb's rules make every signal public, which keeps Verilator from
# optimizing the design. nh_tb.vlt names the signals the tests reach instead.
COMPILE_ARGS += --no-public-flat-rw

# A coverage run names its file in a plusarg. Each test writes its own file,
# and the files are merged into the one named.
COVERAGE_FILE = $(patsubst +verilator+coverage+file+%,%,$(filter +verilator+coverage+file+%,$(COCOTB_PLUSARGS)))
RUN_PLUSARGS = $(filter-out +verilator+coverage+file+%,$(COCOTB_PLUSARGS))

$(RESULTS): $(TEST_RESULTS)
	$(if $(and $(COVERAGE_FILE),$(wildcard $(TEST_RESULTS:.xml=.dat))), \
	  verilator_coverage --write $(COVERAGE_FILE) $(wildcard $(TEST_RESULTS:.xml=.dat)))
	$(PYTHON) $(ROOT)/dv/run_tests.py merge $@ $(TEST_RESULTS)

$(TEST_OUT)/%.xml: $(SIM_BUILD)/Vtop FORCE
	@mkdir -p $(TEST_OUT)
	@rm -f $@ $(TEST_OUT)/$*.dat $(TEST_OUT)/$*.rc $(TEST_OUT)/$*.time
	@echo "$*: started"
	@TIMEFORMAT='%R %U %S'; { time $(COCOTB_ENV) COCOTB_TEST_MODULES=$(basename $*) \
	  COCOTB_TEST_FILTER='^$(subst .,\.,$*)(/|$$)' COCOTB_RESULTS_FILE=$@ \
	  $(if $(TEST_TIMEOUT),timeout -k 10 $(TEST_TIMEOUT)) $(SIM_BUILD)/Vtop $(SIM_ARGS) $(EXTRA_ARGS) $(RUN_PLUSARGS) \
	  $(if $(COVERAGE_FILE),+verilator+coverage+file+$(TEST_OUT)/$*.dat) > $(TEST_OUT)/$*.log 2>&1; } \
	  2> $(TEST_OUT)/$*.time; \
	  echo $$? > $(TEST_OUT)/$*.rc; \
	  echo "$*: simulator exited $$(cat $(TEST_OUT)/$*.rc), log in $(TEST_OUT)/$*.log"

.PHONY: FORCE
FORCE:
endif
