CI time
=======

The CI run is one make whose parts share the machine's cores: the top
bench's model build and its tests, the unit benches, the proofs, the
mutation test, lint, elaboration and the coverage merge. On two cores a run
cannot take less than its CPU time over two, so there the CPU time sets the
run's length. On eight cores the longest chain sets it as well, which is the
top bench's model build followed by ``test_ring_counts_wrap``. This note gives
where the CPU time goes, how it was measured and what was changed to cut it.

Measuring
---------

Every part was measured on its own on the 8-core machine, while other builds
and simulations ran on it (load average 18 to 29). Wall times there were two
to four times the CPU times, so the tables give CPU times, which depend far
less on the load. The CPU time of a part is the user and system time of its
process and of every process under it.

* ``make test`` prints the CPU time of each bench, and the top bench writes
  the CPU time of every test process to ``build/test/top/cpu.txt``, the most
  costly first.
* ``dv/mutants/run.py`` prints the CPU time of each unmutated run and each
  row, and writes it to ``build/mutants/results.tsv``.
* ``formal/run.py`` gives the CPU time of the processes of each task, and
  each group below was also timed as a whole.
* The model build and lint were timed as a whole.

The figures come from these runs, on the tree of this note:

* the top bench as ``make test`` builds and runs it, four tests at a time
  (``make BUILD=build/base test-models TEST_JOBS=4 BUILD_JOBS=4``, then
  ``make BUILD=build/base test BENCHES=top TEST_JOBS=4 BUILD_JOBS=4``)
* the other benches (``make test BENCHES="common fp red fin regs cache pf
  model" TEST_JOBS=2``)
* the top-level mutants, every row on one build (``run.py --jobs 2
  --build-jobs 1 --baseline-build-jobs 2 --opt=-O0 top``, and again with
  ``--opt=-O1``), and three rows with a copy each as before (``run.py
  --copy-each --ids M09,M19,M22`` with the same settings at ``-O0``)
* the mutants of the fp, cache, red and fin benches, on one build per bench
  (``run.py fp`` and ``run.py cache red fin``) and with a copy per row
  (``run.py --copy-each fp cache red fin``)
* the proofs in two groups, the small folders one task at a time and the
  others two at a time (``formal/run.py --jobs 1`` and ``--jobs 2``)
* ``make lint`` and ``make elab``

The coverage merge and ``make formal-sim`` were not measured, and their
figures below are estimates.
The top-level mutants with a copy per row were not run as a whole either, and
their figure is worked out from the three rows that were.

Where the time goes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Part
     - Before (CPU-min)
     - After (CPU-min)
     - Source
   * - top bench model build (coverage, ``-O3``)
     - 11.5
     - 11.5
     - measured, 688 s
   * - top bench tests (112 processes)
     - 34.1
     - 34.1
     - measured, table below
   * - other benches with their builds
     - 11.9
     - 11.9
     - measured: cache 226 s, red 120, fp 116, fin 92, common 62, regs 41,
       pf 28, model 27
   * - top-level mutants (28 rows)
     - about 68
     - 9.0
     - after measured, before estimated (Mutation test below)
   * - fp, cache, red and fin mutants (13 rows)
     - 11.7
     - 10.1
     - measured
   * - common and pf mutants (4 rows)
     - 2.4
     - 2.4
     - measured after, unchanged (``make -j3 mutants MUTANT_BENCHES="common
       pf"``, 145 s)
   * - proofs (``make formal-prove``, 74 tasks)
     - 29.4
     - 29.4
     - measured
   * - simulation of the proof properties (``make formal-sim``)
     - 3
     - 3
     - estimated
   * - lint, elaboration, coverage merge, tool checks
     - 3
     - 3
     - estimated (lint measured at 19 s, elaboration at 1.4 s)
   * - whole run
     - about 175
     - about 115
     - sum of the rows

Two clean-clone runs of ``bash .ci/run`` on the 8-core machine used 161 and
270 CPU-minutes. Both shared the machine with other heavy work, and the CPU
time of a part grows with the load, so these sums and those runs are not
exactly comparable.

With 115 CPU-minutes, a run on a 2-core machine needs at least 58 minutes for
the checks, and about 65 to 70 with the installs and the stretches where one
core waits (the top model's Verilator step runs on one thread). Ten to twenty
more top tests of the usual kind (8 CPU-seconds each on average, outside the
five long ones) add about 3 CPU-minutes. On eight cores the same work is about
14.5 minutes of full use, and the chain of the top model build and
``test_ring_counts_wrap`` about 11, so we expect 17 to 20 minutes on an
otherwise idle machine. Neither figure has been run yet. The cut is about a
third of the CPU time, not the half that was aimed at, because the two
largest parts that are left, the top bench's tests and the proofs, are bound
by the model and the solvers (below).

Top bench
---------

The top bench's tests took 34.1 CPU-minutes, and five of them 19.6 of those.
A second run of the whole bench on the same build, four tests at a time at a
lower load (16 to 22), took 30.1 CPU-minutes, ``test_ring_counts_wrap`` 393 s
of them. The table gives the first run.

.. list-table::
   :header-rows: 1
   :widths: 50 15 15 20

   * - Test
     - CPU (s)
     - Cycles
     - Cycles per CPU second
   * - ``test_ring_counts_wrap``
     - 454
     - 916,736
     - 2,020
   * - ``test_mean_long_bag``
     - 222
     - about 525,000
     - about 2,370
   * - ``test_delta_mean_long_bag``
     - 222
     -
     -
   * - ``test_generation_wrap``
     - 199
     -
     -
   * - ``test_largest_batch``
     - 79
     -
     -
   * - the other 107 processes
     - 2 to 59 each, 869 in all
     -
     -

To find the floor, a probe test (not kept) made the environment and then let
40,000 cycles pass in three ways on the build of ``make test``. With Python
waiting on a timer, the model ran 2,585 cycles per CPU second. With a Python
task woken at every edge it ran 2,259, and with the random pause task of
``set_backpressure(0.2)`` running as well, 1,914. So the model costs about
0.39 ms of CPU a cycle with nothing to do, and the long tests run close to
that floor.

``perf`` on the running test processes split their time as follows.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Test
     - Model
     - Python
     - Other
   * - ``test_mean_long_bag``
     - 96.5%
     - 1.5%
     - 2%
   * - ``test_ring_counts_wrap``
     - 83%
     - 14.5%
     - 2.5%
   * - ``test_fp32_sum_all_queues`` (10,615 cycles, start included)
     - 45%
     - 41%
     - 14%

Within the model, about 12% goes to the logic that Verilator evaluates again
at every evaluation because it depends on an input of ``nh_tb_top`` (its
``ico`` functions, most of them reached from ``rst_n``), and 7 to 8% to
Verilator's assertion controls, which every assertion calls twice out of line
(``assertCtlGet`` and ``assertOnMask``). The rest is the design's own logic
with its coverage counters. cProfile of ``test_ecc_matrix`` put 3.4 s of its
17 s in Python, most of it in cocotbext-axi's register master (2,534 reads),
and of a 4,096-job run of the ring test 6.3 s of 26.6 s, spread over
cocotbext-axi's channel tasks for the descriptor reads and record writes
(about one signal write a cycle). Importing the reference model costs each
test process about 0.5 s, nearly all of it in ml_dtypes.

So the top bench is bound by the model. Moving the Python side into the bench
top could save at most 15% of the longest test and almost nothing of the next
three. The per-cycle pause task runs only in the five tests with random
backpressure, which took 74 CPU-seconds together, so moving it into
SystemVerilog would save well under a minute. We left the bench as it is.
Two changes that could cut the model's own cost were not tried: registering
the inputs of ``nh_top`` on the falling edge in the bench, which would take
them out of Verilator's per-evaluation logic but changes when the design sees
a test's write, and link-time optimization, which would inline the assertion
controls but makes the model build much longer. Moving the control master's
slaves into the bench top, as was done for the read ports, would take most
of the Python share of the ring test.

Mutation test
-------------

Each top-level row used to build a copy of the whole top model at ``-O0``:
Verilator, then every C++ file that the fault changed, the rest from the
compiler cache. The three rows run that way took 129, 129 and 79 CPU-seconds
(M09, M19, M22), of which their killing tests took 4 to 9, after an unmutated
build and run of 154 CPU-seconds. The rows now share one build, with each fault
behind a run-time switch (mutation test README, One build per bench), so a
row costs only its tests.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Top-level mutants
     - Copy per row, ``-O0``
     - One build, ``-O0``
     - One build, ``-O1``
   * - unmutated build and its 22 named tests
     - about 370 s
     - about 370 s
     - 293 s
   * - a row that fails early
     - 79 to 129 s
     - 7 to 22 s wall
     - 4 to 6 s
   * - a row whose test runs to its cycle watchdog (M16, M21, M23, M49)
     - about 100 s more than the test
     - 113 to 196 s wall
     - 15 to 29 s
   * - all 28 rows with the unmutated run
     - about 68 min
     - 19.0 min (M40 on a copy)
     - 9.0 min

The first column is worked out from the three rows above, the test times of
the second column and the unmutated run of 22 tests. The second run was made
before the CPU time of each row was recorded, so its rows give wall times,
two rows at a time on the loaded machine. With one build, the build is paid
once and the tests become the larger part, so the build is now compiled at
``-O1``, which made it cheaper in all (293 CPU-seconds for the build and the
22 tests) and every test faster.

The unit benches build in seconds, so sharing a build saves less there. Their
13 rows took 700 CPU-seconds with a copy each and 607 on one build per bench,
where a row of the cache, red and fin benches took 2 to 4 CPU-seconds, but
M27, which runs to its watchdog (69 s), and an fp row 5 to 7 s of wall time. Every row, both ways, was killed by the tests that its status names.

Proofs
------

The 74 tasks of ``make formal-prove`` took 29.4 CPU-minutes: the 41 tasks of
the small folders (fifo, rr_arb, wrr_arb, find_first2, secded, victim, lru,
decode, slots) 3.6, and the 33 of the others 25.7. The solvers take nearly
all of it, and Yosys's reading of the design little. The costliest tasks:

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Task
     - Kind
     - CPU (s)
     - Wall (s)
   * - rob prove
     - induction depth 5
     - 283
     - 536
   * - mshr bmc_replay
     - bounded, depth 9
     - 171
     - 311
   * - stream bmc
     - bounded, depth 20
     - 147
     - 250
   * - out jobs
     - bounded, depth 12
     - 113
     - 239
   * - out bursts
     - bounded, depth 16
     - 85
     - 164
   * - secded flips_512
     - prove, no state
     - 81
     - 103
   * - qmgr response
     - induction depth 3
     - 81
     - 130
   * - mshr cover
     - cover, depth 12
     - 76
     - 125

We tried other engines on the three costliest, at the same depths.

* Yices (smtbmc) on mshr bmc_replay had not finished after 476 s, against
  171 s with Bitwuzla, and was stopped.
* Boolector (smtbmc) on rob prove was still in its base case after 6
  minutes, against 283 s for the whole task with Bitwuzla, and on mshr
  bmc_replay it had reached step 7 of 9 after 2 minutes. Both were stopped.
* ABC's ``bmc3`` passed mshr bmc_replay to the same 9 frames in 55 s. On stream
  bmc it needed 109 s for frame 17 alone, each frame taking about twice the
  last, and was stopped before depth 20. ``bmc3`` also does not first check
  that the assumptions can hold at each step, as smtbmc does (``--presat``),
  so a harness whose assumptions contradicted each other would pass.

So every task keeps its engine. Bitwuzla was the fastest of the SMT solvers
tried, and the one task where ABC was faster would save under two
CPU-minutes at the cost of that check. No task spends far more than its
depth needs with the engine it has.
