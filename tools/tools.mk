# Rules that name gatesyn, laypnr, Poppy or eqcheck, included by the root Makefile

.PHONY: elab test-sim synth

REQUIRED_TOOLS += gatesyn

# Elaboration
#
# The macro models are read as trusted sources and kept as black boxes, so
# gatesyn checks only our own logic around them. A list without a top gets one
# run per top, because gatesyn applies its netlist checks to the first top only.
ELAB_BLACKBOXES ?=
ELAB := gatesyn lint --rules chip --no-latches

elab:
	@$(no_builds) boxes="$(ELAB_BLACKBOXES)"; models=; \
	if test -f $(MACRO_LIST); then \
	  models=$$($(PYTHON) dv/run_tests.py files $(MACRO_LIST)) || exit 1; \
	  boxes="$$boxes $$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' $$models)"; \
	fi; \
	trusted=$$(for m in $$models; do echo --ours $$m; done; for b in $$boxes; do echo --blackbox $$b; done); \
	status=0; for build in $(CHECK_BUILDS); do \
	  $(build_list); $(build_tops); \
	  for t in $$tops; do \
	    echo "gatesyn lint: $$list ($$t)"; \
	    $(ELAB) --top $$t $$trusted -f $$list || status=1; \
	  done; \
	done; \
	test $$status = 0 && echo "elab: clean" || { echo "elab: FAILED" >&2; exit 1; }

# Benches on Poppy
#
# SIM_BENCHES holds the cocotb benches. Each one's Makefile is read with
# SIM=icarus, which gives the cocotb environment for the Icarus VPI library
# that Poppy loads, and tools/poppy.mk adds the rule that runs Poppy instead.
# A bench that lists its tests runs each in a Poppy process of its own. The
# known issues marked test-sim hold for this run only.
test-sim:
	$(RUN_TESTS) --run test-sim --out $(BUILD)/test-sim --include tools/poppy.mk --goal poppy-results \
	  --set POPPY_PER_TEST=1 --set SIM=icarus --set SIM_SEED=$(SEED) --set COCOTB_RANDOM_SEED=$(SEED) $(SIM_BENCHES)

# Synthesis and timing
#
# One top at the ASAP7 slow corner (RVT cells, SS, 0.63 V, 100 C) with the
# constraints of syn/. The macros come from their Liberty files, which are in
# ns, so they go after the cells, whose first file sets the units (ps). The
# barred cells are those that the ASAP7 platform bars. SYNTH_TOP and
# SYNTH_LISTS pick one unit, with the library lists ahead of its own, and each
# top gets its own folder. The netlist and the reports stay in that folder.
# SYNTH_PARAMS sets parameters of the top (NAME=VALUE) and SYNTH_DIR names
# another folder, for a unit at a reduced size.
SYNTH_TOP ?= nh_top
SYNTH_LISTS ?= rtl/nh.f
SYNTH_SDC ?= syn/nh_top.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_TIMEOUT ?= 3600
SYNTH_HINTS ?= 0
SYNTH_MEMORY_LIMIT ?=
SYNTH_PARAMS ?=
SYNTH_DIR ?= $(BUILD)/synth/$(SYNTH_TOP)
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth:
	@test -n "$(strip $(SYNTH_TOP))" || { echo "$@: SYNTH_TOP is empty" >&2; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "$@: FLOW_HOME is not set, so the ASAP7 libraries are not found" >&2; exit 1; }
	@test -n "$(SYNTH_MACRO_LIBS)" || { echo "$@: no macro Liberty files in $(ASAP7_LIB_DIR)" >&2; exit 1; }
	@for lib in $(SYNTH_CELL_LIBS) $(SYNTH_SDC); do \
	  test -f $$lib || { echo "$@: $$lib is missing" >&2; exit 1; }; \
	done
	@sources=$$($(PYTHON) dv/run_tests.py files $(SYNTH_LISTS)) || exit 1; \
	out=$(SYNTH_DIR); rm -rf $$out; mkdir -p $$out; \
	echo "gatesyn: $(SYNTH_TOP) from $(SYNTH_LISTS), log in $$out/synth.log"; \
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_SOURCES="$$sources" SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	  SYNTH_OUT=$$out SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_HINTS=$(SYNTH_HINTS) SYNTH_MEMORY_LIMIT=$(SYNTH_MEMORY_LIMIT) \
	  SYNTH_PARAMS="$(SYNTH_PARAMS)" \
	  timeout $(SYNTH_TIMEOUT) gatesyn tools/synth.tcl > $$out/synth.log 2>&1; \
	status=$$?; if test $$status != 0; then \
	  grep -m 5 '^ERROR' $$out/synth.log >&2; \
	  echo "$@: gatesyn ended with exit code $$status (124 is the $(SYNTH_TIMEOUT) s time-out)" >&2; exit 1; \
	fi; \
	$(PYTHON) tools/synth_report.py --json $$out/summary.json $$out

include tools/pnr.mk
include tools/gates.mk
include tools/rtl_eq.mk
