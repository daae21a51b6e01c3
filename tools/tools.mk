# Rules that name gatesyn, laypnr, Poppy or eqcheck, included by the root Makefile

.PHONY: elab test-sim synth pnr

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
test-sim:
	$(RUN_TESTS) --out $(BUILD)/test-sim --include tools/poppy.mk --goal poppy-results \
	  --set SIM=icarus --set SIM_SEED=$(SEED) --set COCOTB_RANDOM_SEED=$(SEED) $(SIM_BENCHES)

synth pnr:
	@echo "make $@: not built yet, so this check fails" >&2; exit 1
