# Equivalence of a unit's RTL with an earlier version of it, included by
# tools/tools.mk
#
# A change meant to keep the logic, such as moving part of a module into a
# file of its own, is proved by synthesizing the current RTL with its stages,
# as make pnr does, and proving that netlist against a reference of the
# earlier RTL under mode: replace. RTL_EQ_TREE is a checkout of the earlier
# version (git worktree add or git archive), whose own dv/run_tests.py
# resolves its file lists. A proof that does not finish within
# RTL_EQ_BUDGET_S ends with exit code 2, which fails the rule like any code
# but 0. RTL_EQ_UNSET_REGISTERS=chosen_after_reset lets the value of a
# register that no reset sets be picked after the reset, a weaker claim that
# eqcheck names in its verdict. A split of nh_csr found no relation between
# its registers without it.
#
#   make rtl-equivalence RTL_EQ_UNIT=nh_csr RTL_EQ_TREE=../ref
RTL_EQ_UNIT ?=
RTL_EQ_TREE ?=
RTL_EQ_BUDGET_S ?= 3000
RTL_EQ_UNSET_REGISTERS ?=
RTL_EQ_DIR = $(abspath $(BUILD)/rtl-eq/$(RTL_EQ_UNIT))
rtl_eq_lists = rtl/common.f rtl/fp.f $(call pnr_list,$(RTL_EQ_UNIT))

.PHONY: rtl-equivalence
rtl-equivalence:
	@test -n "$(RTL_EQ_UNIT)" || { echo "$@: RTL_EQ_UNIT is empty" >&2; exit 1; }
	@test -f "$(RTL_EQ_TREE)/dv/run_tests.py" || { echo "$@: RTL_EQ_TREE holds no checkout" >&2; exit 1; }
	@rm -rf $(RTL_EQ_DIR); mkdir -p $(RTL_EQ_DIR)/eq/in
	@$(MAKE) --no-print-directory synth SYNTH_TOP=$(RTL_EQ_UNIT) SYNTH_LISTS="$(rtl_eq_lists)" \
	  SYNTH_DIR=$(RTL_EQ_DIR)/synth SYNTH_THREADS=$(PNR_CORES) SYNTH_HINTS=1 \
	  > $(RTL_EQ_DIR)/synth.log 2>&1 || { tail -n 20 $(RTL_EQ_DIR)/synth.log >&2; \
	  echo "$@: synthesis of $(RTL_EQ_UNIT) failed" >&2; exit 1; }
	@eq=$(RTL_EQ_DIR)/eq; tree=$(abspath $(RTL_EQ_TREE)); \
	sources=$$($(PYTHON) $$tree/dv/run_tests.py files $(addprefix $$tree/,$(rtl_eq_lists))) || exit 1; \
	echo "gatesyn ref: $(RTL_EQ_UNIT) of $(RTL_EQ_TREE)"; \
	gatesyn ref --top $(RTL_EQ_UNIT) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
	  --findings $$eq/in/ref.findings -o $$eq/in/ref.v $$sources > $$eq/ref.log 2>&1 || { \
	  tail -n 20 $$eq/ref.log >&2; echo "$@: reference failed" >&2; exit 1; }; \
	net=net.v; cp $(RTL_EQ_DIR)/synth/$(RTL_EQ_UNIT).v $$eq/in/net.v; \
	cp -r $(RTL_EQ_DIR)/synth/stages $$eq/in/; \
	if test -s $(RTL_EQ_DIR)/synth/hints/copies/single.v; then \
	  cp -r $(RTL_EQ_DIR)/synth/hints/copies $$eq/in/; net=copies/single.v; \
	fi; \
	libs=; for lib in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do libs="$$libs, '$$lib'"; done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/$$net', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(RTL_EQ_UNIT)'"; \
	  echo "verilog_design2_top: '$(RTL_EQ_UNIT)'"; \
	  echo "liberty_files: [$${libs#, }]"; \
	  echo "clock: ['i_clk']"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(RTL_EQ_BUDGET_S)"; \
	  echo "budget_rss_gb: $$(($(EQ_MEMORY_GB) - 1))"; \
	  echo "report_json: rtl.json"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/stages']"; \
	  $(if $(RTL_EQ_UNSET_REGISTERS),echo "unset_registers: $(RTL_EQ_UNSET_REGISTERS)";) \
	} > $$eq/rtl.yaml; \
	echo "eqcheck: $(RTL_EQ_UNIT) against $(RTL_EQ_TREE), log in $$eq/rtl.log"; \
	( cd $$eq && prlimit --as=$$(($(EQ_MEMORY_GB) * 1024 * 1024 * 1024)) \
	  eqcheck --config rtl.yaml > rtl.log 2>&1 ); status=$$?; \
	tail -n 1 $$eq/rtl.log; echo "rtl equivalence exit $$status" > $(RTL_EQ_DIR)/equivalence.rpt; \
	test $$status = 0 || { echo "$@: $(RTL_EQ_UNIT) not proved equal (eqcheck exit $$status)" >&2; exit 1; }
