# Layout and equivalence rules, included by tools/tools.mk
#
# Each unit is synthesized by the synth rule with hints for eqcheck, laid out
# by the stock OpenROAD-flow-scripts flow on laypnr, and its routed netlist is
# proved against the RTL by eqcheck. The layout settings are in syn/pnr/.

.PHONY: pnr pnr-unit pnr-report

# Small units first, then the large ones
PNR_UNITS ?= nh_pf nh_agen nh_qmgr nh_rob nh_regs nh_csr nh_out nh_deq nh_fin nh_red nh_upd nh_mshr nh_cache
PNR_CORES ?= 4
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_SDC := $(abspath $(SYNTH_SDC))
PNR_EXE ?= /usr/local/bin/laypnr
PNR_TIMEOUT ?= 7200
EQ_BUDGET_S ?= 3600
# PNR_PROVE=0 leaves the proof out of pnr-unit, so that it can run beside the
# next layout; pnr-report then fails until pnr-equivalence has run
PNR_PROVE ?= 1
pnr_list = rtl/$(subst nh_,,$(if $(filter nh_mshr,$(1)),nh_cache,$(1))).f

# Reduced sizes
#
# PNR_PARAMS sets parameters of the unit's top (NAME=VALUE, blank-separated),
# for a unit that is laid out and proved at a reduced size, such as
# PNR_PARAMS=NUM_MSHRS=32. Such a run keeps to build/pnr-<params>/ and
# build/synth/<unit>-<params>/, beside the full-size one.
PNR_PARAMS ?=
pnr_empty :=
pnr_blank := $(pnr_empty) $(pnr_empty)
PNR_VARIANT = $(subst =,,$(subst $(pnr_blank),-,$(strip $(PNR_PARAMS))))
PNR_ROOT = $(abspath $(BUILD)/pnr$(if $(PNR_VARIANT),-$(PNR_VARIANT)))
PNR_DIR = $(PNR_ROOT)/$(PNR_UNIT)
PNR_SYNTH_DIR = $(abspath $(BUILD)/synth/$(PNR_UNIT)$(if $(PNR_VARIANT),-$(PNR_VARIANT)))
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base

# Every unit in turn; a failed unit does not stop the next, but fails the run
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) syn/pnr/report.py $(foreach unit,$(PNR_UNITS),$(PNR_ROOT)/$(unit))

# One unit: synthesis, the flow from the netlist on, then the proof
pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "$@: PNR_UNIT is empty" >&2; exit 1; }
	@test -f $(call pnr_list,$(PNR_UNIT)) || { echo "$@: $(call pnr_list,$(PNR_UNIT)) is missing" >&2; exit 1; }
	@test -x $(PNR_EXE) || { echo "$@: $(PNR_EXE) is missing" >&2; exit 1; }
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)
	@echo "pnr: $(PNR_UNIT)$(if $(PNR_PARAMS), with $(PNR_PARAMS)), logs in $(PNR_DIR)"
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(PNR_UNIT) \
	  SYNTH_LISTS="rtl/common.f rtl/fp.f $(call pnr_list,$(PNR_UNIT))" \
	  SYNTH_PARAMS="$(PNR_PARAMS)" SYNTH_DIR=$(PNR_SYNTH_DIR) \
	  SYNTH_THREADS=$(PNR_CORES) SYNTH_HINTS=1 > $(PNR_DIR)/synth.log 2>&1; \
	  status=$$?; tail -n 20 $(PNR_DIR)/synth.log; \
	  test -s $(PNR_SYNTH_DIR)/$(PNR_UNIT).v || { echo "$@: no netlist for $(PNR_UNIT)" >&2; exit 1; }; \
	  test $$status = 0 || echo "$@: synthesis of $(PNR_UNIT) reported a failure, laid out all the same"
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_SYNTH_DIR)/$(PNR_UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "laypnr: $(PNR_UNIT) through the flow on $(PNR_CORES) cores"
	@timeout $(PNR_TIMEOUT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_DIR) \
	  PNR_UNIT=$(PNR_UNIT) PNR_NETLIST=$(PNR_RESULTS)/1_2_yosys.v PNR_SDC=$(PNR_SDC) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  finish > $(PNR_DIR)/flow.log 2>&1 || { \
	  tail -n 30 $(PNR_DIR)/flow.log >&2; echo "$@: the flow failed on $(PNR_UNIT)" >&2; exit 1; }
ifeq ($(PNR_PROVE),1)
	@proved=0; $(MAKE) --no-print-directory pnr-equivalence PNR_UNIT=$(PNR_UNIT) || proved=1; \
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) && test $$proved = 0
else
	@echo "pnr: $(PNR_UNIT) laid out, the proof is left to make pnr-equivalence PNR_UNIT=$(PNR_UNIT)$(if $(PNR_PARAMS), PNR_PARAMS=\"$(PNR_PARAMS)\")"
endif

# Equivalence of the routed netlist and the RTL, in three jobs
#
# synth.yaml proves the netlist of synthesis without its register copies
# (single.v of write_hints) against a reference of the RTL, with the stages of
# the same run. copies.yaml proves the netlist that the flow was given
# (1_2_yosys.v) against single.v under mode: reset, with the copies of the
# hints as the map. route.yaml proves the routed netlist against 1_2_yosys.v
# register by register (registers: paired). Layout keeps every register under
# its name and changes only the logic between them, so the last job checks
# combinational cones alone. The claims of mode: reset and of paired registers
# are at least as strong as that of mode: replace, so the three together prove
# the routed netlist against the RTL under mode: replace.
#
# One job from the reference to 1_2_yosys.v with the stages and the hints
# together, as the rule was first written, took 11 min on nh_mshr at 32 MSHRs
# and gave no answer at full size, where synth.yaml alone took 2.5 min at 32
# MSHRs. A unit whose hints hold no copies goes without copies.yaml, and
# synth.yaml then proves 1_2_yosys.v itself.
#
# eqcheck refuses a path through a link and inputs in its working folder, so
# the reference, the netlists and the hints are copied one folder below it.
# The flow writes the routed netlist without fill and tap cells. The reset is
# named, because without it no relation between the registers of nh_regs was
# found (exit 2): a register that the RTL resets may power up in a state that
# the RTL never reaches. Each job runs under prlimit with EQ_MEMORY_GB of
# address space, and budget_rss_gb is set a gigabyte below that, so that the
# job ends with an answer of its own before the limit is reached. At a reduced
# size an index field of the package's full width can read past the end of a
# smaller table, which the reference gives as x, so golden_x is dont_care
# there. Only exit 0 passes in each job; the first code that is not 0 goes to
# equivalence.rpt for the report script, and each job's code to its own line
# in eq/exit.
EQ_MEMORY_GB ?= 12
EQ_THREADS ?= $(PNR_CORES)
EQ_GOLDEN_X ?= $(if $(PNR_PARAMS),dont_care,free)

.PHONY: pnr-equivalence
pnr-equivalence:
	@eq=$(PNR_DIR)/eq; rm -rf $$eq; mkdir -p $$eq/in; \
	for netlist in 1_2_yosys.v 6_final.v; do \
	  test -s $(PNR_RESULTS)/$$netlist || { echo "$@: $(PNR_RESULTS)/$$netlist is missing" >&2; exit 1; }; \
	done; \
	for folder in stages hints; do \
	  test -d $(PNR_SYNTH_DIR)/$$folder || { echo "$@: $(PNR_SYNTH_DIR)/$$folder is missing" >&2; exit 1; }; \
	done; \
	cmp -s $(PNR_SYNTH_DIR)/$(PNR_UNIT).v $(PNR_RESULTS)/1_2_yosys.v || { \
	  echo "$@: $(PNR_SYNTH_DIR) is not the synthesis run that the flow was given" >&2; exit 1; }; \
	sources=$$($(PYTHON) dv/run_tests.py files rtl/common.f rtl/fp.f $(call pnr_list,$(PNR_UNIT))) || exit 1; \
	echo "gatesyn ref: $(PNR_UNIT)$(if $(PNR_PARAMS), with $(PNR_PARAMS))"; \
	gatesyn ref --top $(PNR_UNIT) $(addprefix -G ,$(PNR_PARAMS)) \
	  $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $$eq/in/ref.findings -o $$eq/in/ref.v $$sources > $$eq/ref.log 2>&1 || { \
	  tail -n 20 $$eq/ref.log >&2; echo "equivalence reference failed" > $(PNR_DIR)/equivalence.rpt; exit 1; }; \
	cp $(PNR_RESULTS)/1_2_yosys.v $$eq/in/net.v; \
	cp $(PNR_RESULTS)/6_final.v $$eq/in/routed.v; \
	cp -r $(PNR_SYNTH_DIR)/stages $$eq/in/; \
	jobs="route synth"; synth_net=net.v; \
	if test -s $(PNR_SYNTH_DIR)/hints/copies/single.v; then \
	  cp -r $(PNR_SYNTH_DIR)/hints/copies $$eq/in/; \
	  jobs="route copies synth"; synth_net=copies/single.v; \
	fi; \
	libs=; for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do libs="$$libs, '$$lib'"; done; \
	common() { \
	  echo "input_paths:"; \
	  echo "  - ['in/$$1', 'in/ref.v.boxes']"; \
	  echo "  - ['in/$$2', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_UNIT)'"; \
	  echo "verilog_design2_top: '$(PNR_UNIT)'"; \
	  echo "liberty_files: [$${libs#, }]"; \
	  echo "clock: ['i_clk']"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "budget_rss_gb: $$(($(EQ_MEMORY_GB) - 1))"; \
	  echo "report_json: $$3.json"; \
	}; \
	{ common ref.v $$synth_net synth; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/stages']"; \
	} > $$eq/synth.yaml; \
	{ common copies/single.v net.v copies; \
	  echo "mode: reset"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/copies']"; \
	} > $$eq/copies.yaml; \
	{ common net.v routed.v route; \
	  echo "registers: paired"; \
	} > $$eq/route.yaml; \
	first=0; : > $$eq/exit; \
	for job in $$jobs; do \
	  echo "eqcheck: $(PNR_UNIT), $$job job, log in $$eq/$$job.log"; \
	  ( cd $$eq && prlimit --as=$$(($(EQ_MEMORY_GB) * 1024 * 1024 * 1024)) \
	    eqcheck --config $$job.yaml > $$job.log 2>&1 ); status=$$?; \
	  echo "$$job $$status" >> $$eq/exit; \
	  tail -n 1 $$eq/$$job.log; \
	  test $$first != 0 || first=$$status; \
	done; \
	echo "equivalence exit $$first" > $(PNR_DIR)/equivalence.rpt; \
	test $$first = 0 || { echo "$@: $(PNR_UNIT) not proved equal (eqcheck exit $$first)" >&2; exit 1; }
