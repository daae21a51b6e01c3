# Equivalence of a unit's RTL with its RTL at an earlier commit, included by tools/tools.mk
#
# For a change that must leave the logic as it was, such as splitting a file.
# The unit is synthesized from the working tree with the stages kept, as
# pnr-unit does, and the netlist is proved by eqcheck against a reference
# written from the RTL of SPLIT_BASE, which git puts into the build folder.
# The jobs follow pnr-equivalence: the netlist without its register copies
# against the old RTL with the stages (base), the netlist with the copies
# against that one (copies), and the netlist without copies against the new
# RTL with the same stages (own). Each is one-way (mode replace or reset), so
# together they say that one netlist, with the copies or without, behaves
# after reset as the old RTL and as the new. A proof that passes leaves the
# unit's layout standing, because the layout was proved against the old RTL.
#
#   make split-proof SPLIT_UNIT=nh_regs SPLIT_BASE=main
#
# Synthesis that misses the clock does not stop the proof, because the
# netlist is proved all the same; its report is in the synth folder.

.PHONY: split-proof

SPLIT_UNIT ?=
SPLIT_BASE ?= main
SPLIT_LISTS ?= rtl/common.f rtl/fp.f rtl/$(subst nh_,,$(SPLIT_UNIT)).f
SPLIT_CORES ?= 3
SPLIT_MEMORY_GB ?= 12
SPLIT_BUDGET_S ?= 3600
SPLIT_DIR = $(abspath $(BUILD)/split-proof/$(SPLIT_UNIT))

split-proof:
	@test -n "$(SPLIT_UNIT)" || { echo "$@: SPLIT_UNIT is empty" >&2; exit 1; }
	@git rev-parse --verify -q "$(SPLIT_BASE)^{commit}" > /dev/null || { echo "$@: $(SPLIT_BASE) is no commit" >&2; exit 1; }
	@for list in $(SPLIT_LISTS); do test -f $$list || { echo "$@: $$list is missing" >&2; exit 1; }; done
	@rm -rf $(SPLIT_DIR); mkdir -p $(SPLIT_DIR)/base $(SPLIT_DIR)/eq/in
	@git archive $(SPLIT_BASE) rtl dv/run_tests.py dv/jobslots.py | tar -x -C $(SPLIT_DIR)/base
	@echo "split-proof: $(SPLIT_UNIT) of the working tree against $(SPLIT_BASE) ($$(git rev-parse --short $(SPLIT_BASE))), logs in $(SPLIT_DIR)"
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(SPLIT_UNIT) SYNTH_LISTS="$(SPLIT_LISTS)" \
	  SYNTH_DIR=$(SPLIT_DIR)/synth SYNTH_THREADS=$(SPLIT_CORES) SYNTH_HINTS=1 > $(SPLIT_DIR)/synth.log 2>&1; \
	  status=$$?; tail -n 8 $(SPLIT_DIR)/synth.log; \
	  test -s $(SPLIT_DIR)/synth/$(SPLIT_UNIT).v || { echo "$@: no netlist for $(SPLIT_UNIT)" >&2; exit 1; }; \
	  test -d $(SPLIT_DIR)/synth/stages || { echo "$@: synthesis kept no stages" >&2; exit 1; }; \
	  test $$status = 0 || echo "$@: synthesis of $(SPLIT_UNIT) reported a failure, proved all the same"
	@eq=$(SPLIT_DIR)/eq; base=$(SPLIT_DIR)/base; \
	sources=$$(cd $$base && $(PYTHON) dv/run_tests.py files $(SPLIT_LISTS)) || exit 1; \
	echo "gatesyn ref: $(SPLIT_UNIT) of $(SPLIT_BASE)"; \
	gatesyn ref --top $(SPLIT_UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $$eq/in/ref.findings -o $$eq/in/ref.v $$sources > $$eq/ref.log 2>&1 || { \
	  tail -n 20 $$eq/ref.log >&2; echo "equivalence reference failed" > $(SPLIT_DIR)/split-proof.rpt; exit 1; }; \
	sources=$$($(PYTHON) dv/run_tests.py files $(SPLIT_LISTS)) || exit 1; \
	echo "gatesyn ref: $(SPLIT_UNIT) of the working tree"; \
	gatesyn ref --top $(SPLIT_UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $$eq/in/own.findings -o $$eq/in/own.v $$sources > $$eq/own.log 2>&1 || { \
	  tail -n 20 $$eq/own.log >&2; echo "equivalence reference failed" > $(SPLIT_DIR)/split-proof.rpt; exit 1; }; \
	cp $(SPLIT_DIR)/synth/$(SPLIT_UNIT).v $$eq/in/net.v; \
	cp -r $(SPLIT_DIR)/synth/stages $$eq/in/; \
	jobs="base own"; synth_net=net.v; \
	if test -s $(SPLIT_DIR)/synth/hints/copies/single.v; then \
	  cp -r $(SPLIT_DIR)/synth/hints/copies $$eq/in/; \
	  jobs="base copies own"; synth_net=copies/single.v; \
	fi; \
	libs=; for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do libs="$$libs, '$$lib'"; done; \
	common() { \
	  echo "input_paths:"; \
	  echo "  - ['in/$$1', 'in/$$4.boxes']"; \
	  echo "  - ['in/$$2', 'in/$$4.boxes']"; \
	  echo "verilog_design1_top: '$(SPLIT_UNIT)'"; \
	  echo "verilog_design2_top: '$(SPLIT_UNIT)'"; \
	  echo "liberty_files: [$${libs#, }]"; \
	  echo "clock: ['i_clk']"; \
	  echo "threads: $(SPLIT_CORES)"; \
	  echo "budget_wall_s: $(SPLIT_BUDGET_S)"; \
	  echo "budget_rss_gb: $$(($(SPLIT_MEMORY_GB) - 1))"; \
	  echo "report_json: $$3.json"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	}; \
	for golden in ref own; do \
	  job=$$golden; test $$golden = own || job=base; \
	  { common $$golden.v $$synth_net $$job $$golden.v; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "hints: ['in/stages']"; \
	  } > $$eq/$$job.yaml; \
	done; \
	{ common copies/single.v net.v copies ref.v; \
	  echo "mode: reset"; \
	  echo "hints: ['in/copies']"; \
	} > $$eq/copies.yaml; \
	first=0; : > $$eq/exit; \
	for job in $$jobs; do \
	  echo "eqcheck: $(SPLIT_UNIT), $$job job, log in $$eq/$$job.log"; \
	  ( cd $$eq && prlimit --as=$$(($(SPLIT_MEMORY_GB) * 1024 * 1024 * 1024)) \
	    eqcheck --config $$job.yaml > $$job.log 2>&1 ); status=$$?; \
	  echo "$$job $$status" >> $$eq/exit; \
	  tail -n 1 $$eq/$$job.log; \
	  test $$first != 0 || first=$$status; \
	done; \
	echo "equivalence exit $$first" > $(SPLIT_DIR)/split-proof.rpt; \
	test $$first = 0 || { echo "$@: $(SPLIT_UNIT) not proved equal to $(SPLIT_BASE) (eqcheck exit $$first)" >&2; exit 1; }; \
	echo "split-proof: $(SPLIT_UNIT) proved equal to $(SPLIT_BASE)"
