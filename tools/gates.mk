# Gate-level runs of the nh_top netlist of make synth on Poppy, included by tools/tools.mk
#
# The netlist takes the place of the RTL in the top bench. The ASAP7 cell
# models run without their specify blocks, and the RAM macros on our own
# models. Each run has the time limit of GATES_TIMEOUT in seconds.

.PHONY: gates gates-netlist gates-reset gates-top gates-top-cycle

GATES_NETLIST ?= $(BUILD)/synth/nh_top/nh_top.v
GATES_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_MODELS = $(sort $(wildcard $(GATES_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATES_MODEL_DIR)/empty.v
GATES_TEST ?= test_every_unit_short
GATES_TIMEOUT ?= 3600
gates_files = $(abspath rtl/common/nh_pkg.sv $(GATES_NETLIST) $(GATES_MODELS) syn/gates/nh_gates_reset_window.sv) \
  $$($(PYTHON) dv/run_tests.py files $(MACRO_LIST))
GATES_RUN = $(PYTHON) dv/run_tests.py --benches $(BENCH_DIR) --known $(KNOWN_ISSUES) \
  --include tools/poppy.mk --goal poppy-results --set SIM=icarus --set SIM_SEED=$(SEED) \
  --set COCOTB_RANDOM_SEED=$(SEED)

gates: gates-reset gates-top gates-top-cycle

gates-netlist:
	@test -s $(GATES_NETLIST) || { echo "gates: $(GATES_NETLIST) is missing, run make synth first" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" -a -f $(GATES_MODEL_DIR)/empty.v || { echo "gates: the ASAP7 cell models are not found" >&2; exit 1; }

# From X through reset, in four states, a few hundred cycles
gates-reset: gates-netlist
	@files="$(gates_files)" || exit 1; \
	$(GATES_RUN) --timeout $(GATES_TIMEOUT) --out $(BUILD)/gates-reset \
	  --set POPPY_ARGS="-nospecify +define+NH_TB_NETLIST" \
	  --set DESIGN_FILES="$$files" --set COCOTB_TEST_MODULES=test_reset_x --set COCOTB_TEST_FILTER=test_reset_from_x \
	  --set PYTHONPATH=$(abspath syn/gates):$(abspath $(BENCH_DIR)/top):$(abspath dv/model) top

# One small job on every queue, which passes through every unit, in four
# states. The flops start from a seeded random state (-initreg), as in the
# Verilator runs, while the RAM models start unknown. About 1,550 cycles.
gates-top: gates-netlist
	@files="$(gates_files)" || exit 1; \
	$(GATES_RUN) --timeout $(GATES_TIMEOUT) --out $(BUILD)/gates-top \
	  --set POPPY_ARGS="-nospecify +define+NH_TB_NETLIST -initreg random:$(SEED)" \
	  --set DESIGN_FILES="$$files" --set COCOTB_TEST_FILTER=$(GATES_TEST) top

# The FP32 sum on all queues (8,100 to 10,300 cycles, by the seed) on a
# cycle-based build of the netlist: poppy verilate through the Verilator flow
# of the top bench, or Verilator itself with GATES_VERILATOR=verilator. The
# flops take the platform's plain models (dff.v) in place of the sequential
# UDPs and start from a seeded random state, as the RTL does in Verilator.
# The C++ of a million cells is compiled at -O1 (GATES_OPT) to keep the build
# short.
GATES_VERILATOR ?= poppy verilate
GATES_CYCLE_TEST ?= test_fp32_sum_all_queues
GATES_CYCLE_OUT ?= $(BUILD)/gates-top-cycle
GATES_OPT ?= -O1
GATES_JOBS ?= 3
GATES_CYCLE_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATES_MODELS)) $(GATES_MODEL_DIR)/dff.v
gates_cycle_files = $(abspath rtl/common/nh_pkg.sv $(GATES_NETLIST) $(GATES_CYCLE_MODELS)) \
  $$($(PYTHON) dv/run_tests.py files $(MACRO_LIST))

gates-top-cycle: gates-netlist
	@files="$(gates_cycle_files)" || exit 1; \
	mkdir -p $(GATES_CYCLE_OUT)/bin; \
	printf '#!/bin/sh\nexec %s "$$@"\n' '$(GATES_VERILATOR)' > $(GATES_CYCLE_OUT)/bin/verilator; \
	chmod +x $(GATES_CYCLE_OUT)/bin/verilator; \
	$(PYTHON) dv/run_tests.py --benches $(BENCH_DIR) --known $(KNOWN_ISSUES) --jobs $(GATES_JOBS) \
	  --timeout $(GATES_TIMEOUT) --out $(GATES_CYCLE_OUT) $(TEST_ARGS) \
	  --append 'COMPILE_ARGS=+define+NH_TB_NETLIST -Wno-SPECIFYIGN' \
	  --set VERILATOR_BIN_DIR=$(abspath $(GATES_CYCLE_OUT)/bin) --set BUILD_JOBS=$(GATES_JOBS) \
	  --set OPT_FAST=$(GATES_OPT) --set DESIGN_FILES="$$files" --set COCOTB_TEST_FILTER=$(GATES_CYCLE_TEST) top
