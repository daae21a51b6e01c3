# Equivalence of a unit's RTL with its RTL at an earlier commit, included by
# tools/tools.mk
#
#   make rtl-equivalence RTL_EQ_UNIT=nh_mshr RTL_EQ_BASE=<commit> RTL_EQ_FOLD=u_hint
#
# For a change that must keep the logic, such as a file split. The tree of
# RTL_EQ_BASE is taken with git archive into build/rtl-eq/<unit>/base/ and
# the unit is synthesized there by that tree's own synth rule with the
# settings of pnr-unit. gatesyn gives the same netlist for the same inputs,
# so where the commit holds the RTL of the unit's last layout, this is the
# netlist that the layout was given, and the proof carries the layout over to
# the new RTL. A later run against the same commit takes the netlist again.
# A synthesis that misses the clock is reported and proved all the same.
#
# The jobs are those of pnr-equivalence less the route job: copies proves the
# netlist with its register copies against the one without, and synth proves
# the one without against a reference of the working tree's RTL, with the
# stages of the earlier synthesis as hints. Only exit code 0 passes in each
# job, and a job that runs out of RTL_EQ_BUDGET_S ends with code 2.
#
# RTL_EQ_FOLD names instances that the change added (u_hint). The registers
# under them are renamed in the reference as if they sat one level up, where
# the earlier stages have them. Without it the synth job of the nh_mshr split
# gave no answer in its hour. The names only guide the search.
#
# RTL_EQ_UNSET_REGISTERS=chosen_after_reset lets the synth job pick the value
# of a register that no reset sets after the reset, a weaker claim that
# eqcheck names in its verdict. The nh_csr_reads split was proved only so.
RTL_EQ_UNIT ?=
RTL_EQ_BASE ?=
RTL_EQ_FOLD ?=
RTL_EQ_UNSET_REGISTERS ?=
RTL_EQ_BUDGET_S ?= $(EQ_BUDGET_S)
RTL_EQ_DIR = $(abspath $(BUILD)/rtl-eq/$(RTL_EQ_UNIT))

.PHONY: rtl-equivalence
rtl-equivalence:
	@test -n "$(RTL_EQ_UNIT)" || { echo "$@: RTL_EQ_UNIT is empty" >&2; exit 1; }
	@test -n "$(RTL_EQ_BASE)" || { echo "$@: RTL_EQ_BASE names no commit" >&2; exit 1; }
	@test -f $(call pnr_list,$(RTL_EQ_UNIT)) || { echo "$@: $(call pnr_list,$(RTL_EQ_UNIT)) is missing" >&2; exit 1; }
	@commit=$$(git rev-parse --verify -q "$(RTL_EQ_BASE)^{commit}") || { \
	  echo "$@: $(RTL_EQ_BASE) is no commit" >&2; exit 1; }; \
	dir=$(RTL_EQ_DIR); list=$(call pnr_list,$(RTL_EQ_UNIT)); \
	if test "$$(cat $$dir/synth/commit 2>/dev/null)" = $$commit && test -s $$dir/synth/$(RTL_EQ_UNIT).v; then \
	  echo "gatesyn: $(RTL_EQ_UNIT) at $$commit, taken from $$dir/synth"; \
	else \
	  rm -rf $$dir; mkdir -p $$dir/base; \
	  git archive $$commit | tar -x -C $$dir/base || exit 1; \
	  test -f $$dir/base/$$list || { echo "$@: $$list is missing at $$commit" >&2; exit 1; }; \
	  echo "gatesyn: $(RTL_EQ_UNIT) at $$commit, log in $$dir/synth/synth.log"; \
	  $(MAKE) --no-print-directory -C $$dir/base synth SYNTH_TOP=$(RTL_EQ_UNIT) \
	    SYNTH_LISTS="rtl/common.f rtl/fp.f $$list" SYNTH_DIR=$$dir/synth \
	    SYNTH_THREADS=$(PNR_CORES) SYNTH_HINTS=1 > $$dir/synth.out 2>&1; \
	  status=$$?; tail -n 8 $$dir/synth.out; \
	  test -s $$dir/synth/$(RTL_EQ_UNIT).v || { echo "$@: no netlist of $(RTL_EQ_UNIT) at $$commit" >&2; exit 1; }; \
	  test $$status = 0 || echo "$@: synthesis of $(RTL_EQ_UNIT) at $$commit reported a failure, proved all the same"; \
	  echo $$commit > $$dir/synth/commit; \
	fi; \
	for folder in stages hints; do \
	  test -d $$dir/synth/$$folder || { echo "$@: $$dir/synth/$$folder is missing" >&2; exit 1; }; \
	done; \
	eq=$$dir/eq; rm -rf $$eq; mkdir -p $$eq/in; \
	sources=$$($(PYTHON) dv/run_tests.py files rtl/common.f rtl/fp.f $$list) || exit 1; \
	echo "gatesyn ref: $(RTL_EQ_UNIT) of the working tree"; \
	gatesyn ref --top $(RTL_EQ_UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $$eq/in/ref.findings -o $$eq/in/ref.v $$sources > $$eq/ref.log 2>&1 || { \
	  tail -n 20 $$eq/ref.log >&2; echo "$@: the reference failed" >&2; exit 1; }; \
	$(if $(strip $(RTL_EQ_FOLD)),$(PYTHON) tools/rtl_eq_fold.py $$eq/in/ref.v $(RTL_EQ_FOLD) || exit 1;) \
	cp $$dir/synth/$(RTL_EQ_UNIT).v $$eq/in/net.v; \
	cp -r $$dir/synth/stages $$eq/in/; \
	jobs=synth; synth_net=net.v; \
	if test -s $$dir/synth/hints/copies/single.v; then \
	  cp -r $$dir/synth/hints/copies $$eq/in/; \
	  jobs="copies synth"; synth_net=copies/single.v; \
	fi; \
	libs=; for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do libs="$$libs, '$$lib'"; done; \
	common() { \
	  echo "input_paths:"; \
	  echo "  - ['in/$$1', 'in/ref.v.boxes']"; \
	  echo "  - ['in/$$2', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(RTL_EQ_UNIT)'"; \
	  echo "verilog_design2_top: '$(RTL_EQ_UNIT)'"; \
	  echo "liberty_files: [$${libs#, }]"; \
	  echo "clock: ['i_clk']"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(RTL_EQ_BUDGET_S)"; \
	  echo "budget_rss_gb: $$(($(EQ_MEMORY_GB) - 1))"; \
	  echo "report_json: $$3.json"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	}; \
	{ common ref.v $$synth_net synth; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "hints: ['in/stages']"; \
	  $(if $(RTL_EQ_UNSET_REGISTERS),echo "unset_registers: $(RTL_EQ_UNSET_REGISTERS)";) \
	} > $$eq/synth.yaml; \
	{ common copies/single.v net.v copies; \
	  echo "mode: reset"; \
	  echo "hints: ['in/copies']"; \
	} > $$eq/copies.yaml; \
	first=0; : > $$eq/exit; \
	for job in $$jobs; do \
	  echo "eqcheck: $(RTL_EQ_UNIT), $$job job, log in $$eq/$$job.log"; \
	  start=$$(date +%s); \
	  ( cd $$eq && prlimit --as=$$(($(EQ_MEMORY_GB) * 1024 * 1024 * 1024)) \
	    eqcheck --config $$job.yaml > $$job.log 2>&1 ); status=$$?; \
	  echo "$$job $$status $$(($$(date +%s) - start)) s" >> $$eq/exit; \
	  tail -n 1 $$eq/$$job.log; \
	  test $$first != 0 || first=$$status; \
	done; \
	echo "rtl equivalence exit $$first" > $$dir/equivalence.rpt; \
	test $$first = 0 || { echo "$@: $(RTL_EQ_UNIT) not proved equal to $(RTL_EQ_BASE) (eqcheck exit $$first)" >&2; exit 1; }; \
	echo "rtl-equivalence: $(RTL_EQ_UNIT) of the working tree proved equal to $(RTL_EQ_BASE) ($$commit)"
