Verification plan
=================

Everything Nuthatch-SLS does can be seen at its ports and registers: the
sectors it reads, the rows it writes or streams, one completion record per job
and one error record per error. We check it there, against one
transaction-level model of the interface specification (``doc/interface.rst``),
and give the units that are hardest to reach from the top their own benches.
The method follows "spp_send: Verification Plan", sections 1, 3 and 4. The
requirement items are those of Nuthatch-SLS requirements, sections Exact
results, Error detection and recovery, Maintenance, Measured targets,
Invariants and Corner cases, and the review rows are those of
``doc/design_review.rst``.

Method
------

The reference is ``nh_model`` in ``dv/model``. It takes a job descriptor, the
snapshot of its table descriptor and a byte memory, and returns the completion
record, the error records and every output row, bit for bit. It has no notion
of time, so an output that depends on memory timing cannot match it. The
model and the tests come from the specification alone, never from the RTL.
Where the two disagree, the specification decides which one is fixed.
Where the specification leaves a choice, the model's reading is listed in
``dv/model/README.rst`` and the top bench's own in
``dv/tests/top/README.rst``.

Every test is self-checking, and every bench that simulates RTL builds it with
assertions on and starts it from a random initial state. A test passes on its
own comparisons only, never on the absence of a message.

The top bench acts as the host of every queue it uses: it owns a descriptor
ring and a completion ring per queue and rings the doorbells. The sink takes
every stream packet and every output write. Packets are sorted into queues by
TUSER and matched to jobs by job tag, in ring order, and memory rows are
matched to their job by address. Each row is compared byte for byte with the
model, the bytes between rows must keep the marker written before the job, and
each completion record is compared field by field and must arrive in ring order
after the last output and write response of its job. Order is therefore
checked within each queue. The order between queues is free in the
specification and is not checked.

Every rejection is checked twice. The completion record must carry the
expected STATUS, REASON, QUEUE, JOB_TAG and INDEX, and the error log, which the
bench pops through the registers after each batch of jobs, must hold the
model's records (REASON, QUEUE, JOB_TAG, BAG, TABLE, INDEX), one for one.
Cache and accumulator records are matched on fewer fields, for the reason
given in ``dv/tests/top/README.rst``. Each ERR_COUNT must equal the records
logged for its reason. Every rejected job is
followed by a good job in the same queue, which must pass.

A single and a double error are injected into each of the nine RAMs through
ECC_INJECT, one case at a time (see `ECC matrix`_). A global reset is applied
with reads outstanding and jobs buffered in four queues, and a queue reset
with other queues running (see `Reset`_).

Throughput is counted in clock cycles from the first doorbell write to the
arrival of the last completion record, and a test fails below its target.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 10 22 30 38

   * - Bench
     - Device under test
     - Reference
     - What it checks
   * - common
     - the shared library, through ``tb_common`` (SystemVerilog on Verilator)
     - models inside the bench: a shadow array, a queue, arbiter models, loops
       over the bits, the Hsiao bound
     - SECDED at several widths with every single and double flip, both RAM
       wrappers with macro tiling, FIFOs, the skid buffer, both arbiters,
       find-first and popcount, error injection through a protected RAM
   * - fp
     - ``tb_fp``: eight copies of each FP32 datapath module
     - softfloatpy and exact integer arithmetic (``fp_model.py``)
     - FMA, max mode, dequantization, reciprocal, mean scaling,
       maximumNumber, widening and narrowing, with input gaps and holds
   * - model
     - ``nh_model`` itself (pytest)
     - exact rational arithmetic with its own rounding (``exact.py``), float64
       and the specification's worked examples
     - numerics, mean, offsets checks, record and descriptor encodings, job
       results
   * - red
     - ``nh_red``
     - ``red_model.py``: token streams in window order, pooled in index order
       with softfloatpy
     - every mode and dimension, one to eight open bags, skipped and
       out-of-range rows, row errors, accumulator ECC, throughput, reset
   * - fin
     - ``nh_fin``
     - ``fin_model.py`` on ``fp_model.py``
     - mean scaling, output formats, poison, packing, job counts, throughput
   * - cache (planned)
     - ``nh_cache`` with ``nh_mshr``
     - the memory: every request must return the bytes its sector held when
       the read was accepted
     - not written yet (see `Cache bench`_)
   * - top
     - ``nh_tb_top``, which wraps ``nh_top`` and carries the protocol
       assertions of every master
     - ``nh_model``, an HBM model of our own on the read ports and
       cocotbext-axi on the other ports
     - everything seen at the ports (see `Top-level test cases`_)

The HBM model answers one sector per read after a random or fixed latency,
reorders responses across IDs, returns SLVERR or DECERR by sector, delays or
drops chosen responses, holds ARREADY low after a given number of reads and
discards every pending response while ``i_rst_n`` is low.

Top-level test cases
--------------------

Requirement items are labelled as in `Requirements and test cases`_ and review
rows as in ``doc/design_review.rst``. Tests marked *planned* do not exist yet.
Tests that need features not yet built are in the suite already and fail
until those features land.

Jobs and results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_random_initial_state
     - First test of a run, from Verilator's random state. Reads the reset
       values of sixteen global registers, runs FP32 jobs on two queues and
       two tables to both destinations, and requires no error record and no
       count.
     - E1
     - R7
   * - test_fp32_sum_all_queues
     - Random FP32 sum jobs on all eight queues with weights 0 to 255, five
       tables from D = 4 to 512, both destinations, int32 and int64, 20%
       random stalls on every channel the bench drives, read latency 10 to 150
       cycles with reordering.
     - X1, X3, X7, E1, I1, I2
     -
   * - test_empty_bags_and_zero_bag_jobs
     - Zero-bag jobs complete OK with no output, empty bags give +0 rows
       (sum), both destinations.
     - X1, X8
     - R3
   * - test_dimensions_and_index_widths
     - Fourteen dimensions from 4 to 512 with padded strides, int32 and int64.
     - X1, X5
     -
   * - test_row_across_4k
     - Table rows that start 100 or 4 bytes before a 4 KiB boundary, and
       output rows that cross one.
     - C1
     -
   * - test_hot_index
     - One index 64 times in a bag at 400-cycle latency, then another index
       64 times and a bag that alternates the two. Results are checked, and
       merging is only logged because it is allowed, not required.
     - C2
     - R1
   * - test_back_to_back_tables
     - Eighteen jobs on six tables of different dimensions in one queue, one
       doorbell.
     - X5, I1
     -
   * - test_pool_modes_and_formats
     - Every row format, pooling mode and output format, and a table of FP32
       special values, over eight queues with 10% stalls.
     - X2, X3, X4, X6, X8, X9
     -
   * - test_mean_long_bag
     - One bag of 65,535 indices and one of a single index under mean.
     - X8, T3, C5
     - R9
   * - test_descriptor_rewrite (planned)
     - A table committed again while jobs on it are in flight. Jobs
       dispatched before keep their snapshot.
     - X1
     -
   * - test_large_table (planned)
     - LAST_ROW = 2^32 - 1 with indices near it and the widest stride, and a
       job of 65,535 bags.
     - X1, X5
     -
   * - test_output_backpressure (planned)
     - TREADY and WREADY held low for 64 and then 1,000 cycles with reads in
       flight. Outputs must not change.
     - I1, I2
     -

Rejections
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_malformed_offsets
     - OFFSET_RANGE (negative and 2^32) at positions 0, 10 and 20,
       OFFSET_ORDER and BAG_TOO_LONG at positions 1, 10 and 20, and two faults
       where the earlier position decides. Each job is followed by a good one
       in the same queue. Note that the OFFSET_ORDER case at position 1 makes
       o[1] negative, so it is rejected as OFFSET_RANGE.
     - E1, E9
     - R3
   * - test_dispatch_rejections
     - BAD_FIELD (opcodes 0, 5 and 15, OUT_FMT 3, misaligned arrays and output
       base, short and misaligned OUT_STRIDE, last row past 2^48), NO_WEIGHTS,
       TABLE_INVALID (bad dimension, disabled, never written). Each is followed
       by a good job in the same queue.
     - E1, E9
     - R3
   * - test_control_read_errors
     - A lost index read in a 100-bag job (CSR_TIMEOUT at a 300-cycle limit,
       any early end accepted), SLVERR on offsets and DECERR on indices
       (CSR_READ), SLVERR on a descriptor fetch (RING_READ, opcode and tag
       0). Each is followed by a good job in the same queue.
     - E1, E6, E7
     - S2, R6
   * - test_control_late_response (planned)
     - A control read answered after the watchdog retired it and its slot was
       reused, a descriptor fetch timeout (RING_TIMEOUT), DECERR on a
       descriptor fetch, SLVERR on a weight read.
     - E6, E7
     - R6

Row errors and timeouts
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_out_of_range
     - Skip and poison with the bad index first, in the middle, last, at every
       position and nowhere, in every mode, int32 and int64.
     - E8, X8
     - R2
   * - test_row_read_errors
     - SLVERR on a sector that three rows of two bags wait on, DECERR on
       another, in two queues at 300-cycle latency.
     - E6
     - S6
   * - test_dropped_and_late_response
     - A row read delayed by 20,000 cycles at a 256-cycle limit
       (ROW_TIMEOUT), then 560 new reads so that every MSHR index comes round
       again, then the late response (LATE_RESPONSE counted once).
     - E7, C3, I3
     - R5, S4
   * - test_port_blocks_ar
     - Read port 0 stops taking reads after 64 with more queued, at a
       500-cycle limit. Rows named by ROW_TIMEOUT records are taken as failed
       and the rest must be exact. The port is then released and another job
       runs.
     - E7, I3
     - S1
   * - test_default_watchdog (planned)
     - A dropped read at the default 4,096-cycle limit, retired within the
       window the specification gives.
     - E7
     - R8

Output and completion errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_output_write_errors (planned)
     - SLVERR and DECERR on output writes (OUT_WRITE, status ERROR), a lost
       write response (OUT_TIMEOUT) whose late response is then dropped, and
       a good job after each.
     - E1, E7
     - R6
   * - test_completion_write_errors (planned)
     - SLVERR on a completion write and a lost one (CPL_WRITE). The record
       counts as written and the ring moves on.
     - E1
     -

Maintenance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_abort
     - Abort with two jobs of one queue in flight and a job in another queue.
       PAUSED must not read 1 with jobs in flight, each job gets a record, at
       most one is ABORTED, the early end is any accepted prefix, and clearing
       PAUSE resumes with the next descriptor.
     - M2, I3
     - S5
   * - test_queue_reset
     - Reset of queue 1 with sixteen jobs queued on four queues. Its pointers,
       PAUSE and IRQ_STATUS clear, base, size, weight, ENABLE and IRQ_EN stay,
       it restarts from entry 0, and the other queues complete OK.
     - M2, Z2
     -
   * - test_invalidate
     - Invalidate-range with unaligned ends in one queue while another
       queue's slow misses to the table are in flight, then invalidate-all
       between two reads of changed rows.
     - M1, C4
     - R4
   * - test_pause (planned)
     - PAUSE alone: dispatch stops after the jobs in flight, other queues
       run, clearing it resumes.
     - M2
     -
   * - test_resources_after_abort (planned)
     - After an abort and after a read timeout, a job that needs all 256
       MSHRs and 512 gather-buffer slots at once must complete.
     - I3
     -

Reset
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_reset_mid_traffic
     - Global reset of 16 cycles with more than 40 reads outstanding at 600
       to 1,500 cycles of latency and twelve jobs in four queues. A register
       read and write are presented in the first cycle after and must be taken
       within two cycles. Registers, valid bits and the log read their reset
       values, and new jobs run with nothing of the old ones coming out.
     - Z1
     - S3, R7

Registers and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_registers
     - Reset values of sixteen global and every queue register, SLVERR and no
       effect
       on nine unmapped addresses, watchdog limits (20 bits, at least 64),
       reserved bits, no interrupt after reset.
     -
     -
   * - test_interrupts (planned)
     - IRQ_EN, IRQ_STATUS (write 1 to clear), ``o_irq`` and IRQ_SUMMARY on
       all eight queues, all raised at once.
     -
     -
   * - test_error_log (planned)
     - More than 32 records (ELOG_OVERFLOW), ELOG_POP, counters cleared by a
       write, a register write with partial WSTRB (SLVERR, no effect).
     - E1
     -

Performance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_perf_lane_occupancy
     - INT8, D = 128, 200 bags of 40 to the stream. The same bags run twice
       and the second run must read nothing. Lane beats (200 x 40 x 4) over
       the cycles of the second run must be at least 85%.
     - T1
     -
   * - test_perf_read_bandwidth
     - FP32, D = 64, 8,000 distinct rows in 200 bags of 40, fixed 200-cycle
       latency. Exactly 8,000 rows of 256 bytes must be read, and bytes read
       over cycles must be at least 55% of 128 bytes per cycle.
     - T2
     - R11
   * - test_cache_ecc_round_trip (planned)
     - The time of a bag with a double error in its cached line against the
       same bag without, at fixed latency.
     - T4
     -
   * - test_mixed_hits (planned)
     - About half hits at two lookups per cycle.
     -
     - R12

ECC errors
~~~~~~~~~~

``test_ecc_matrix`` runs every case of the `ECC matrix`_ one after another and
reports all failing cases together (items E1 to E5).

Unit test cases
---------------

.. list-table::
   :header-rows: 1
   :widths: 10 40 38 12

   * - Bench
     - Tests
     - What they check
     - Items
   * - common
     - secded (seven widths from 1 to 64), secded wide 200 and 512, ram 1rw
       (9 shapes), ram 1r1w (8 shapes), fifo 2, 5 and 8, skid, rr arb 1 and
       5, wrr arb 3 and 8, vector 1, 5 and 256, ecc inject 35 and 72
     - every single and double flip, RAMs against a shadow array with macro
       tiling, FIFOs through fill, drain, streaming and reset, arbiters
       against their models, one armed flip through a protected RAM
     - E2
   * - fp
     - fma_edges, fma_random, fma_max_mode, dequant_edges, dequant_random,
       recip_every_count, mean_every_count, mean_cases, model_rounding,
       max_cases, widen_every_value, narrow_cases
     - the FP32 datapath bit for bit, the reciprocal for every n from 1 to
       65,535, every FP16 and BF16 value widened
     - X6, X7, X8, X9, T3
   * - model
     - test_job.py, test_mean.py, test_numerics.py, test_offsets.py,
       test_records.py
     - the model against exact arithmetic and the specification's examples,
       the mean within 1 ulp of float64 for every n
     - X1, X4, X6 to X9, T3, E8, E9
   * - red
     - modes_and_dims, slot_patterns, one_row_bags, ecc_injection, throughput,
       reset_midstream
     - index-order pooling with eight bags open, has-data on skipped rows,
       accumulator single and double errors with their events, at least 0.85
       beats per cycle
     - X7, X9, E2, E4
   * - fin
     - formats_and_pools, mean_cases, random_jobs, throughput
     - mean examples and every power-of-two count, output formats, poison,
       job counts, output rate
     - X3, X8, T3

Cache bench
~~~~~~~~~~~

The cache bench is planned and not written. Its cases come from the review:
two misses to one empty set back to back and one sector looked up twice in a
row (R1), a dropped response (R5), a slow read on a reused MSHR (R8), a miss
with every way filling (bypass), a merge into a full waiter list of 16, and an
invalidate walk over lines still filling (R4). Any counterexample that the
protocol models in ``model/`` report becomes a case too.

Requirements and test cases
---------------------------

Items are numbered in the order of their section of the requirements.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Item
     - Requirement
     - Test cases
   * - X1
     - jobs as a CSR pair of up to 65,535 bags, int32 or int64
     - test_fp32_sum_all_queues, test_dimensions_and_index_widths,
       test_empty_bags_and_zero_bag_jobs, model test_offsets.py. Planned:
       test_large_table, test_descriptor_rewrite.
   * - X2
     - optional FP32 weights
     - test_pool_modes_and_formats, test_out_of_range, red modes_and_dims
   * - X3
     - pooling mode, output format, destination
     - test_pool_modes_and_formats, test_fp32_sum_all_queues, fin
       formats_and_pools
   * - X4
     - FP32, FP16, BF16, INT8 and INT4 rows
     - test_pool_modes_and_formats, test_perf_lane_occupancy, fp
       widen_every_value
   * - X5
     - dimension 4 to 512, up to 2^32 rows
     - test_dimensions_and_index_widths, test_back_to_back_tables. Planned:
       test_large_table for the row count.
   * - X6
     - dequantization with one rounding
     - fp dequant_edges and dequant_random, model test_int8_single_rounding,
       test_pool_modes_and_formats
   * - X7
     - FP32 accumulation in CSR order, round to nearest even
     - red modes_and_dims and slot_patterns, fp fma_random, every top test
       with random read latency
   * - X8
     - mean from the bit-exact reciprocal, empty bag gives zeros
     - fp recip_every_count and mean_every_count, fin mean_cases,
       test_mean_long_bag, test_out_of_range
   * - X9
     - max as maximumNumber
     - fp max_cases and fma_max_mode, model test_max_with_nan_rows,
       test_pool_modes_and_formats
   * - E1
     - one record and one count per error, one completion per job
     - every top test (log, counters and records are compared at each check)
   * - E2
     - single-bit errors corrected and counted in every RAM
     - test_ecc_matrix, common secded and ecc inject, red ecc_injection
   * - E3
     - a cache tag or data double error drops the line and reads the sector
       again, output unchanged
     - test_ecc_matrix (output and record only, see `Not verified yet`_)
   * - E4
     - gather buffer or accumulator double error poisons that bag only
     - test_ecc_matrix, red ecc_injection
   * - E5
     - descriptor double error rejects the table's jobs until rewritten
     - test_ecc_matrix
   * - E6
     - row read error poisons the bag, control read error rejects the job
     - test_row_read_errors, test_control_read_errors. Planned:
       test_control_late_response for weights and DECERR on a descriptor.
   * - E7
     - per-port watchdog, late responses dropped by generation
     - test_dropped_and_late_response, test_port_blocks_ar,
       test_control_read_errors. Planned: test_default_watchdog,
       test_output_write_errors, test_control_late_response.
   * - E8
     - out-of-range index poisons or is skipped, per job
     - test_out_of_range, red slot_patterns
   * - E9
     - malformed CSR rejected with its position, next job runs
     - test_malformed_offsets, test_dispatch_rejections
   * - M1
     - invalidate commands ordered with the jobs of their queue
     - test_invalidate
   * - M2
     - pause, abort and reset of one queue leave the others alone
     - test_abort, test_queue_reset. Planned: test_pause.
   * - T1
     - INT8 lanes busy at least 85%
     - test_perf_lane_occupancy
   * - T2
     - FP32 misses at least 55% of read bandwidth
     - test_perf_read_bandwidth
   * - T3
     - mean bit-exact, within 1 ulp, exact for powers of two
     - model test_mean.py, fp mean_every_count, fin mean_cases,
       test_mean_long_bag
   * - T4
     - a cache double error adds at most one round trip
     - test_cache_ecc_round_trip (planned)
   * - I1
     - one output per bag, in job order
     - every top test (scoreboard)
   * - I2
     - outputs independent of memory timing
     - every top test with random latency and reordering, against a model
       without timing
   * - I3
     - every ROB slot, MSHR and ID free after abort or timeout
     - test_dropped_and_late_response (every MSHR index is used again),
       test_port_blocks_ar and test_abort (a later job completes). Planned:
       test_resources_after_abort.
   * - C1
     - row across a 4 KiB boundary
     - test_row_across_4k
   * - C2
     - one hot index 64 times with its miss outstanding
     - test_hot_index
   * - C3
     - late response after a timeout, on a reused ID
     - test_dropped_and_late_response
   * - C4
     - invalidate with misses to the table in flight
     - test_invalidate
   * - C5
     - bag of 65,535 indices under mean
     - test_mean_long_bag
   * - Z1
     - global reset alone, in mid-traffic, access in the first cycle after
     - test_reset_mid_traffic
   * - Z2
     - queue reset alone, in mid-traffic, access in the first cycle after
     - test_queue_reset (no access timed to the first cycle after)

Z1 and Z2 come from the requirements' paragraph on resets.

Cover points
------------

The cover points sit in ``dv/tests/top/nh_tb_cover.sv``, a module bound into
``nh_top`` that sees its ports and nothing else, and Verilator counts them
with ``--coverage-user``. ``dv/coverage/cover_points.txt`` lists each with the
section of this plan that needs it. A read is outstanding from its AR
handshake to its R handshake. A response is late when its generation is not
the one last presented on its MSHR index (or slot), or when nothing is
outstanding on that ID. Note that a retired read whose index has not been
presented again still counts as outstanding, so its late response is not seen
as late.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Hit when
     - Expected from
   * - cp_rd_both_ports_busy
     - both read ports have a read outstanding
     - test_fp32_sum_all_queues, test_perf_read_bandwidth
   * - cp_rd_both_ports_issue
     - both ports take a read in one cycle
     - test_perf_read_bandwidth
   * - cp_rd_both_ports_issue_16
     - both ports take a read in 16 cycles running
     - test_perf_read_bandwidth
   * - cp_rd_outstanding_220
     - 220 reads outstanding, the budget of the bandwidth target
     - test_perf_read_bandwidth
   * - cp_rd_outstanding_256
     - 256 reads outstanding
     - test_perf_read_bandwidth
   * - cp_rd_two_responses
     - both ports take a response in one cycle
     - test_fp32_sum_all_queues
   * - cp_rd_reorder_same_port
     - a response while an older read of its port is outstanding
     - test_fp32_sum_all_queues
   * - cp_rd_reorder_across_ports
     - a port 1 response while an older port 0 read is outstanding
     - test_fp32_sum_all_queues
   * - cp_rd_slverr, cp_rd_decerr
     - a row read answered with SLVERR, with DECERR
     - test_row_read_errors
   * - cp_rd_age_4096
     - a read outstanding for 4,096 cycles
     - test_default_watchdog (planned)
   * - cp_rd_generation_advanced
     - an index presented under a generation other than its last
     - test_dropped_and_late_response, test_port_blocks_ar
   * - cp_rd_late_response
     - a late response
     - test_dropped_and_late_response
   * - cp_rd_late_on_reissued_index
     - a late response while its index is outstanding under the new
       generation
     - test_dropped_and_late_response (depends on timing)
   * - cp_rd_index_reused_after_late
     - an index that took a late response is answered normally
     - test_dropped_and_late_response, only if its last job misses
   * - cp_rd0_ar_blocked_1000
     - ARVALID high and ARREADY low on port 0 for 1,000 cycles
     - test_port_blocks_ar
   * - cp_rd_sectors_across_4k
     - the last sector of a 4 KiB page and the first of the next taken within
       16 cycles
     - test_row_across_4k
   * - cp_ctrl_reads_outstanding_16
     - all 16 control read slots outstanding
     - test_mean_long_bag, if the engine prefetches that deep
   * - cp_ctrl_burst_16
     - a 16-beat control read
     - test_mean_long_bag
   * - cp_ctrl_burst_to_page_end
     - a control read ending on a 4 KiB boundary
     - test_mean_long_bag
   * - cp_ctrl_read_slverr, cp_ctrl_read_decerr
     - a control read beat with SLVERR, with DECERR
     - test_control_read_errors
   * - cp_ctrl_late_read
     - a late control read beat
     - test_control_late_response (planned)
   * - cp_ctrl_write_error
     - a completion write answered with SLVERR or DECERR
     - test_completion_write_errors (planned)
   * - cp_out_burst_at_page_end
     - an output burst into the last 64 bytes of a page
     - test_row_across_4k
   * - cp_out_burst_across_page
     - an output burst starting on a page boundary where the last one ended
     - test_row_across_4k
   * - cp_out_burst_16
     - a 16-beat output burst
     - test_dimensions_and_index_widths, test_fp32_sum_all_queues
   * - cp_out_partial_strobe
     - an output beat with some strobes clear
     - test_fp32_sum_all_queues
   * - cp_out_write_slverr, cp_out_write_decerr
     - an output write answered with SLVERR, with DECERR
     - test_output_write_errors (planned)
   * - cp_out_late_write_response
     - a late output write response
     - test_output_write_errors (planned)
   * - cp_out_w_stall_64
     - WVALID high and WREADY low for 64 cycles
     - test_output_backpressure (planned)
   * - cp_axis_stall_64, cp_axis_stall_1000
     - TVALID high and TREADY low for 64, for 1,000 cycles
     - test_output_backpressure (planned)
   * - cp_axis_back_to_back
     - a packet starts in the cycle after the last one ended
     - test_perf_lane_occupancy
   * - cp_axis_poisoned
     - a poisoned packet
     - test_row_read_errors, test_out_of_range
   * - cp_axis_partial_last_beat
     - a last beat with some TKEEP bits clear
     - test_fp32_sum_all_queues
   * - cp_axis_32_beats
     - a packet of 32 beats (D = 512, FP32)
     - test_dimensions_and_index_widths
   * - cp_axis_queue_switch
     - a packet of another queue than the one before
     - test_fp32_sum_all_queues
   * - cp_axil_read_slverr, cp_axil_write_slverr
     - a register read, a register write answered with SLVERR
     - test_registers
   * - cp_axil_read_and_write
     - a register read and write taken in one cycle
     - test_reset_mid_traffic, if the slave takes both in one cycle
   * - cp_irq_all_queues
     - all eight interrupts high at once
     - test_interrupts (planned)
   * - cp_irq_cleared
     - an interrupt falls
     - test_queue_reset
   * - cp_reset_reads_outstanding
     - reset asserted with a row read outstanding
     - test_reset_mid_traffic
   * - cp_reset_ctrl_outstanding
     - reset asserted with a control read outstanding
     - test_reset_mid_traffic (not forced)
   * - cp_reset_write_outstanding
     - reset asserted with an output write awaiting its response
     - test_reset_mid_traffic (not forced)
   * - cp_reset_mid_packet
     - reset asserted inside a stream packet or with a beat waiting
     - test_reset_mid_traffic (not forced)
   * - cp_reset_access_first_cycle
     - a register access presented in the first cycle after reset
     - test_reset_mid_traffic

The module was compiled against the port list of ``nh_top`` with Verilator
(``--assert --coverage-user``) and slang, and run on a stub with scripted
traffic in which every point was hit with the expected counts. None has been
counted on the real design yet, because the top bench does not build until
the cache lands.

ECC matrix
----------

``test_ecc_matrix`` arms ECC_INJECT with an even bit below 16 (a data bit in
every RAM), runs the traffic that writes and then reads the RAM, and checks
the outputs, the records and ECC_SINGLE and ECC_DOUBLE of every RAM. A single
error must leave everything as the model gives it and count at least once in
ECC_SINGLE of its RAM. Every RAM not injected must count nothing.

.. list-table::
   :header-rows: 1
   :widths: 16 22 34 28

   * - RAM
     - Single error
     - Double error (specification)
     - Double error in test_ecc_matrix
   * - 0 descriptor
     - corrected, counted
     - TABLE_ECC, job REJECTED, table invalid until the next commit
     - the commit takes the flip, one job must be REJECTED with TABLE_ECC,
       then the table is written again
   * - 1 error log
     - corrected, counted
     - the record reads with ECC set
     - a TABLE_INVALID record must read with ECC set
   * - 2 index and weight buffer
     - corrected, counted
     - CSR_ECC, job REJECTED (early end)
     - REJECTED with CSR_ECC, as an early end
   * - 3 cache tag
     - corrected, counted
     - CACHE_TAG_ECC, line invalidated, sector read again, outputs unchanged
     - a fill, then two lookups of the line. One record is required (matched
       on REASON only) and outputs must equal the model.
   * - 4 cache LRU
     - corrected, counted
     - LRU_ECC, ages of the set reset, outputs unchanged
     - as for the tag
   * - 5 cache data
     - corrected, counted
     - CACHE_DATA_ECC, as for the tag
     - as for the tag
   * - 6 gather buffer
     - corrected, counted
     - ROB_ECC, the row's bag poisoned, one record per row
     - one-row bag poisoned with its record
   * - 7 accumulator
     - corrected, counted
     - ACC_ECC, that bag poisoned
     - bag poisoned, status ERROR with ACC_ECC, completion INDEX of 0 or of
       either index of the bag accepted
   * - 8 row metadata
     - corrected, counted
     - not specified
     - the full result, or an early end with status ERROR and the model's
       META_ECC reason, which the specification does not list

The RAM numbers are those of ECC_INJECT. A corrected error writes no record.
The test accepts 1 to 16 counts in ECC_DOUBLE for each double error, since the
word may be read more than once before it is written again.

Seeds and the watchdog
----------------------

``SEED`` (default 1) is passed to Verilator as ``+verilator+seed`` with
``+verilator+rand+reset+2``, and the design is built with
``--x-assign unique --x-initial unique``, so every register and memory that
reset does not set starts random. ``SEED`` also sets ``COCOTB_RANDOM_SEED``.
The fp, red and fin benches draw their stimulus from that seed plus a fixed
offset per test, and the common bench from ``$urandom`` under the Verilator
seed, so a new seed gives new stimulus. The top bench draws each
test's stimulus from a fixed seed of its own, so its stimulus is the same in
every run and ``SEED`` changes only the initial state. The model tests use
fixed seeds. A failure is repeated with the same ``SEED`` and
``COCOTB_TEST_FILTER``.

A hung test fails, never passes:

* top: the bench counts clock edges and fails a test past its own limit
  (20,000 to 600,000 cycles). A register access fails after 2,000 cycles, a
  wait for completion records after its limit (100,000 cycles unless the test
  sets one), and STATUS.CACHE_READY must rise within 2,000 cycles of reset.
  Each test also has a simulated-time limit, and protocol violations are
  polled every 512 cycles.
* red and fin: a wait for outputs gives up after 200,000 cycles and the
  comparison then fails on the missing outputs.
* common: tests not done after 200,000 cycles fail, and the simulator run has
  a 300-second limit.
* every bench: the test runner kills a bench after 900 seconds and fails it,
  as it fails a bench that leaves no results file.

Other checks
------------

Formal proofs in ``formal/`` (SymbiYosys), the Murphi models of the cache
protocol in ``model/`` and the mutation test in ``dv/mutants`` are described
in their own folders.

Not verified yet
----------------

* No top-level test has run. The top bench does not build until the cache
  unit lands (``dv/known_issues.txt``), so no cover point has been counted on
  the design and ``make coverage`` is not built.
* test_dispatch_rejections includes OUT_BASE = 2^48 - 128 with OUT_STRIDE = 64
  and two rows of 64 bytes, which end exactly at 2^48. The specification
  accepts that job and so does the model, so the test will stop at its own
  check on the model there, and the cases after it will not run.
* Output write errors and timeouts, completion write errors, late control
  responses, RING_TIMEOUT, DECERR on a descriptor fetch and weight read errors
  have no test.
* Interrupts after completions, IRQ_STATUS clearing and IRQ_SUMMARY, an error
  log of more than 32 records, register writes with partial WSTRB and
  counters cleared by a write have no test.
* PAUSE alone, rings that wrap, a full completion ring holding back fetches and
  counts that wrap at 2^16 have no test.
* A descriptor commit while jobs are in flight, tables with LAST_ROW near
  2^32 - 1 and jobs of more than 200 bags have no test.
* Every timeout test lowers the limit. The default of 4,096 cycles and the
  retirement window are not checked.
* The cache double-error target (T4) is not measured, and test_ecc_matrix
  does not check that the sector is read again (E3) or that a second job on a
  table with a descriptor double error is also rejected (E5).
* Resources after an abort or a timeout (I3) are checked only by later jobs
  completing, none of which needs all 256 MSHRs and 512 gather-buffer slots.
* Stream and write backpressure come from 10 to 20% random pauses only, so no
  stall lasts long.
* The weighted round-robin order between queues is checked only in the common
  bench (``tb_wrr_arb``). At the top the order between queues is free.
* Queue reset has no access timed to the first cycle after it ends.
* The specification gives no action for a double error in the row metadata
  RAM, and does not say which job fields the cache, LRU and accumulator error
  records carry.
* An invalidate-range that ends inside the last sector of the address space
  has no test.
* The cache bench is not written (R1, R5 and R8 at unit level).
