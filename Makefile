# Nuthatch-SLS checks (the rules that name particular tools are in tools/tools.mk)

SHELL := bash
PYTHON ?= python3
BUILD := build
SEED ?= 1

# Registered builds and benches
#
# Each build is a file list with its top after a colon. A list without a top
# is checked once for every module in it that nothing instantiates. Anything
# registered here that is missing fails the target.
CHECK_BUILDS ?= rtl/nh.f:nh_top
MACRO_LIST ?= rtl/macros.f
BENCHES ?= common fp red fin regs cache pf upd csr model top
SIM_BENCHES ?= fp top
BENCH_DIR ?= dv/tests
KNOWN_ISSUES ?= dv/known_issues.txt
# Wall-clock limit of each bench in seconds, and the processes that the
# benches and their tests share. The benches run at once, and the top bench
# runs its tests as separate processes. Under an outer make -jN (as in CI)
# they take their processes from that make's N instead of TEST_JOBS, and the
# bench with the longest limit starts first. On 8 cores shared with other builds
# the model bench took 1.5 minutes, regs 1, common, fin, fp and red 2.5 to 4.5,
# cache 5, and top 27: its build and then its longest test, the ring count
# wrap, which alone took 17. With the whole update unit in it, the upd bench
# took 9 minutes on three jobs alone, most of it the coverage build.
# These limits hold on 8 cores. With fewer cores the same CPU work takes
# longer, so each limit, and that of a mutant, is multiplied by 8 / cores,
# rounded up. On two cores the top bench took longer than 2,700 s.
CORES := $(shell nproc)
LIMIT_SCALE := $(shell cores=$(CORES); echo $$(( cores >= 8 ? 1 : (cores + 7) / cores )))
scaled_limit = $(shell echo $$(( $(1) * $(LIMIT_SCALE) )))
BENCH_TIMEOUT ?= $(call scaled_limit,600) cache=$(call scaled_limit,900) upd=$(call scaled_limit,1500) \
  top=$(call scaled_limit,2700)
TEST_JOBS ?= $(shell nproc)
RUN_TESTS = $(PYTHON) dv/run_tests.py --benches $(BENCH_DIR) --known $(KNOWN_ISSUES) \
  $(foreach limit,$(BENCH_TIMEOUT),--timeout $(limit)) --jobs $(TEST_JOBS)

# Lint settings
#
# slang waivers: a unique case may keep a default arm. unique still checks that
# no two items overlap, and the default gives unlisted encodings a set value. A
# size cast to a width derived from parameters is a no-op only for some
# parameter values (nh_find_first with N a power of two), so it is kept.
#
# Verilator waivers: nh_pkg names two struct fields queue and double, legal in
# SystemVerilog, which Verilator only renames for its C++ output. A library
# output that a unit does not need is left open by an empty named connection.
VERILATOR_LINT := verilator --lint-only --quiet-stats -Wall --assert -Wno-SYMRSVDWORD -Wno-PINCONNECTEMPTY
SLANG_LINT := slang -q -Wextra -Werror -Wno-case-redundant-default -Wno-useless-cast

# Verilator waiver for a list linted without its top: the package constants
# serve the whole design, so one library module alone leaves most of them unused.
LIBRARY_WAIVERS := -Wno-UNUSEDPARAM

# Test settings
#
# Every register and memory starts from a seeded random value, so that state
# which is not reset shows up as a failure.
TEST_ARGS := \
  --append 'COMPILE_ARGS=--assert --x-assign unique --x-initial unique' \
  --append 'COCOTB_PLUSARGS=+verilator+rand+reset+2 +verilator+seed+$(SEED)' \
  --set SIM=verilator \
  --set COCOTB_RANDOM_SEED=$(SEED)

# Shell helpers for lint and elab
no_builds = $(if $(strip $(CHECK_BUILDS)),,echo "$@: CHECK_BUILDS is empty" >&2; exit 1;)
build_list = list=$${build%%:*}; top=$${build\#*:}; [ "$$top" != "$$build" ] || top=; \
  test -f $$list || { echo "$@: $$list is registered but missing" >&2; exit 1; }
build_tops = tops=$$(echo $${top:-$$(slang --ignore-unknown-modules -f $$list | sed -n '/^Top level design units:/,/^$$/s/^ \+//p')}); \
  test -n "$$tops" || { echo "$@: no top found in $$list" >&2; exit 1; }
macro_args = $(if $(wildcard $(MACRO_LIST)),-f $(MACRO_LIST))

.DEFAULT_GOAL := help
.PHONY: help check-tools lint test test-models model coverage formal mutants clean

# Commands that CI needs on PATH (tools/tools.mk adds its own)
REQUIRED_TOOLS := make g++ $(PYTHON) cocotb-config verilator slang

help:
	@echo "make lint          Verilator -Wall and slang on every build in CHECK_BUILDS"
	@echo "make test          every bench in BENCHES on Verilator, assertions on"
	@echo "make test-models   build the models of MODEL_BENCHES as make test does, run nothing"
	@echo "make test-sim      every bench in SIM_BENCHES on the event-driven simulator"
	@echo "make elab          synthesis elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make model         the Murphi models, outside CI (MODEL_ARGS=\"faults train_msgs\": one model and its faults)"
	@echo "make check-tools   the version of every tool that CI needs"
	@echo "make mutants       the mutation test on the benches in MUTANT_BENCHES"
	@echo "make synth         synthesis and timing of nh_top (outside CI)"
	@echo "make formal        the proofs of formal/, then their properties in the simulator"
	@echo "make coverage      line, branch and cover point coverage (needs lcov)"
	@echo "make pnr           layout of every unit at two corners, with equivalence (outside CI)"
	@echo "make pnr-equivalence-aig PNR_UNIT=U  open equivalence proof of a laid-out unit (Yosys, ABC)"
	@echo "make rtl-equivalence RTL_EQ_UNIT=U RTL_EQ_BASE=C  the unit's RTL proved equal to its RTL at commit C (outside CI)"
	@echo "make gates         the nh_top netlist through reset from x and one top test (outside CI)"
	@echo "CI runs: make -j\$$(nproc) test-models && make -j\$$(nproc) --output-sync=target lint elab test coverage formal mutants"

check-tools:
	@missing=; for t in $(REQUIRED_TOOLS); do command -v $$t >/dev/null || missing="$$missing $$t"; done; \
	test -z "$$missing" || { echo "$@: not on PATH:$$missing" >&2; exit 1; }; \
	for t in $(REQUIRED_TOOLS); do echo "$$t: $$($$t --version 2>&1 | head -n 1)"; done

lint:
	@$(no_builds) status=0; for build in $(CHECK_BUILDS); do \
	  $(build_list); $(build_tops); \
	  echo "slang: $$list ($$tops)"; \
	  $(SLANG_LINT) $$(printf -- '--top %s ' $$tops) $(macro_args) -f $$list || status=1; \
	  for t in $$tops; do \
	    echo "verilator: $$list ($$t)"; \
	    $(VERILATOR_LINT) $$(test -n "$$top" || echo $(LIBRARY_WAIVERS)) --top-module $$t $(macro_args) -f $$list || status=1; \
	  done; \
	done; \
	test $$status = 0 && echo "lint: clean" || { echo "lint: FAILED" >&2; exit 1; }

test:
	$(RUN_TESTS) --out $(BUILD)/test $(TEST_ARGS) $(BENCHES)

# The models of the benches in MODEL_BENCHES, built as make test builds them
# and not run. CI builds the top bench's model first, alone on every core,
# because that build and the bench's longest test are the longest chain of
# the run, and make test then finds it up to date.
MODEL_BENCHES ?= top
test-models:
	$(RUN_TESTS) --out $(BUILD)/test $(TEST_ARGS) --build-only $(MODEL_BENCHES)

# MODEL_ARGS is passed to model/run.sh: "faults" and model names
MODEL_ARGS ?=
model:
	@test -x model/run.sh || { echo "$@: model/run.sh is missing or not executable" >&2; exit 1; }
	model/run.sh $(MODEL_ARGS)


clean:
	rm -rf $(BUILD)/test $(BUILD)/test-sim $(BUILD)/formal $(BUILD)/formal-sim $(BUILD)/coverage

include tools/tools.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include dv/coverage/coverage.mk
include syn/pnr/aig.mk
