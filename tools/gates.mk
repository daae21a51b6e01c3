# Gate-level runs of the nh_top netlist of make synth on Poppy, included by tools/tools.mk
#
# The netlist takes the place of the RTL in the top bench. The ASAP7 cell
# models run without their specify blocks, in four states, so every flop
# starts unknown, and the RAM macros run on our own models.

.PHONY: gates gates-netlist gates-reset gates-top

GATES_NETLIST ?= $(BUILD)/synth/nh_top/nh_top.v
GATES_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_MODELS = $(sort $(wildcard $(GATES_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GATES_MODEL_DIR)/empty.v
GATES_TEST ?= test_fp32_sum_all_queues
GATES_TIMEOUT ?= 36000
gates_files = $(abspath rtl/common/nh_pkg.sv $(GATES_NETLIST) $(GATES_MODELS) syn/gates/nh_gates_reset_window.sv) \
  $$($(PYTHON) dv/run_tests.py files $(MACRO_LIST))
GATES_RUN = $(PYTHON) dv/run_tests.py --benches $(BENCH_DIR) --known $(KNOWN_ISSUES) \
  --include tools/poppy.mk --goal poppy-results --set SIM=icarus --set SIM_SEED=$(SEED) \
  --set COCOTB_RANDOM_SEED=$(SEED)

gates: gates-reset gates-top

gates-netlist:
	@test -s $(GATES_NETLIST) || { echo "gates: $(GATES_NETLIST) is missing, run make synth first" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" -a -f $(GATES_MODEL_DIR)/empty.v || { echo "gates: the ASAP7 cell models are not found" >&2; exit 1; }

# From X through reset, a few hundred cycles
gates-reset: gates-netlist
	@files="$(gates_files)" || exit 1; \
	$(GATES_RUN) --timeout $(GATES_TIMEOUT) --out $(BUILD)/gates-reset \
	  --set POPPY_ARGS="-nospecify +define+NH_TB_NETLIST" \
	  --set DESIGN_FILES="$$files" --set COCOTB_TEST_MODULES=test_reset_x --set COCOTB_TEST_FILTER=test_reset_from_x \
	  --set PYTHONPATH=$(abspath syn/gates):$(abspath $(BENCH_DIR)/top):$(abspath dv/model) top

# The FP32 sum on all queues, which passes through every unit. As in the
# Verilator runs, the netlist starts from a seeded random state: the AXI
# models of the bench read the outputs at the first edge, before reset.
gates-top: gates-netlist
	@files="$(gates_files)" || exit 1; \
	$(GATES_RUN) --timeout $(GATES_TIMEOUT) --out $(BUILD)/gates-top \
	  --set POPPY_ARGS="-nospecify +define+NH_TB_NETLIST --two-state=random:$(SEED) --two-state-module nh_top" \
	  --set DESIGN_FILES="$$files" --set COCOTB_TEST_FILTER=$(GATES_TEST) top
