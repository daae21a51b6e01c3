# Formal proofs and the simulation of their properties, included by the root Makefile
#
# Each folder named in FORMAL_PROOFS holds a harness, its proof tasks
# (nh_fv_<name>.sby), a bench that drives the harness at random
# (nh_fv_<name>_tb.sv) and the bench's file list (sim.f). run.py fails on any
# task that does not pass. A bench passes only when the simulator exits 0 and
# the bench printed its own "finished" line, which it does only after every
# check it carries was exercised.
# The slowest folders come first, so that their tasks start first.
# The nh_rob and nh_mshr tasks took up to 900 s on a loaded machine, so
# every task has twice that. FORMAL_JOBS tasks run at once, and under an outer
# make -jN each also takes one of that make's slots before its limit starts.
# pfk, the k-induction of the pf harness, is left out because it does not
# close yet (formal README, Prefetch unit); make formal-prove
# FORMAL_PROOFS=pfk runs it.
FORMAL_PROOFS ?= mshr rob qmgr secded csr stream open csrjob disp check elog out ring slots decode victim lru fifo rr_arb wrr_arb find_first2 csadd pf
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 4
FORMAL_SIM_TIMEOUT ?= 600

include tools/formal_sim.mk

.PHONY: formal formal-prove formal-sim

formal: formal-prove formal-sim

formal-prove:
	$(PYTHON) formal/run.py --out $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS) \
	  $(FORMAL_PROOFS)

formal-sim:
	@test -n "$(strip $(FORMAL_PROOFS))" || { echo "make $@: FORMAL_PROOFS is empty, so no bench ran" >&2; exit 1; }
	@mkdir -p $(BUILD)/formal-sim; status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  bench=nh_fv_$${proof}_tb; log=$(BUILD)/formal-sim/$$proof.log; \
	  test -f formal/$$proof/sim.f || { echo "$$proof: formal/$$proof/sim.f is missing" >&2; status=1; continue; }; \
	  timeout $(FORMAL_SIM_TIMEOUT) $(FORMAL_SIM) -f formal/$$proof/sim.f --top $$bench --seed $(SEED) \
	    > $$log 2>&1; code=$$?; \
	  if [ $$code = 0 ] && grep -q "^$$bench: finished" $$log; then \
	    grep "^$$bench: finished" $$log; \
	  else \
	    echo "$$proof: FAILED (exit $$code, log $$log)" >&2; $(FORMAL_SIM_EXCERPT) $$log >&2; status=1; \
	  fi; \
	done; \
	test $$status = 0 && echo "formal-sim: every bench passed" || { echo "formal-sim: FAILED" >&2; exit 1; }
