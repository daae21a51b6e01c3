Verification plan
=================

Everything Nuthatch-SLS does can be seen at its ports and registers: the
sectors it reads, the rows it writes or streams, one completion record per job
and one error record per error. We check it there, against one
transaction-level model of the Nuthatch-SLS interface specification, and give
the units that are hardest to reach from the top their own benches. The method
follows "spp_send: Verification Plan", sections 1, 3 and 4. The requirement
items are those of Nuthatch-SLS requirements, sections Exact results, Error
detection and recovery, Maintenance, Measured targets, Invariants and Corner
cases, and the review rows are those of the Design review.

Method
------

The reference is ``nh_model`` in ``dv/model``. It takes a job descriptor, the
snapshot of its table descriptor and a byte memory, and returns the completion
record, the error records and every output row, bit for bit. It has no notion
of time, so an output that depends on memory timing cannot match it. The
model and the tests come from the specification alone, never from the RTL.
Where the two disagree, the specification decides which one is fixed.
Where the specification leaves a choice, the model's reading is listed in the
Reference model document and the top bench's own in Top-level testbench,
section Tests.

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
Cache records are matched on their reason with zero job fields and any INDEX,
one record for each bad word. Each ERR_COUNT must equal the records logged
for its reason, and once the log has dropped records the counts must add up
to the records logged and dropped. The order of the records is free except
for the groups of the interface specification, section Errors (one queue's
rejections at dispatch, one bag's index records, one bag's row records). Of
each group the log must hold the first records, in the group's order, a log
that dropped records must hold 32, and no more records may be dropped than
expected ones are missing. A group is left unchecked where the run does not
settle it: a bag that an early end may have cut, a job with more than one
acceptable result, or a tag used by two jobs of a queue in one check. Tests
that pop the log while records arrive require only the group's order.
Every rejected job is followed by a good job in the same queue, which must
pass.

Where an outcome depends on memory timing, the bench accepts the outcomes the
specification allows and no others, except where the specification leaves a
count or an order of records open (see `Not verified yet`_). A job that ends
early (an abort, a queue reset, a failed or lost control read, an
uncorrectable buffer word, a failure of the second offsets pass) must keep to
the bounds of the interface specification, section Early end of a job: bags 0
to j-1 as in the full run, bags j to k-1 poisoned, k - j at most 16, the bound
that its cause puts on j and k through the record's INDEX, and SKIPPED within
the counts of the rows that can have been issued. Behind a read port whose AR
stops accepting, a row must fail exactly when no port took the read of its
sector, by the rule of section Read ports and a blocked AR channel.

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
       with bit numbers in the word, past it and beyond the RAM's bit field
   * - fp
     - ``tb_fp``: eight copies of each FP32 datapath module
     - softfloatpy and exact integer arithmetic (``fp_model.py``)
     - FMA, max mode, dequantization, reciprocal, mean scaling,
       maximumNumber, widening (every FP16, BF16, E4M3 and E5M2 code) and
       narrowing, with input gaps and holds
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
       out-of-range rows, row errors, accumulator ECC, throughput, reset, and
       UPDATE entries: row bags kept bit for bit with their momentum and row
       number, among other jobs' bags, poisoned, with ACC_ECC and ROW_BAG, and
       in no more cycles than a one-row bag
   * - fin
     - ``nh_fin``
     - ``fin_model.py`` on ``fp_model.py``
     - mean scaling, output formats, poison, packing, job counts, throughput,
       and the training rows of UPDATE jobs
   * - regs
     - ``tb_regs``: ``nh_regs_tdesc`` on its own ports and a whole
       ``nh_regs`` beside it
     - descriptors, outcomes and counts written into the test
     - commit checks, lookups, ECC counts, a double error clearing the valid
       bit once, a lookup of the old word asked for from three cycles before
       a commit of its table to eight after, the prefetch counters,
       STATUS.PF_BUSY, the CACHE_WAYS and TD_COMMIT pulses, every kind of
       32-bit counter across its top, and the marks of tables made bad by a
       failed row write
   * - pf
     - ``nh_fv_pf_tb``: ``nh_pf`` inside its proof harness (SystemVerilog on
       Verilator)
     - the harness's shadow of the commands, a control memory that answers
       list reads in any order and models of nh_agen, the banks and nh_mshr
     - the properties of the nh_pf proof as SVA, with random commands,
       drops, failed list reads, MSHR shortage and record stalls, and the
       prefetch cover points (see `Prefetch unit proofs`_)
   * - upd
     - ``tb_upd``: eight copies of ``nh_upd_sqrt`` and one ``nh_upd_div``,
       fed by a driver in SystemVerilog, and one ``nh_upd`` driven from
       Python
     - softfloatpy, an exact integer test of square roots, and the update
       step in softfloatpy with the model's mean (``upd_model.py``)
     - the square root and division, every significand of the root at two
       exponents, rate and latency, and whole UPDATE entries through
       ``nh_upd`` (see `Update arithmetic bench`_)
   * - csr
     - ``tb_csr``: ``nh_csr`` with its job context and structs as plain
       ports
     - the tokens of each bag and the outcome worked out in the test from
       the job's lists (``test_csr.py``)
     - UPDATE jobs: gradient and row bags, the row-list checks of the first
       pass, early ends on an entry boundary, the rate of entries of one
       contribution, and error injection into the read buffer (see
       `nh_csr bench`_)
   * - cache
     - ``nh_cache_tb``: ``nh_cache`` and ``nh_mshr`` wired together
     - a memory that keeps a version of every sector (``cache_env.py``), a
       true-LRU model and the blocked-port rule
     - lookups, merges, fills, bypass, LRU, invalidate, watchdog, late
       responses, read-port steering, ECC recovery, throughput (see
       `Cache bench`_)
   * - top
     - ``nh_tb_top``, which wraps ``nh_top`` and carries the protocol
       assertions of every master
     - ``nh_model``, an HBM model of our own on the read ports and
       cocotbext-axi on the other ports
     - everything seen at the ports, in ``test_top.py``, ``test_random.py``
       and one test module for each subject, such as ``test_recovery.py``,
       ``test_descriptors.py``, ``test_fp8.py`` or ``test_delta.py`` (see
       `Top-level test cases`_)

The HBM model answers one sector per read after a random or fixed latency,
reorders responses across IDs, returns SLVERR or DECERR by sector, delays or
drops chosen responses, holds ARREADY low after a given number of reads and
discards every pending response while ``i_rst_n`` is low. It can also present
a response with a chosen ID on a chosen port for no read of that port, such
as the ID of a read waiting on the other port.

The bench top carries probes of the engine's resources: free gather-buffer
slots, and busy MSHRs, read IDs, control read and write slots, output write
slots and job slots. Once the ports are idle (nothing valid on any master, no
response owed by the bench, every expected completion record written) every
probe must read its idle value (512 free slots, nothing busy) within 512
cycles. Every test of ``test_descriptors.py``,
``test_resources_and_recovery.py`` and ``test_rings_and_interrupts.py`` ends
with this check, and so do test_register_strobes_and_counter_clear,
test_index_beat_double_error, test_abort, test_queue_reset,
test_doorbell_after_queue_reset, test_random, and the tests of timeouts, late
responses and control and output write errors (test_dropped_and_late_response,
test_port_blocks_ar, test_generation_wrap,
test_row_read_timeout_at_reset_limit, test_control_read_errors,
test_control_late_response, test_completion_write_errors and
test_output_write_timeout), the delta tests of base faults, abort and
queue reset, and the short-bag tests of faults, abort and queue reset.

Top-level test cases
--------------------

Requirement items are labelled as in `Requirements and test cases`_ and review
rows as in the Design review. Tests marked *planned* do not exist yet. A test
that exists but fails is listed in ``dv/known_issues.txt``, which CI reads,
and its row says so.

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
   * - test_random (seeds 1 to 5)
     - Three batches of random jobs, one or two per queue on all eight queues
       (about 37 in all), on ten tables: two of each row format, one with
       D = 4, one with D = 512 and the rest random, with padded strides and
       special values. Seeds 4 and 5 draw from the seven formats, FP8 E4M3
       and E5M2 included, on fourteen tables, and seeds 1 to 3 leave FP8
       out. Pooling mode, output format, destination, int32 or int64, SKIP
       and weights each come round within a few jobs. Each table
       has a sector that answers SLVERR or DECERR, every other table a row
       that is never answered (ROW_TIMEOUT at a 1,024-cycle limit), and bags
       take out-of-range indices and faulty rows at a rate of 15%. The first
       jobs force, one job each, an out-of-range index under poison and one
       under skip, and a faulty row of each kind (SLVERR, DECERR, never
       answered). A forced fault stays on the list until a job whose model
       records hold it is accepted. Read latency is 10 to 100 cycles, with
       random stalls of 10, 20 or 30% on every channel by seed. About one job in five is a job of 8 to 24
       bags of mostly one index (some of two or three, a few empty and now
       and then one of 40). The run fails if it draws none, if it leaves
       out a mode, a format, D = 4 or 512, or one of INDEX_OOR,
       INDEX_SKIPPED, ROW_SLVERR, ROW_DECERR and ROW_TIMEOUT, or if the log
       drops a record.
     - X1 to X5, X7, E1, E6, E7, E8, I1, I2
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
   * - test_mean_power_of_two
     - Mean of 16-lane FP32 bags of 1 to 4,096 rows in powers of two and of
       3, 5, 255 and 257 rows, with sums that give exact, subnormal, tie,
       infinite and NaN quotients, and a bag of four rows among three skipped
       indices. Every result must equal the model, equal the float64 quotient
       of the FP32 sum rounded once for powers of two, and lie within 1 ulp of
       it otherwise.
     - X8, T3
     - R10
   * - test_descriptor_commit_in_flight (``test_descriptors.py``)
     - Table 3 is committed again (FP32, D = 8 to FP16, D = 16 at another
       base) while four jobs are held in flight by one row each answered
       3,000 cycles late, one of them on table 3. That job must keep the old
       descriptor. A job fetched before the commit, which cannot be dispatched
       until one of the four completes after the write response, and jobs
       rung after it must take the new one. A job rung just before TD_COMMIT
       must match one of the two descriptors whole, as the specification allows
       for a job dispatched between the write and its response, and the new
       one if its descriptor fetch came after the response. A DISABLE commit and
       an invalid one (D = 6) leave a job in flight unchanged, and the next
       job is rejected with TABLE_INVALID.
     - X1
     -
   * - test_last_row_at_top (``test_descriptors.py``)
     - An FP32 (D = 8) and an INT8 (D = 128, three sectors) table of 2^32
       rows at the widest stride (65,532 bytes), each with its last row ending
       at 2^48. The same table 4 bytes higher must commit invalid. int64
       indices 2^32 - 1, 2^32 - 2, 2^31, 2^31 - 1, the first index past the
       table (2^32), 2^32 + 5, 2^33, 2^63 - 1 and -1, and int32 indices
       2^31 - 1, -1 (the bits of LAST_ROW), -2 and -2^31, each under poison
       (sum) and skip (max).
     - X1, X5, E8
     -
   * - test_largest_batch (``test_descriptors.py``)
     - One job of 65,535 bags to the stream, 7 of 8 bags empty and the rest of
       one or three rows, the last bag poisoned by an out-of-range index.
       Every packet, the completion record (BAGS_OUT 65,535, BAG 65,534) and
       the INDEX_OOR record are compared with the model. 150,000 cycles, about
       75 s.
     - X1, I1
     -
   * - test_long_backpressure
     - Three jobs on each of the eight queues to both destinations, with
       TREADY, AWREADY and WREADY held low and then BVALID held back, each for
       1,500 cycles at the reset output limit of 4,096 (a write ages from its
       slot to its response, so the two holds add up) and for 20,000 cycles
       with the limit at its largest. Nothing may go out while held, every
       output must equal the model and no watchdog may fire.
     - I1, I2
     -
   * - test_ring_wraps
     - Descriptor rings of 2 to 8 entries and completion rings of 2 to 8
       entries on all eight queues, each run for three times its larger ring
       and one more job, with software never more than a ring ahead. Every
       ring entry must be read in order modulo the ring size, every record
       written to its slot, and RING_HEAD, RING_TAIL, CPL_HEAD and CPL_TAIL
       must end at the job count.
     - X1
     -
   * - test_full_completion_ring
     - Seven jobs in a 16-entry ring with a 2-entry completion ring that
       software does not consume. RING_HEAD and CPL_TAIL must stop at 2, and
       move to 3 and then 5 as CPL_HEAD is written 1 and 3, with no ring entry
       read ahead, while another queue runs on.
     - X1, M2
     -
   * - test_ring_counts_wrap
     - 66,048 zero-bag jobs through one queue with rings of 2^15 entries, in
       batches of 2,048, so RING_HEAD, RING_TAIL, CPL_HEAD and CPL_TAIL pass
       2^16. The counts are read after every batch and each record is checked
       in its slot.
     - X1
     -

FP8 rows
~~~~~~~~

The FP8 tests are in ``test_fp8.py``. Random FP8 rows hold finite codes only,
and the NaN, infinity, -0, subnormal and largest codes are placed by the tests
that want them.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_fp8_pool_modes_and_formats
     - Both FP8 formats at D = 4, 12, 128 and 512 with padded strides, each
       under every pooling mode and output format (96 jobs), both
       destinations, int32 and int64, on eight queues with 10% stalls and
       read latency of 10 to 120 cycles.
     - X3, X5
     -
   * - test_fp8_special_values
     - Rows that mix +-0, subnormals, the largest values, NaN and (E5M2)
       infinities, at D = 16 and 128, under sum and max with every output
       format, and under weighted sum (special weights) and mean. Then rows
       of one code each, pooled into bags such as -0 alone and with +0,
       40 x 448 or 40 x 57,344 (FP16 overflow), NaN before and after the
       largest value, +inf with -inf and -inf with NaN. The test fails if a
       checked job pooled no element of one of the classes of the cover
       points below.
     - X3, X9
     -
   * - test_fp8_rows_across_sectors_and_4k
     - Tables of D = 4, 12, 128 and 512 in both formats whose row 1 starts 4
       to 20 bytes before a 4 KiB boundary, with strides that keep every
       later row unaligned, and a table of D = 60 at stride 68 from a base 36
       bytes into a sector, so row starts go round every multiple of 4. Sum
       and max, half the jobs writing output rows across a page boundary.
       The sectors read must be exactly those the rows touch, the last of a
       page and the first of the next among them.
     - C1
     -
   * - test_fp8_mixed_with_other_formats
     - Eight tables of FP8 E4M3, E5M2, INT8, INT4 and FP32. Sixteen jobs
       that alternate the formats in one queue behind one doorbell, then
       three rounds of two random jobs on each of the eight queues.
     - X4, I1
     -
   * - test_fp8_table_commit
     - Formats 5 and 6 commit with STRIDE equal to D (4, 12, 64 and 512) and
       fail with STRIDE below D. Tables of 100 rows, of one row at D = 512
       and of 2^32 rows at the widest stride commit when their last row ends
       at 2^48 and fail 4 bytes higher. Format 7 still fails. TD_COMMIT, the
       valid bit and FORMAT in TD_CFG are read back, and each table then
       runs a job that reads its first and last rows or is rejected with
       TABLE_INVALID.
     - X1, X5
     -

``test_ecc_matrix`` runs the descriptor, tag, data, gather-buffer,
accumulator and metadata cases a second time on an E4M3 table (D = 64 at
stride 68) and an E5M2 table (D = 128), so each of those RAMs takes a single
and a double error with each format once.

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
       base, short and misaligned OUT_STRIDE, an output row past 2^48),
       NO_WEIGHTS, TABLE_INVALID (bad dimension, disabled, never written).
       Each is followed by a good job in the same queue.
     - E1, E9
     - R3
   * - test_control_read_errors
     - A lost index read in a 100-bag job (CSR_TIMEOUT at a 300-cycle limit)
       and DECERR on the first index read (CSR_READ). Both are early ends that
       must keep to the bounds of the specification's section Early end of a
       job, with the record's INDEX the first position of the failed read in
       its bag. SLVERR on the first offsets read (CSR_READ) must reject the job
       in the first pass with nothing output. SLVERR on a descriptor fetch
       gives RING_READ with opcode, tag and counts 0. Each is followed by a
       good job in the same queue.
     - E1, E6, E7
     - S2, R6
   * - test_offsets_second_pass
     - Jobs of 600 bags. Once the first offsets pass has read offset 400, it
       is changed in memory (OFFSET_ORDER) in one job, and its next read
       answers SLVERR (CSR_READ) in another. Each job must end early with k
       at most p - 1 and INDEX p, as the specification's section Early end of
       a job gives for the second pass. The test fails if the first pass had
       not read the offset exactly once before the fault was set.
     - E6, E9
     -
   * - test_control_late_response
     - At a 200-cycle control limit, a descriptor fetch (RING_TIMEOUT, opcode,
       tag and counts 0) and a first offsets read (CSR_TIMEOUT, nothing
       output) are held until 20 more control reads have been taken, so that
       their slots are given out again before the responses come. An index
       read answered 3,000 cycles late must end its job early within the
       bounds of the specification's section Early end of a job. Each late
       response must count once in LATE_RESPONSE. Then DECERR on a descriptor
       fetch (RING_READ) and SLVERR on a weight read in the middle of a
       weighted sum (CSR_READ, an early end in the weight's bag).
     - E6, E7
     - R6
   * - test_control_reads_outstanding
     - Every control read answered 400 cycles after its address, three jobs
       in each of the eight queues, so that all 16 read slots wait at once.
       Results, records and counters must match the model.
     - E1
     -
   * - test_control_ar_stall_retired_not_presented
       (``test_retired_unpresented.py``)
     - Control reads answered in 3 cycles. In three rounds, WDOG_CTRL is
       drawn from 120 to 199 and the control AR held low for LIMIT + 100 to
       LIMIT + 400 cycles while nine jobs of three queues run, from their
       descriptor fetches, their first offsets pass or their bags on. Each
       job that fails must end with RING_TIMEOUT or CSR_TIMEOUT within the
       bounds of an early end. No read may be taken after its job's record
       except the one presented while AR was low, and every other read must
       end before its job's record. No slot's generation may go back, a read
       whose slot's next generation shows it retired must belong to a job
       that failed, and LATE_RESPONSE may count only the presented read and
       reads that the generations do not show answered in time.
     - E6, E7
     -
   * - test_control_late_reads_beside_prompt (``test_retired_unpresented.py``)
     - One index read in each of three queues answered LIMIT + 50 to
       LIMIT + 150 cycles after its AR, every other control read in 3
       cycles. Only the three jobs of those reads may fail, each with
       CSR_TIMEOUT and INDEX at its late read, the other three jobs must
       match the model, and LATE_RESPONSE must count exactly three. An R
       channel held while a read waits to be retired fails this test.
     - E6, E7
     -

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
       500-cycle limit, one row per sector and each sector read once. By the
       rule of the specification's section Read ports and a blocked AR
       channel, a row must fail with ROW_TIMEOUT exactly when no port took the
       read of its sector, at least one must fail, ERR_COUNT[ROW_TIMEOUT] must
       equal the failed rows and the rest must be exact. The port is then
       released, the address held during the block must give one late
       response, and another job runs.
     - E7, I3
     - S1
   * - test_generation_wrap
     - Both row watchdogs written as 1 (they must read 64), one-row bags, and
       85% of the rows answered 100 to 2,000 cycles late with inverted data,
       until one MSHR index has been retired 272 times. At least one late
       response must come after its index's generation wrapped, and all
       within 256 x 64 cycles. ARREADY stays high, so by the specification's
       section Watchdogs and late responses a row must fail exactly when its
       R handshake came LIMIT + 2 or more cycles after its AR handshake. Each
       failed row gives one ROW_TIMEOUT record and one LATE_RESPONSE count,
       and the failed rows then read correct data from memory.
     - E7, C3, I3
     - S4
   * - test_answer_on_wrong_port
     - A row read held 800 cycles, and a response with its ID and generation
       taken on the other port 600, two and one cycles before its own
       response, in the same cycle and one cycle after, with inverted data and
       with SLVERR. Each must be counted once in LATE_RESPONSE, and the job
       must complete exactly as the model gives it, on the read's own data
       (interface specification, section Read ports and a blocked AR
       channel).
     - E7, I2
     -
   * - test_default_watchdog (``test_resources_and_recovery.py``)
     - The read-port limits at their reset value of 4,096 cycles, never
       written. In one job six row reads are answered about 4,094 to 4,099
       cycles after their AR handshake, one 3,640 cycles after and one never.
       By the specification's section Watchdogs and late responses, an answer
       taken up to LIMIT + 1 cycles after the handshake must be used, and a
       later one must fail its rows with ROW_TIMEOUT and count once as
       LATE_RESPONSE. Answers at exactly 4,097 and 4,098 cycles must be among
       them. The unanswered read must fail, and the completion record may not
       come before its retirement, 4,098 cycles after its AR handshake. The
       failed rows are then read again from memory.
     - E7, C3, I3
     - R8
   * - test_read_ports_late_sectors (``test_read_port_faults.py``)
     - After an invalidate-all, four jobs on queues 0, 1 and 2 of 20 bags of
       4 to 12 random rows (FP32, D = 64, STRIDE 256, 3,000 rows, base off
       a sector boundary, random pooling and output format), with both
       ports taking every AR and
       answering 10 cycles after it. Both limits are one value from 100 to
       199, and 30 sectors are answered 50 to 150 cycles past it. Only the
       rows of those sectors may fail (ROW_TIMEOUT, one LATE_RESPONSE per
       late read), and no other read may have its beat taken more than
       LIMIT + 1 cycles after its AR handshake. Every other bag, record and
       count must match the model, with the error log read while the jobs
       run.
     - E7, I3
     -
   * - test_read_ports_error_sectors (``test_read_port_faults.py``)
     - The jobs of test_read_ports_late_sectors with every row in one bag
       and on sector boundaries, and 60 sectors answered SLVERR or DECERR
       in time instead of late ones. Only their rows may fail, and every
       other read must be used.
     - E6, E7, I3
     -
   * - test_read_ports_one_ar_blocked (``test_read_port_faults.py``)
     - The jobs of test_read_ports_error_sectors, so each sector is read
       once, with no faulty sector. Limits 100,
       latency 1 to 20, R ready 95% of cycles and the working port's AR too.
       The other port takes every AR until 100 of its reads are in, and its
       AR is then held low for 400 to 1,000 cycles. By the specification's
       section Read ports and a blocked AR channel, only the reads waiting
       at the stall (the one presented and, since the AR took an address
       every cycle before, at most one more) and 64 given to the port
       before it is marked may fail, so at most 66. A row fails exactly when
       a sector of it was never taken by an AR, or was the address held on
       AR for more than LIMIT cycles, and that address gives one late
       response. A read whose beat the memory model first put on R later
       than two cycles before A + LIMIT + 1 (it picks among due answers at
       random), and that was then retired, also fails and gives a late
       response, since the specification lets a beat wait that long for
       RREADY. Every other read must be used and everything
       else must match the model.
     - E7, I3
     -

Output and completion errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_output_write_slverr
     - SLVERR on the row of bag 2 of six, then a good job. The job must
       complete ERROR with OUT_WRITE, INDEX 0 and BAG 2 as its first error,
       log one OUT_WRITE record with that bag, and still write every row as
       the model gives it.
     - E1
     - R6
   * - test_output_write_decerr
     - DECERR on the row of bag 0 of a job whose bag 3 is poisoned by an
       out-of-range index, then a good job. INDEX_OOR of bag 3 must stay the
       first error, and the OUT_WRITE record is logged as well.
     - E1
     - R6
   * - test_output_write_timeout
     - The write response of bag 1 held past a 200-cycle output limit
       (OUT_TIMEOUT, status ERROR), and released once 20 more write responses
       have come, so that its slot is in use again. It must count once in
       LATE_RESPONSE, and the completion record must not wait for it.
     - E1, E7
     - R6
   * - test_output_aw_stall_retired_not_presented
       (``test_retired_unpresented.py``)
     - The output AW held low for LIMIT + 2,000 cycles, WDOG_OUT drawn from
       120 to 199, from before the doorbell of a job of 8 one-burst rows.
       The bags with OUT_TIMEOUT records are taken from the log. Of those,
       only the write presented while AW was low may be taken afterwards
       (its response is the one LATE_RESPONSE), the others must never appear
       on AW and their rows must keep the marker. The other rows and a job
       behind must match the model.
     - E1, E7
     -
   * - test_output_writes_outstanding (``test_output_slots.py``)
     - Every write response of a job of 96 one-burst rows held 400 cycles.
       The output master must have all 32 write slots in use at once, so
       nothing ahead of it holds fewer bursts outstanding, and every row must
       be written as the model gives it.
     - E1
     -
   * - test_completion_write_errors
     - SLVERR, DECERR and a response held past a 200-cycle control limit on
       three of six completion writes (CPL_WRITE each, with the tag and table
       of the job whose record failed). Every record counts as written, so
       CPL_TAIL must reach six and the ring moves on, and the held response
       counts once in LATE_RESPONSE when it comes.
     - E1, E7
     -
   * - test_output_writes_fail_in_several_bags (``test_rules.py``)
     - Three jobs at a 200-cycle output limit. SLVERR on bag 4, DECERR on bag
       1 and a held response on bag 3 must give OUT_WRITE of bag 1 as the
       first error. A held response on bag 0 and SLVERR on bag 2 must give
       OUT_TIMEOUT of bag 0, found a watchdog period after the SLVERR. A row
       across a 4 KiB boundary, its first burst held and its second SLVERR,
       must give OUT_WRITE. Each failed write logs its record, the three held
       responses count once each in LATE_RESPONSE after release, and every
       row is written as the model gives it.
     - E1, E7
     -
   * - test_acc_ecc_after_row_error (``test_rules.py``)
     - An accumulator double error armed before each of three jobs, so that
       bag 0's accumulator word is read back by its second or third row. With
       a later row of bag 0 failing (SLVERR, DECERR), the row error must be
       the first error and ACC_ECC is logged as well. With the failed row in
       bag 1, ACC_ECC of bag 0 must be the first error. ECC_DOUBLE of the
       accumulator must count exactly one for each job, and every other RAM
       nothing.
     - E1, E4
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
     - Abort with two of three jobs of queue 0 in flight and a job in queue 1.
       PAUSED must not read 1 with jobs in flight, both jobs in flight get a
       record, no job of the queue runs to its end after one that ended
       ABORTED, and an ABORTED job must keep to the bounds that the
       specification's section Early end of a job gives for an abort (INDEX
       zero, j < B). ABORT reads back 0, clearing PAUSE resumes with the next
       descriptor, and the job of queue 1 completes OK.
     - M2, I3
     - S5
   * - test_pause_with_jobs_waiting
     - PAUSE set before the doorbell of four jobs, and again while six jobs of
       20 bags run. While the queue is paused, none of its descriptors or
       offsets is read, none of its jobs outputs or completes, RING_HEAD stays
       put, and two other queues run and complete OK. PAUSED must not read 1
       with jobs in flight. Clearing PAUSE runs the waiting jobs in order.
     - M2
     - S5
   * - test_queue_reset
     - Reset of queue 1 with sixteen jobs queued on four queues. Its pointers,
       PAUSE and IRQ_STATUS clear, base, size, weight, ENABLE and IRQ_EN stay,
       its jobs ended by the reset keep to the early-end bounds, it restarts
       from entry 0, and the other queues complete OK.
     - M2, Z2
     -
   * - test_doorbell_after_queue_reset
     - Queue reset with two jobs in flight at 600 to 900 cycles of latency,
       once for each destination. QSTATUS is polled every cycle, and the
       doorbell of a job at ring entry 0 is presented in the cycle a poll
       returns RESETTING clear. That job must complete OK, RING_HEAD,
       RING_TAIL and CPL_TAIL must then read 1, and a job of another queue
       completes OK.
     - M2, Z2
     -
   * - test_invalidate
     - Invalidate-range with unaligned ends in one queue while another
       queue's slow misses to the table are in flight, then invalidate-all
       between two reads of changed rows.
     - M1, C4
     - R4
   * - test_invalidate_top_of_memory
     - Tables of one row per sector in the last 16 and the first 16 sectors
       of memory, cached and then changed in memory before each of seven
       invalidates: ranges that end inside the last sector, at 2^48 - 1 and at
       the start of the last sector, the last sector alone, ranges that wrap
       past 2^48 - 1 into the first sectors or from the last byte to 0, and an
       empty range. Every row must then read as the model gives it, new data
       inside the range and the cached data outside it.
     - M1
     -
   * - test_resources_after_abort
     - An abort with two jobs in flight at 300 to 500 cycles of latency, and
       later a row read that is never answered (ROW_TIMEOUT at a 300-cycle
       limit). After each, every resource must be free by the probes, and a
       job of 32 FP32 rows of dimension 512 (32 sectors each), each looked up
       twice in a row behind a memory of 2,000 cycles, must show 256 MSHRs
       busy and no gather-buffer slot free at its peak and complete as the
       model gives it.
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
       effect on nine unmapped addresses, watchdog limits (20 bits, at least
       64), reserved bits, no interrupt after reset.
     -
     -
   * - test_completion_irq
     - With IRQ_EN set on queue 2, IRQ_STATUS sets on a completion, its
       ``o_irq`` bit rises no earlier than the record is written and
       IRQ_SUMMARY follows. A write of 0 leaves the status and a write of 1
       clears it. On queue 0 without IRQ_EN the status sets and ``o_irq``
       stays low until IRQ_EN is set. Completions on queues 0 to 2 with
       IRQ_EN on 0 and 2 are cleared one at a time, and no bit of a queue
       without IRQ_EN ever rises.
     -
     -
   * - test_interrupts
     - A completion on each of the eight queues with IRQ_EN set raises all
       eight bits of ``o_irq`` and IRQ_SUMMARY at once. They are cleared one
       at a time by IRQ_STATUS, and in a second round masked one at a time by
       IRQ_EN with every status kept. Each step checks the exact bits.
     -
     -
   * - test_error_log_overflow
     - 46 TABLE_INVALID rejections into the 32-entry log, in batches of 40
       and 6 with pops between. The oldest 32 are kept in order, ELOG_OVERFLOW
       counts the rest (8, then 10), ERR_COUNT counts every event, pops make
       room, a pop of the empty log changes nothing and VALID reads 0,
       ELOG_OVERFLOW clears on a write, and the next record is logged.
     - E1
     -
   * - test_error_log_keeps_first_records (``test_rules.py``)
     - Four queues rung at once, each with two rounds of a job with five
       skipped indices in one bag and six failed rows (SLVERR and DECERR, not
       in address order) in another, and a job rejected at dispatch. Of the
       96 records the log must hold 32, from more than one queue, with the
       first records of each group in order, and ELOG_OVERFLOW must count
       the rest.
     - E1
     -
   * - test_register_strobes_and_counter_clear
     - With the log full, ELOG_OVERFLOW at 2, ERR_COUNT, ECC_SINGLE and
       ECC_DOUBLE of the descriptor RAM counting and IRQ_STATUS set, a write
       with WSTRB other than all ones (none, one, two, three bytes and split)
       to every global register, every counter and every register of one
       queue must answer SLVERR and change nothing, and must start no fetch.
       Each counter that counts must then clear on a write of any value and
       leave the others, and the log must still hold its first 32 records.
     - E1
     -

Delta-encoded indices
~~~~~~~~~~~~~~~~~~~~~

These tests are in ``test_delta.py``. Each job is written by the bench's job
writer with DELTA, CODE_W and BASES in the descriptor and its codes and bases
in memory, and every output, completion record, error record and counter is
compared with the model, which decodes the rows modulo 2^32 from the
sign-extended codes. Every job that fails is followed by a good job in the
same queue.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_delta_full_table
     - An FP32 table of 2^32 rows (LAST_ROW 0xFFFF_FFFF) at base 2^47 with a
       stride of 64, of which only the rows used are written. 32-bit codes
       reach rows 0x7FFF_FFFF, 0x8000_0000 and 0xFFFF_FFFF from bases 0,
       0x7FFF_FFFF, 0x8000_0000 and 0xFFFF_FFFF, and 8-bit codes wrap past
       2^32 (the example of the specification). Every job runs with SKIP on
       and off and int32 and int64 offsets, on that table and on the same
       rows with LAST_ROW 0x7FFF_FFFF, where the upper half is out of range
       and the records carry the row number zero-extended.
     -
     -
   * - test_delta_code_widths
     - 8-, 16- and 32-bit codes with int32 and int64 offsets, each with every
       pooling mode on FP32, INT8 and BF16 tables. Bags walk the table with
       negative and positive codes, a fifth of them are empty, and 15% step
       below row 0, so that the decoded row wraps to the top and the rest of
       the bag stays out of range. SKIP, destination and output format are
       random.
     -
     -
   * - test_delta_out_of_range
     - Rows past LAST_ROW 99 from the example of the specification, from
       walks below row 0 and above row 99, and from 32-bit codes of
       0x7FFF_FFFF and -0x7FFF_FFFF, under poison and under skip, with
       INDEX_OOR and INDEX_SKIPPED records of the decoded row.
     -
     -
   * - test_delta_mean_long_bag
     - One bag of 65,535 8-bit codes on a table of 16 rows under mean, and a
       bag of one code.
     -
     -
   * - test_delta_mixed_with_absolute
     - Three rounds of sixteen jobs on four queues, half delta (every code
       width) and half absolute, on an FP32 and an INT4 table with every
       pooling mode, both destinations and both index widths, rung together.
     -
     -
   * - test_delta_base_read_errors
     - SLVERR, DECERR and a response 900 cycles late (the control limit is
       300) on the read of base 8 and of base 300 of a job of 400 bags, over
       the three code widths and both index widths. A base read covers at
       most 128 bases, so base 300 is read in mid-job, and the test fails if
       its read starts at position 0. The job must end early with CSR_READ
       or CSR_TIMEOUT, record INDEX p the first base position of the failed
       read (0 for a read that starts below BASES), BAG zero and at most p
       bags output, and the late response must be counted as LATE_RESPONSE.
     -
     -
   * - test_delta_base_error_in_later_beat
     - A base read of a job of 400 bags answered OKAY on its first one to
       three beats and SLVERR or DECERR from the next, right after them or
       40 or 200 cycles later, for the first base read and one in mid-job.
       The record's INDEX must still be the first base position of the read,
       and at most that many bags may be output, although bags of the good
       beats could have opened.
     -
     -
   * - test_delta_offsets_error_in_later_beat
     - The same for the second offsets pass of a delta job of 400 bags: the
       second read of offset 0, 200, 300 or 350 is answered OKAY on its first
       one to three beats and SLVERR or DECERR from the next. The record's
       INDEX must be the first offset of the read and at most
       max(p - 1, 0) bags may be output.
     -
     -
   * - test_delta_base_double_error
     - The read of base 0, 300 or 200 of a job of 400 bags is held, with the
       control limit at 200,000 cycles. ECC_INJECT arms a double error in
       RAM 2 once no control read has been issued for 300 cycles and only
       the held one is unanswered, and the read is then released, so the
       error lands in its first beat. The job must end early with CSR_ECC,
       INDEX the first base position of that beat and at most that many
       bags output, and ECC_DOUBLE of RAM 2 must count once.
     -
     -
   * - test_delta_base_single_error
     - The same held read of base 0, 300 or 200 of a job of 400 bags, with
       a single-bit error (data bit 2, 17 or 27) armed instead. The job must
       complete exactly as the model gives it without the error, with no
       error record, ECC_SINGLE of RAM 2 must grow by exactly one per job and
       ECC_DOUBLE must stay zero. A good job follows in the same queue.
     - E2
     -
   * - test_delta_dispatch_checks
     - INDICES 0 to 4 bytes past an aligned address and BASES 1 to 4 bytes
       past one for every code size, CODE_W 3 with DELTA on a valid, a
       disabled and an unwritten table and with weighted sum and no weights,
       a short output stride with and without weights (NO_WEIGHTS before the
       output check), and DELTA clear with CODE_W 1 to 3 and BASES odd or all
       ones, which must run as an absolute job.
     -
     -
   * - test_delta_version
     - VERSION reads the release's value (0x00010200 since cache
       partitions) before and after a write to it.
     -
     -
   * - test_delta_abort
     - ABORT of a queue 1,500 cycles into two delta jobs of 40 bags at 300 to
       500 cycles of latency, while a delta job runs on another queue. Then
       the queue resumes, and the resource probes must read idle.
     -
     -
   * - test_delta_queue_reset
     - RESET of one of three queues 800 cycles into three delta jobs each. Its
       counts must clear, the other two queues must complete OK, the queue
       must run again from entry 0, and the resource probes must read idle.
     -
     -

test_random draws its tables with their faults, its jobs, its CACHE_WAYS
values, its PREFETCH commands and its short-bag jobs from five generators of
their own, each seeded from the test's seed. The latency and stall models
keep the environment's generator, whose draws follow the engine's timing. So
a seed runs the same jobs and expects the same records whatever the design's
timing, and a timing change cannot take a fault out of a seed. Each seed logs
a digest of its descriptors and expected records, so that the draws of two
runs can be compared. A faulty sector is never held by the cache (a failed
fill clears its line), and no healthy row of any table shares a sector with
a faulty row, so every read of a faulty row meets its fault whatever was read
before it.

test_random draws delta jobs too. Half the jobs without a forced fault are
turned into delta jobs whose rows decode to the drawn indices modulo 2^32, in
codes of the drawn width or wider where a step does not fit. The run fails
unless delta jobs of all three code widths were drawn.

Short bags
~~~~~~~~~~

These tests are in ``test_short_bags.py``. Their jobs have mostly
one-index bags, so a window of 16 open bags holds few rows and the engine
must bring in the indices of many bags per control latency (interface
specification, section Short bags). Control reads
are answered after a fixed 200 cycles, and at random from 0 to 400 cycles in
the second half of the shape tests. Every output, record and counter is
compared with the model.

The fault tests use a job of 24 short bags (one to three indices, a few
empty), three bags of 40 and 24 more short bags, and place the fault at the
first position of bag 0 (early), bag 12 (in a run of short bags), bag 24
(the switch to long bags) and bag 27 (the switch back). The fault takes the
first read of the array that starts in that position's beat, or, where no
read starts there, the first read that holds the position, in a second job
after the first ran whole and matched the model. Every job that ends
early must meet the bounds of the interface specification,
section Early end of a job, with F the bag of the record's INDEX p, p the
first position of the failed read in F, and p inside the failed read (or
the beat that took the double error). A good job follows each fault in the
same queue, and the resource probes must read idle at the end.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_one_index_bags
     - Jobs of 48 one-index bags in every pooling mode on an FP32 (D = 16)
       and an INT8 (D = 40) table, int32 and int64, both destinations and a
       random output format. Then single out-of-range indices under poison
       and skip (a skipped one gives a +0 row), and four jobs of 64 bags at
       random control latency.
     - X1, X2, X3, E8
     -
   * - test_short_and_long_bags
     - Bags of 1, 2, 3 and 40 indices in runs and shuffled, and empty bags
       alone, in runs and next to bags of 40, each under sum and weighted
       sum with int32 and int64, then mean and max of the shuffled shape at
       random control latency.
     - X1, X2, X8
     -
   * - test_short_bags_around_longest
     - A bag of 65,535 indices between two runs of 20 short bags under max,
       D = 4. About 526,000 cycles, set by the long bag.
     - X1
     -
   * - test_short_delta_bags
     - Delta jobs of 48 bags of mostly one code for 8-, 16- and 32-bit codes
       with int32 and int64 offsets, a tenth of the bags empty and some of
       two codes, then one job per code size with rows past LAST_ROW under
       skip at random control latency.
     -
     -
   * - test_short_bags_read_errors
     - SLVERR and DECERR on an index read at each of the four places, on a
       weight read of a weighted job at both switches, and from the second
       beat of an index read of two or more beats within the first run:
       CSR_READ and an early end within the bounds. For the later beat,
       INDEX may be the read's first position in its bag (a read made for
       one bag) or the first position of its failed beats (a stream read of
       short bags), since the ports do not show which kind of read it was.
     - E6
     -
   * - test_short_bags_read_timeout
     - An index read at each place, and a weight read in the run, answered
       2,500 cycles after its address under a 1,000-cycle control watchdog:
       CSR_TIMEOUT, an early end within the bounds, and one LATE_RESPONSE
       each.
     - E6, E7
     -
   * - test_short_bags_buffer_double_error
     - The index reads (and weight reads, in two weighted jobs) that the
       fault takes at each place are held. Once the other reads have landed
       a double error is armed in RAM 2 and the held reads are released
       oldest first, so the first beat of the first one takes it: CSR_ECC,
       INDEX in that beat, one ECC_DOUBLE count each. Fails: the engine
       outputs up to 18 poisoned bags from the first open one where the
       bound is 16 (``dv/known_issues.txt``).
     - E6
     -
   * - test_short_bags_abort_and_reset
     - ABORT, and then RESET, once 40 bags of a job of 1,000 short bags have
       come out, with one or two jobs of 100 behind it, at control latencies
       of 100 to 300 cycles with another queue running. The first job must end ABORTED in its middle, the other
       queue complete OK, the queue run again, and every resource probe read
       idle.
     - M2, I3
     -

Cache partitions
~~~~~~~~~~~~~~~~

These tests are in ``test_partition.py``. Most of them use one FP32 table of
D = 16 with a stride of 32 KiB that starts 32 bytes into a sector, so every
row touches two sectors, one in set 0 (bank 0) and one in set 1 (bank 1), and
all rows compete for the same eight ways. Which lines the cache holds is not
visible at the ports, so we look through a probe queue with CACHE_WAYS zero.
Its lookups hit the lines that are there and bypass the rest, so the sectors
it reads from memory are exactly the ones missing, and it allocates nothing.
Its hits do age the ways they touch, which the tests take into account where
the next victim depends on it.

Every job is checked against the model as in the other top tests, and every
test checks the hit and miss counters at each check: CACHE_HIT plus
CACHE_MISS of each queue must grow by exactly the sector lookups that the
model gives for that queue's jobs (every sector of every in-range row, once
per row).

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_partition_isolation
     - A hot queue with ways 4 to 7 reads rows 0 to 3 (four lines a set) and
       after its warm-up runs three jobs of those rows while a stream queue
       with ways 0 to 3 reads 40 other rows of the same sets in each round.
       After the warm-up the hot queue's CACHE_MISS must not move and no read
       of its sectors may reach a read port. The same run with 0xFF on both
       queues must show misses of the hot queue, and both counts are logged.
     -
     -
   * - test_partition_mask_zero
     - A queue with CACHE_WAYS zero runs the same job of one row repeated in
       and across bags three times. Every lookup must read its sector from
       memory, also right after the same row, CACHE_HIT must stay zero and
       CACHE_MISS must equal the lookups.
     -
     -
   * - test_partition_mask_changes
     - A hot queue holds rows 0 to 3 in ways 4 to 7. A job of a queue with
       0x0F streams 16 rows and the hot rows must stay. After a CACHE_WAYS
       write of 0xF0 the next job of that queue must evict them, and ways 0
       to 3 must still hold four of the earlier lines per set. Then the same
       queue at 0x0F runs a job of 512 rows with its stream output held, the
       write of 0xF0 comes once its reads have stopped, and the output is
       released. The job must keep its snapshot (the hot rows stay), must
       read sectors after the write, and the next job must take the new mask.
     -
     -
   * - test_partition_overlap
     - 0xFF and 0x0F: the 0xFF queue fills ways 0 to 7 in two jobs, the 0x0F
       queue must evict exactly the lines of ways 0 to 3, and a later miss
       of the 0xFF queue must take the oldest of all eight ways. 0x3C and
       0x0F: a 0x3C job after a 0x0F job must take exactly two lines per set
       of the 0x0F queue, and a further 0x3C job must evict only its own
       lines, while the two lines left in ways 0 and 1 are the oldest.
     -
     -
   * - test_partition_hits_across_queues
     - Lines allocated by a queue with ways 4 to 7 must hit, with no read,
       for a queue with CACHE_WAYS zero and for one with 0x0F. A queue with
       CACHE_WAYS zero that looks up lines still filling for another queue
       (400-cycle memory, its job rung once all reads of the owner were
       taken) must merge or hit and read nothing.
     -
     -
   * - test_partition_invalidate
     - Lines of a 0xF0 queue and of a 0x0F queue are cached and the host
       changes their rows. An invalidate range over rows 2 to 9 must make the
       next jobs read exactly those rows from memory, with the new data,
       while rows 0, 1, 10 and 11 keep their old data. After another change,
       invalidate all must make both queues read every row again.
     -
     -
   * - test_partition_double_error
     - test_double_error_round_trip on a queue with 0xF0, so that the line
       with the tag or data double error is in ways 4 to 7. The bag must take
       at most one round trip longer than clean, read that one sector again,
       give one record and one ECC_DOUBLE count, and keep its output.
     - T4, E3
     -
   * - test_partition_registers
     - CACHE_WAYS reads 0xFF and both counters zero on every queue after
       reset, every queue reads back its own value with the reserved bits
       zero, VERSION reads 0x00010200 and ignores writes, a queue reset
       keeps CACHE_WAYS and both counters, a write of any value clears one
       counter and no other, and a global reset returns all of them to
       their reset values.
     -
     -

test_random draws a CACHE_WAYS value per queue before its jobs, one queue
with none and one with all eight ways, and checks the lookup counts as
above. The two measured shapes (test_perf_lane_occupancy and test_perf_read_bandwidth) run
with the reset value 0xFF, which they read before they start. The
partitions have no item of their own in the requirements.

Prefetch hints
~~~~~~~~~~~~~~

The functional tests of PREFETCH are in ``test_prefetch.py``. Each command is
submitted through ``nhtb/prefetch.py``, which takes the model's outcome of the
command: its completion record (OK, OPCODE 4, every count zero, written at
hand-off in ring order), an INDEX_SKIPPED record per out-of-range row with
INDEX its list position, the rows it looks up and the sectors of those rows.
Before it reads the error log, a check waits until STATUS.PF_BUSY reads 0
(failing after 20,000 cycles unless the test sets a longer bound), because
the records of a command come after its completion. The order of one
command's skip records in the log is not checked, since the specification
does not fix it. The PF counters are compared with the commands submitted
since the test last took them: PF_ROWS and PF_SKIPPED must grow by the
model's rows and skips, PF_ROWS_DROPPED by the COUNT of every command sure
to be dropped while pending (zero in the other tests), and PF_PRESENT +
PF_FETCHED + PF_DROPPED by the sectors of the looked-up rows. Hint lookups
must not move CACHE_HIT or CACHE_MISS, which every test here counts as in
`Cache partitions`_.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_prefetch_then_jobs
     - An FP32 table of 48 rows of 160 bytes at a stride of 192, so a row
       touches two or three sectors and neighbours can share one. A job of
       20 rows on a cold cache must read each of their sectors once. After
       an invalidate all, a PREFETCH of those rows in queue 0 (int32) must
       fetch each sector once and find the rest present, with PF_DROPPED
       zero, and the jobs after it in queue 0 must read nothing from the
       table. The same with an int64 list and the jobs in queue 1. A command
       and a job on the same rows back to back must still read each sector
       once. The read-port counts with and without the command are logged.
     -
     -
   * - test_prefetch_rows_out_of_range
     - int32 and int64 lists of rows 0, -1, LAST_ROW, LAST_ROW + 1,
       2^31 - 1 and -2^31, and in int64 also 2^32, 2^32 + 3, -2^40,
       2^63 - 1 and -2^63, on a table of 20 rows. On a table with LAST_ROW
       2^32 - 1 the int64 row 0xFFFF_FFFF is looked up, and the int32 -1 and
       the int64 2^32 and 2^32 + 2 are skipped. Records, PF_ROWS, PF_SKIPPED and the
       sector sum must match the model, and a job after the commands must
       read its rows.
     -
     -
   * - test_prefetch_count_zero
     - A COUNT 0 command alone completes OK and looks up nothing. Then queue
       1's command runs with its first list read held for 1,500 cycles
       while queue 0 hands off a command of 30 rows (with skips) and a
       COUNT 0 command. PF_BUSY must read 1 after all three completions,
       PF_ROWS_DROPPED must grow by exactly 30, and the cancelled command
       must write no record while the running one is counted in full.
     -
     -
   * - test_prefetch_count_max
     - A command of COUNT 65,535 over an FP32 table of 32 rows of 16 bytes
       (eight sectors, four rows each), 13 of its rows out of range, and a
       job after it in the same queue. Both completions must arrive while
       PF_BUSY still reads 1, rows and skips must add up to 65,535, the
       sector sum must equal the looked-up rows, each of the eight sectors
       must be read once, and hints must fetch at least six of them (the
       job may look up two first).
     -
     -
   * - test_prefetch_rejections
     - A list at +2 (int32), at +4 and +12 (int64), a table never committed,
       an uncommitted table with a misaligned list (BAD_FIELD first) and a
       table whose descriptor word holds an injected double error. Each
       must give one record of its reason with QUEUE, JOB_TAG and TABLE and a
       REJECTED completion with OPCODE 4. No list read, no row read and no
       PF count may follow, and ECC_DOUBLE of the descriptor RAM must be 1.
     -
     -
   * - test_prefetch_hint_read_errors
     - Rows of one sector each whose reads get SLVERR, DECERR or no answer
       within a 1,000-cycle watchdog (the response comes 2,500 cycles
       late), three rows each, with three healthy rows in the same command.
       Alone, each failed hint read must write one record with the
       command's QUEUE, JOB_TAG and TABLE, BAG zero and INDEX the sector's
       byte address. With waiters, a job in another queue is rung once the
       hint reads are accepted and held (400 cycles for the error
       responses), and its bags must be poisoned with their own records as
       the model gives them, in addition to the hint records. Each failing
       sector must be read once, LATE_RESPONSE must count every late
       answer, and a job at the end must read the rows again.
     -
     -

test_random draws PREFETCH commands among its jobs. A queue whose ring holds
at least four entries gets one command per batch with a chance of 0.4, of up to
24 healthy rows of a random table, a tenth of them out of range, and now and
then COUNT 0. The counters are compared after every batch, and the seed
fails if it ran no command with a skipped row.

The tests of dropped commands, recovery and throughput with hints are in
``test_prefetch_drops.py`` and ``test_prefetch_perf.py``. Their hinted tables
hold FP32 rows of D = 16 at a stride of 64 on sector boundaries, so each row
is one sector and a hint read names its row. Counts are taken from the six PF
counters once STATUS.PF_BUSY reads 0, against the counters at the start of
the test. In every test looked up + skipped + dropped rows must add up to the
COUNTs of the commands, and where each row is a sector that was never read
before, the looked-up rows of a dropped command must lie between its hint
reads and its hint reads plus PF_DROPPED. A command that runs alone waits
for MSHRs instead of having its lookups dropped at the bank, which
``test_prefetch_slow_memory`` checks with 2,048 sectors. The older tests keep
their commands of at most 100 rows whose every row must be read. A drop by a
register write is
checked at the read ports: no read of the dropped command may be accepted on
AR more than 16 cycles after the write's response. Of those, 8 are the
cycles in which a lookup already in a bank may still allocate (Prefetch
hints, Drops), and we allow 8 more from allocation to AR with both ports
always ready.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_prefetch_replaced_under_mshr_pressure
     - Queue 3 first caches the rows of J1 and J2, so that they need no
       MSHR. Queue 0 then runs an all-miss FP32 job of two bags of 40 whose
       reads are answered after 5,000 cycles, and once fewer than 64 MSHRs
       are free queue 3 gets PREFETCH Pa (300 rows), job J1, PREFETCH Pb
       (200 rows) and job J2. Fewer than 64 MSHRs must stay free until
       queue 0's reads are due, and J1 and J2 must complete within 2,000
       cycles of queue 0's job. PF_ROWS_DROPPED must grow by exactly Pa's
       300 rows and PF_ROWS and the sector counts by Pb's 200.
     -
     - P1
   * - test_prefetch_abort_reset_reads_outstanding (abort, reset)
     - Queue 2's command of 4,000 rows has the hint reads of list positions
       2040 (DECERR after 1,500 cycles) and 2041 (never answered, limit
       3,000) and the list read that holds position 2600 (held and
       answered DECERR after the abort, or lost under a limit of 8,000 for
       the reset) outstanding, with queue 6's command of 100 rows (10 out
       of range) pending, when queue 2 is aborted or reset. The log must
       hold ROW_DECERR and ROW_TIMEOUT with INDEX the sector address and
       CSR_READ or CSR_TIMEOUT with INDEX the first position of the failed
       read, each naming queue 2 and the command's tag, and queue 6's ten
       INDEX_SKIPPED records. Queue 6's command must read each of its rows
       once, PF_SKIPPED must grow by 10, PF_FETCHED must equal the hint
       reads, queue 2's looked-up rows must be its reads plus the bank
       drops and its dropped rows the rest, and every resource probe must
       read idle afterwards.
     -
     - P2
   * - test_prefetch_list_read_errors
     - For SLVERR, DECERR and a lost read (limit 1,000) on the list read
       that holds position 600 of a command of 1,200 rows on queue 1, a job
       follows the command and completes before the read fails, and a
       PREFETCH of 50 rows is rung after. Each entry must have exactly one
       completion, in ring order, and the log one CSR_READ or CSR_TIMEOUT
       record with INDEX the first position p of the failed read. PF_ROWS
       must grow by p + 50 and PF_ROWS_DROPPED by 1,200 - p.
     -
     - P3
   * - test_prefetch_cache_ways_write
     - Queue 3 (0xF0) caches four rows of one set. Queue 4's command waits
       behind queue 5's when queue 4's CACHE_WAYS is written 0xF0, which
       must drop all 600 of its rows and read none of them. A command of
       queue 4 under 0xF0 then streams 2,000 rows of other sets, followed
       by eight rows of that set, and queue 4's CACHE_WAYS is written 0x0F
       once 300 of its reads have been made. No read of it may come later
       than the bound above, queue 3's four lines must still hit from a
       probe queue with CACHE_WAYS zero, and the dropped rows must be all
       the ones it did not look up. A command of eight rows of the set
       under 0x0F must then leave queue 3's lines in place.
     -
     - P5
   * - test_prefetch_descriptor_commit
     - Queue 4's command of 3,000 rows of table 1 runs, queue 5's of 500
       rows of table 1 and queue 6's of 100 rows of table 2 wait, and table
       1 is committed again at a new base. No read of the old region may
       come later than the bound above, queue 5's command must read none
       of its rows, queue 6's must read all of its, and PF_ROWS_DROPPED
       must hold queue 5's 500 rows and the rest of queue 4's. A job and a
       command on table 1 that follow must read only the new region.
     -
     - P5
   * - test_prefetch_abort_reset_resources (abort, reset)
     - Queue 2 holds a command of 3,000 rows and two jobs of 30 bags, queue
       5 a job, at 300 to 500 cycles of latency. Queue 2 is aborted or
       reset once 150 row reads are outstanding. Jobs end ABORTED or run
       to their end as the model allows, queue 5's job completes OK, a job
       of queue 2 runs after, and every ROB slot, MSHR, read ID, control
       slot and job slot must be free afterwards.
     -
     -
   * - test_prefetch_invalidate_fills_outstanding
     - A command fetches 64 rows with reads answered after 2,000 cycles.
       While they are outstanding the host rewrites the rows, and queue 0
       runs an invalidate range over them (then, for 64 other rows, an
       invalidate all) and a job of the rows. The job must give the new
       rows, and so must a second job once the old fills have landed.
     -
     -
   * - test_perf_lane_occupancy_prefetch (``test_prefetch_perf.py``)
     - test_perf_lane_occupancy, with queue 1's command of 65,535 rows of
       another table rung just before the measured run and still running
       at its end. At least 85%, the target of the INT8 case. Reads of the
       INT8 table and hint rows in the window are logged.
     - T1
     - P4
   * - test_perf_read_bandwidth_prefetch (``test_prefetch_perf.py``)
     - test_perf_read_bandwidth, with queue 1's command of 65,535 rows
       running throughout. Only the job's own reads count, and they must
       come to at least 55%.
     - T2
     -
   * - test_perf_prefetch_benefit (``test_prefetch_perf.py``)
     - After a warm-up of the INT8 case, the INT8 case runs twice on queue
       0, the second time with queue 1's command of job B's 512 rows rung
       with it. Job B (FP32, D = 64, 12 bags of 40 and one of 32 over 512
       rows of a table never read, fixed 200-cycle latency, output to
       memory) is rung on queue 2 when the INT8 case has completed, each
       time on a table of its own. B's time from its doorbell to its
       completion record is reported both ways, with no target.
     -
     - P4
   * - test_prefetch_slow_memory (``test_prefetch_gate.py``; 400, 200)
     - After an invalidate-all, one command of all 512 rows of an FP32
       table (D = 64, STRIDE 256 on sector boundaries, 2,048 sectors) with
       nothing else running and every read answered 400 (or 200) cycles
       after its AR. With no demand and no ECC error, only two of the races
       of the specification's section Rows can drop a hint that has 65 MSHRs
       free, so PF_DROPPED may be at most 32, and PF_PRESENT must be zero. A
       job on every row then must miss, and read, exactly the dropped
       sectors.
     -
     -

Commands of several queues waiting behind a running one are tested in
``test_prefetch_pending.py``. Queue 0's command of 200 rows, four of them
out of range, is held on the list read that holds position 160. It looks up
the rows of the reads before that one and cannot finish until the test
releases the read. The other commands are rung one at a time, each once the
completion record of the one before has arrived, so the hand-off order is
the one the test chose. Each command names rows of its own on one-sector
hint tables and has its own count of rows and of skipped rows, so a command
run out of turn, merged with another or lost changes the counts. A command
with another behind it gets its first row answered 500 cycles late, so
that it is still running when the test looks. Row reads take 20 to 60
cycles, so no hint lookup meets the MSHR reserve and every lookup must
fetch.

At each step the read ports must show one read of every row of the
finished commands and of the running one (for queue 0's, of the rows before
the held read), and none of a waiting or dropped command. PF_ROWS,
PF_SKIPPED and PF_FETCHED must have grown by exactly those rows, skips and
reads, PF_ROWS_DROPPED by the COUNT of every dropped command, and
PF_PRESENT and PF_DROPPED must stay zero. The first read of each command
must come after the last answer to the command before it. At the end a job
in each command's queue on 12 of its rows must read none of them, or each of
them once for a dropped command.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_prefetch_pending_in_hand_off_order
     - B (24 rows, one skipped, queue 5), C (40 rows, queue 2), D (56 rows,
       three skipped, queue 7) and E (16 rows, two skipped, queue 3) are
       handed off in that order behind queue 0's command. A job behind C in
       queue 2 must complete while queue 0's list read is still held, and
       each command's completion must come before its first row read. Once
       the read is released, B, C, D and E must run one at a time in that
       order.
     -
     -
   * - test_prefetch_pending_replaced
     - Behind queue 0's command, queue 6 hands off P1 (30 rows, two
       skipped), queue 1 hands off Q (36 rows), queue 6 hands off P2 (20
       rows), which replaces P1, and queue 4 hands off S (12 rows).
       PF_ROWS_DROPPED must grow by P1's 32 rows before queue 0's read is
       released, and P1 must read none of its rows and write no record. Q,
       P2 and S must then run in that order, so P2 waits behind Q.
     -
     - P1
   * - test_prefetch_pending_one_dropped (ways, commit, abort, reset)
     - Queues 5, 2 and 7 hand off B, C and D behind queue 0's command, C on
       a table of its own. Queue 2's CACHE_WAYS is then written, C's table
       committed at a new base, or queue 2 aborted or reset. Exactly C's 46
       rows must be dropped, B and D must run whole in order, and the job of
       queue 2 must read C's rows (in the new region after the commit).
     -
     - P5

Run alone through ``make -C dv/tests/top`` with ``COCOTB_TEST_FILTER``,
test_prefetch_pending_in_hand_off_order simulates 4,763 cycles,
test_prefetch_pending_replaced 3,881 and each of the four cases of
test_prefetch_pending_one_dropped about 3,170. On the loaded 8-core machine
they took 4.2, 3.8 and 6.4 s of CPU time (user and system time of the make,
the four cases together in one process).

Update jobs
~~~~~~~~~~~

The tests of UPDATE are in ``test_update.py``. Each UPDATE is submitted
through ``nhtb/update.py``, which takes the model's result for it on a
memory that already holds the rows of every UPDATE submitted before, so a
job rung behind an UPDATE is expected to read the new rows. The scoreboard
takes the output writes that fall in a trained table's rows as that
table's running UPDATE (one runs at a time, and its record follows every
row write's response). For every UPDATE it compares the completion record
field by field, ROW_BAG included, and the bytes written with the model's:
exactly the D + 1 words of each row written, each byte once, in entry order
and all answered before the record. When the test ends, every trained
table's whole region in memory (rows not listed and the bytes past 4D + 3
of each row included) must equal the model's. CACHE_HIT + CACHE_MISS of
each queue must grow by the sectors of G(u) and W(u) of its UPDATEs and the
sectors of its forward jobs. Records, ERR_COUNT and the ECC counters of
RAMs 0 to 9 are checked as for jobs.

A forward job of another queue that reads rows while an UPDATE writes them
uses bags of one row, each in one sector, and each bag may match the old or
the new row.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_update_d4_shared_sectors
     - D = 4, STRIDE = 4D + 4 (neighbouring rows share sectors), int32, two
       UPDATEs of 24 rows back to back.
     -
     -
   * - test_update_d100_int64_weights
     - D = 100, int64 arrays, weighted sums, with OUT_FMT, DEST and CODE_W
       set, which must be ignored.
     -
     -
   * - test_update_d128_across_4k
     - D = 128, STRIDE = 4D + 4 from a base 260 bytes below a 4 KiB
       boundary, so rows and their writes cross 4 KiB.
     -
     -
   * - test_update_d512
     - D = 512, int64, rows of 2,052 bytes written in several bursts.
     -
     -
   * - test_update_empty_lists_and_hot_row
     - Entries with no contribution and a gradient row that nearly every
       entry reads, some several times, then an UPDATE whose lists are all
       empty.
     -
     -
   * - test_update_contributions_out_of_range
     - Contributions below 0 and at or above B, with and without SKIP,
       int32 and int64, and B = 0.
     -
     -
   * - test_update_zero_and_one_entry
     - U = 0 and U = 1, with and without weights.
     -
     -
   * - test_update_65535_entries
     - U = 65,535 at D = 4, one contribution each.
     -
     -
   * - test_update_forward_jobs_same_queue
     - A forward job before the UPDATE in its queue reads and caches the
       old rows, one after it must read the new ones.
     -
     -
   * - test_update_beside_other_queues
     - Two forward jobs and a PREFETCH of the trained table in three other
       queues while the UPDATE runs (row write responses after 200 cycles),
       then a forward job after its record that must read every new row.
     -
     -
   * - test_update_two_queues_one_table
     - A second UPDATE of overlapping rows in another queue, rung once the
       first writes, must write no row before the first's writes are all
       answered and must start from the first's rows.
     -
     -
   * - test_update_three_queues_at_once
     - Three UPDATEs rung together in three queues, two on disjoint rows of
       one table and one on another table. Whatever the dispatch order,
       none may write a row before the one before it has every row write
       answered.
     -
     -
   * - test_update_backpressure
     - UPDATEs of D = 4, 36 and 132 under random stalls on every channel
       the bench drives (probability 0.3) and read latency of 10 to 150
       cycles, each followed by a forward job of its rows in another queue.
     -
     -
   * - test_update_random
     - Three rounds of random UPDATEs (D, STRIDE, widths, pooling, SKIP,
       empty and out-of-range lists) and forward jobs on four tables, each
       table's jobs in a queue of its own, all rung together. The draw
       follows ``SEED``. Fails (see below).
     -
     -
   * - test_update_dispatch_rejections
     - Each BAD_FIELD cause of the four checks, NO_WEIGHTS and
       TABLE_INVALID, each followed by an UPDATE that runs, and GRAD + B x
       GRAD_STRIDE exactly at 2^48, which passes.
     -
     -
   * - test_update_malformed_rows
     - ROWS equal, decreasing, past LAST_ROW and negative (int32 and int64,
       and 2^32 in an int64 list), and malformed offsets before, at and
       after the bad row, each followed by an UPDATE that runs.
     -
     -
   * - test_empty_job_after_rows_bad, test_empty_job_after_offset_order
       (``test_stale_end.py``)
     - An UPDATE rejected in its first pass with ROWS_BAD at position 2
       (ROWS 1, 2, 1, 4) or OFFSET_ORDER at position 4, followed in the same
       queue by an UPDATE with U = 0 or a forward job with B = 0, rung with
       it or after its record, at control latencies of 0 and 20 cycles. The
       second job must complete OK with zero counts and no error record.
     -
     -
   * - test_update_failed_write_marks_table_bad
     - A row write answered SLVERR gives ERROR, OUT_WRITE with ROW_BAG and
       TD_BAD_LO set. An UPDATE, a job and a PREFETCH on the table are then
       rejected with TABLE_BAD, an UPDATE of another table runs, and after a
       commit the table is used again.
     -
     -
   * - test_update_row_read_errors
     - SLVERR on a trained row and DECERR on a gradient row that two entries
       read: those entries write no row, only the trained row's record sets
       ROW_BAG, and the first error is the trained row's (INDEX r, ROW_BAG
       set).
     -
     -
   * - test_update_gradients_read_anew
     - Gradient rows cached by a forward job (the matrix committed as a
       table) and by an UPDATE are rewritten with no invalidate. The next
       UPDATE and a forward job behind it must read the new ones, and an
       UPDATE with B = 2^32 - 1 reads rows far past the matrix.
     -
     -
   * - test_update_abort
     - ABORT after 5 and after 60 row writes of an UPDATE of 200 entries.
       The written rows must be a prefix of the full run's, whole and equal
       to the model's (entries 0 to j-1), ENTRIES_OUT k must allow
       k - j <= 9 with j below U, ROWS_NOT_WRITTEN must be k less the rows
       written, SKIPPED within the counts of entries below j and below k,
       and every write answered before the record. The queue then resumes
       and a forward job reads the rows as written. A queue reset after 20
       row writes of a third UPDATE must end it the same way, and QSTATUS
       RESETTING must not clear before its record.
     -
     -
   * - test_update_retired_write_marks_table_bad
     - A row write's response held past WDOG_OUT (64): ERROR with
       OUT_TIMEOUT and ROW_BAG, TD_BAD_LO set, the next UPDATE on the table
       rejected with TABLE_BAD, and the response released afterwards
       counted as LATE_RESPONSE.
     -
     -
   * - test_update_buffer_ecc
     - ECC_INJECT of RAM 9: a single-bit error is corrected and counted
       once in ECC_SINGLE[9]. A double error in the first beat written to
       the update buffer gives one ACC_ECC for entry 0 (ROW_BAG set if the
       beat is of W(0), either is accepted), one count in ECC_DOUBLE[9], no
       row for entry 0 and the other entries written.
     -
     -
   * - test_update_worked_examples
     - The worked examples of the update step, one UPDATE each, with the
       rows written also compared with the examples' values.
     -
     -
   * - test_perf_update_rate (``test_perf_update.py``)
     - D = 128, U = 4,096 rows on sector boundaries never read before, one
       contribution each spread evenly over B = 256, read ports, control
       reads and row write responses after 200 cycles: cycles from the
       doorbell to the completion record over 4,096 must be at most 12.
       test_perf_update_rate_d4 and test_perf_update_rate_d512 report the
       same shape at D = 4 and D = 512.
     -
     -

On the tree with the training path wired, every test of ``test_update.py``
passed with ``make -C dv/tests/top -j3
COCOTB_TEST_FILTER='test_update|test_perf_update'`` at ``SEED`` 1, apart
from the update rate. test_update_65535_entries simulated 488,323 cycles
from the doorbell to the record (7.45 a row) and took 466 to 723 s of wall
time on the machine at a load average of about 30, the others 5,000 to
66,000 ns of simulated time each. test_perf_update_rate came to 25.42 cycles
per row against the target of 12 and is a known issue, and the two reported
shapes to 10.32 (D = 4) and 97.42 (D = 512) cycles per row (Top-level
testbench, section Throughput targets).

test_update_random first failed at ``SEED`` 1, 2, 3 and 4: a row write split
into two bursts at a 1 KiB or 4 KiB boundary sent its second burst to an
address whose bits 47:16 were wrong (0x1A4_0E5C_7C00 for 0x1000_7C00 at
``SEED`` 2). nh_out added the upper half of a row's address product one
stage after forming it, beside the lower half of the beat behind it, so a
row's later burst took the upper product of whatever entered its pipeline
next. With the upper product carried down with its beat, the test passed at
``SEED`` 1, 2, 3, 4 and 7.

Update errors and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``test_update_errors.py``, ``test_update_recovery.py``,
``test_update_coherence.py`` and ``test_perf_update_int8.py`` drive UPDATEs
into faults. Their helpers are in ``nhtb/update_faults.py``. An UPDATE that
may end early is submitted with the early end its cause allows, and the
scoreboard then checks it against the full run as the specification's
section Early end of an update gives: the entries whose rows were written
must be a prefix of the full run's, byte for byte, entries j to k-1 write
no row, k - j is at most 9, and j and k keep the bound of the cause (j is
below U for an abort, j <= F < k for a CONTRIB read, k <= p for a ROWS read,
k <= max(p - 1, 0) for an offsets read). ROWS_NOT_WRITTEN must be k less
the rows written, SKIPPED must lie between the skips of the entries that
closed for certain and those of the k entries, and the records of entries
that may have been open are optional. The rows of such an UPDATE are not
laid over the model's memory, so the jobs that read them are submitted
after its record. Its sector lookups are not known, so tests with an early
end do not check CACHE_HIT and CACHE_MISS while it runs. The ports do not
show which entries had opened their row bag, so that every entry that
reached the output has both bags is seen only through ENTRIES_OUT.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_update_grad_rows_zero_and_one
     - B = 0 and B = 1, with and without SKIP, int32 and int64, with
       contributions at B - 1, at B and negative (down to -2^63), one
       weighted case.
     -
     -
   * - test_update_failed_writes_table_bad
     - SLVERR, DECERR and a retired row write whose response comes after
       the record, on tables 13, 40 and 63. An UPDATE, a job and a PREFETCH
       of the table behind it in queue 0 and in queue 1 are rejected with
       TABLE_BAD, TD_BAD_LO or TD_BAD_HI shows exactly the table, and after
       a commit the same six run. Queue 1 is rung once queue 0's UPDATE
       writes, so its UPDATE is dispatched after that record.
     -
     -
   * - test_update_row_read_errors
     - SLVERR, DECERR and a retired read answered late, on a gradient row
       and on a trained row, each alone and shared: two entries reading the
       gradient row, or W(2) meeting the line of a forward job's slow read
       of the trained row. The bench counts the reads of the sector.
     -
     -
   * - test_update_ecc_matrix
     - A single and a double error in the cache tag and data words that a
       row bag hits, the gather buffer and accumulator words of G(0) and of
       W(0), the row metadata word of G(0), the update buffer words of G(0)
       and of W(0) (armed once G(0)'s beat is in), the first-pass offsets or
       ROWS word, and the second-pass CONTRIB and weight words (their read
       held until the error is armed). Other rows of the job come 300 or
       600 cycles later, so the first word written is entry 0's.
     -
     -
   * - test_update_abort_and_reset_points
     - ABORT at 12 points and RESET at 5 of an UPDATE of 64 entries with one
       contribution each (cycles after the doorbell, or a count of the
       job's row reads or row writes), queue 1's forward job rung behind
       it, and the resource probes after each.
     -
     -
   * - test_update_second_pass_read_faults
     - SLVERR on ROWS, DECERR on the offsets (int64), SLVERR and a lost
       read on CONTRIB and a lost read on ROWS, each at position 200 of 300
       entries in the second pass. ROWS and the offsets are read once in
       the first pass, so a pass-through fault takes that read and the
       failing one comes second.
     -
     -
   * - test_update_block_reset, test_update_queue_reset_first_doorbell
     - A block reset while rows are written and a queue reset while
       entries open. A read of ID and a doorbell (block reset), or a
       doorbell in the cycle after a QSTATUS poll reads RESETTING clear
       (queue reset), must be taken at once, and the UPDATE rung by it runs
       from the rows memory holds.
     -
     -
   * - test_update_new_gradients_unaligned
     - Two shapes with GRAD, table base and table end at multiples of 4
       that are not multiples of 64. A forward job caches the rows at both
       ends and the gradients first. Two UPDATEs with new gradients
       written between them, each followed by a forward job.
     -
     -
   * - test_perf_lane_occupancy_update (``test_perf_update_int8.py``)
     - The INT8 lane-occupancy case on queue 0 while queue 1 runs the
       UPDATE of the update-rate case, reported with no target.
     -
     -

Run through ``make -C dv/tests/top -j3 COCOTB_TEST_FILTER=...`` on the
tree of the merged training path, every test above passed. The ABORT and
RESET writes that came during the first pass ended the UPDATE with no
entry out. Those that came while entries opened ended it with 19 to 56
entries out, and in each k - j was 7, with exactly the rows of entries 0 to
j-1 written. Those that came after the last row had been issued let it
complete OK, as the specification allows. The second-pass faults ended it
with 6 to 208 entries out and k - j of 6 to 8. Each shared read was made
once, for both lookups. The measured INT8 case kept 92.5% of the lanes busy
(34,601 cycles for 32,000 beats, no INT8 sector read) while the UPDATE ran
at 32.6 cycles a row over its whole run, which includes the INT8 job. The
tests passed at ``SEED`` 1 and 2, the perf test at 1 only.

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
   * - test_perf_lane_occupancy_fp8 (``test_fp8.py``)
     - The same with FP8 E4M3 rows of 128 bytes back to back, through the
       same measurement.
     - T1
     -
   * - test_perf_lane_occupancy_delta (``test_delta.py``)
     - As test_perf_lane_occupancy with 8-bit delta codes: INT8, D = 128,
       200 bags of 40 rows of a 400-row table, each bag a walk of codes from
       -127 to 127. The second run must read nothing and keep the lanes busy
       at least 85% of its cycles.
     - T1
     -
   * - test_perf_read_bandwidth
     - FP32, D = 64, 8,000 distinct rows in 200 bags of 40, fixed 200-cycle
       latency. Exactly 8,000 rows of 256 bytes must be read, and bytes read
       over cycles must be at least 55% of 128 bytes per cycle.
     - T2
     - R11
   * - test_double_error_round_trip
     - The round trip is the largest difference between a one-row bag run
       all-miss and then all-hit, over three rows, at a fixed 200-cycle
       latency. For a tag word and then a data word, a bag of four cached
       rows is timed clean, its first line is invalidated and filled again
       with a double error injected, and the bag is run again. It may take at
       most one round trip longer, must read that one sector again, and must
       give one record with INDEX the sector address, one count in
       ECC_DOUBLE and the model's output.
     - T4, E3
     -
   * - test_mixed_hits (planned)
     - About half hits at two lookups per cycle.
     -
     - R12
   * - test_perf_short_bags (``test_short_bags.py``)
     - FP32, D = 64, 2,000 bags of one index over 512 rows that a first job
       of bags of 32 has cached, every control read answered after 200
       cycles, FP32 output to memory. The measured job must read nothing,
       and its output bytes over the cycles from its doorbell to its
       completion must be at least 75% of 64 bytes per cycle. Fails (see
       below).
     -
     -

Both throughput targets are measured by ``make test``, which runs the top
bench. In the run of ``make test`` on the tree with FP8 rows and delta-encoded
indices, the lane occupancy came to 94.7% against the target of 85% (32,000
lane beats in 33,788 cycles, 94.8% before the offsets reads waited for whole
bursts), and the read bandwidth to 60.5% against 55% (Top-level testbench,
section Throughput targets). With FP8 E4M3 rows the lane occupancy also came
to 94.7% (33,789 cycles), and with 8-bit delta codes to 94.7% (33,793
cycles). On the tree with cache partitions wired, with every way open, the two
came to the same 94.7% (33,788 cycles) and 60.5% (26,453 cycles). The cache
double-error target is measured by the same ``make test`` in
test_double_error_round_trip and test_partition_double_error, which both
pass. At 200 cycles of memory latency a double error in a cached data word
added 201 cycles to its bag against a round trip of 203 measured in the
first test, and 202 against 202 in the second, the same as a tag word in
each. With T the write stage of the hit, the data word leaves the data RAM
at T + 1 and is now decoded in that cycle, a cycle earlier than before. In that
cycle nh_cache tells nh_mshr to put the read on AR under the bank's MSHR
candidate, and the refetch allocates that MSHR at T + 2, when its read is
on AR. A miss has its read on AR at T + 2 too. Before that check the error
was known only at the decode (T + 2), the refetch waited a cycle in a
register and reached AR at T + 4, and the data word added 204 cycles
against 202 in test_partition_double_error. A version that allocated the
MSHR straight from the decode met the figure as well, but its path ran from
the data RAM's row select into the waiter links of nh_mshr and missed the
clock of nh_top by 87 ps in synthesis. When the write or decide stage
takes the candidate at T + 1, or no read port can take the read then, the
refetch allocates from its register and reaches AR at T + 3 at the
earliest, a cycle after a miss, and no test measures that case. The refetched sector is also not kept in the
cache, so the next bag that reads it misses once more.

The short-bag target was measured with ``make -C dv/tests/top
COCOTB_TEST_FILTER=test_perf_short_bags`` on the tree before the index
stream for consecutive short bags. It came to 27.3% (512,000 bytes in
29,336 cycles) against 75%, with one control read for each bag, and is
listed in ``dv/known_issues.txt``.

ECC errors
~~~~~~~~~~

``test_ecc_matrix`` runs every case of the `ECC matrix`_ one after another and
reports all failing cases together (items E1 to E5).

``test_tag_error_found_by_invalidate`` (``test_rules.py``, items E1 and E3)
fills a one-sector row with a tag double error armed and then invalidates the
row before any lookup reads the set. The walk must give exactly one
CACHE_TAG_ECC record, with INDEX the sector modulo 512 (the set's lowest
sector), and one ECC_DOUBLE count, and the next two lookups of the row must
read it from memory once, with no further record.

``test_acc_ecc_last_write`` (``test_rules.py``, items E1 and E4) arms an
accumulator double error before each of four one-bag jobs, so that the first
row with data takes it. By the accumulator row of the ECC_DOUBLE table in the
interface specification, section Corrected errors, the word is read, counted
once and logged as ACC_ECC for bags [5, 30] (row 30 failing, which still
adds) and [1000, 5, 1001] under SKIP (the check pass reads it). It is never
read, with no count and no record, for [30] alone and for [5, 1000] without
SKIP, whose bags are poisoned at their close.

Three tests go further than the matrix for the descriptor and buffer RAMs,
the first two in ``test_descriptors.py`` and the third in
``test_offsets_and_indices.py``. Each ends by requiring every bench-top
resource probe at its idle value once the ports are idle.

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - Test
     - What it does
     - Items
     - Review
   * - test_descriptor_double_error_until_rewrite
     - A commit takes a double error. The first job on the table is rejected
       with TABLE_ECC, after which TD_VALID shows the table invalid, a job on
       another table runs, and two more jobs on the table are rejected with
       TABLE_INVALID. A commit of the same descriptor makes the table usable
       again, and two jobs on it must match the model.
     - E5, E1
     -
   * - test_commit_meets_descriptor_double_error
     - 48 times, a commit takes a double error, a job on the table is rung,
       and after 0 to 47 idle cycles the same descriptor is committed again
       with one TD_COMMIT write. The job must either be rejected with
       TABLE_ECC or match the model with the new descriptor, and both
       outcomes must occur over the spacings. Once the commit's response has
       come, TD_VALID must show the table valid whatever the job found, and
       the next job must run. The job took the new descriptor at spacings 0
       to 5 and found the old word from 6 on.
     - E5, E1
     -
   * - test_index_beat_double_error
     - Jobs whose offsets start at o[0] = 13 (int32) or 7 (int64), inside
       the second beat of the index array. Every index read is held until
       both offsets passes have been answered, the double error is armed, and
       the reads are released oldest first, so the first index beat written
       is the one where bag 0 starts. The job must end early (CSR_ECC) within
       the bounds of the specification's section Early end of a job, with
       INDEX o[0] in the record and the completion, not the start of the
       beat. A weighted sum does the same with its weight reads held, after
       every index read has been answered. The next job of the queue must run
       normally. The test fails if any other control read comes while the
       error is armed.
     - E1
     -
   * - test_offsets_read_error_with_bad_offsets
     - The example of the specification's section Early end of a job. A job
       of 30 bags has o[3] < o[2] in the first beat of its first offsets
       read, and a later beat of that read (beat 1, 2 or 3, right after the
       earlier beats or 40 cycles later) answers SLVERR or DECERR. The job
       must be rejected with CSR_READ, INDEX 0 and nothing output, and the
       test fails if that read does not start at position 0 or has too few
       beats. Then the same offsets in a job of 200 bags (int32) or 100 bags
       (int64), whose last offsets read answers SLVERR, must be rejected
       either with OFFSET_ORDER at position 3 or with CSR_READ at the failed
       read's first position, which the specification leaves free, also when
       the first read is answered 300 cycles late, after the failed one. The
       run on the final RTL gave CSR_READ in every case. The test fails if the offsets took
       one read, or if the failed read was never issued while the first was
       late. Each job is followed by a good one in the same queue.
     - E6, E9
     -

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
     - fma_edges, fma_random, fma_max_mode, fma_carry_chains,
       dequant_edges, dequant_random, dequant_carry_chains,
       recip_every_count, mean_every_count, mean_cases, model_rounding,
       max_cases, widen_every_value, narrow_cases
     - the FP32 datapath bit for bit, the reciprocal for every n from 1 to
       65,535, every FP16 and BF16 value widened, and carries and borrows
       across the whole exact sum of the FMA and the dequantizer, with a
       normal and a subnormal addend swept over every exponent difference
       around the product
     - X6, X7, X8, X9, T3
   * - model
     - test_job.py, test_mean.py, test_numerics.py, test_offsets.py,
       test_records.py
     - the model against exact arithmetic and the specification's examples,
       the mean within 1 ulp of float64 for every n
     - X1, X4, X6 to X9, T3, E8, E9
   * - red
     - modes_and_dims, slot_patterns, one_row_bags, ecc_injection,
       ecc_injection_past_word, acc_error_behind_row_causes, throughput,
       reset_midstream
     - index-order pooling with eight bags open, has-data on skipped rows,
       accumulator single and double errors with their events, no flip for
       a BIT past the accumulator word, ACC_ECC ranked behind the row causes
       of its bag, at least 0.85 beats per cycle
     - X7, X9, E2, E4
   * - fin
     - formats_and_pools, mean_cases, random_jobs, throughput,
       training_rows, training_beside_forward
     - mean examples and every power-of-two count, output formats, poison,
       job counts, output rate. Training rows of D = 4, 16, 31, 32, 33, 48,
       100, 128 and 512 as FP32 with m' at word D (in a beat of its own when
       D is a multiple of 32), the row number on every beat, rows not written
       counted with their first cause and ROW_BAG, and forward jobs of every
       pooling mode between them
     - X3, X8, T3
   * - regs
     - commits_and_lookups, ecc_counts, lookup_meets_commit,
       prefetch_counters, counter_wrap, status_pf_busy, ways_write_pulse,
       commit_pulse, table_bad_marks, update_fields, bad_marks, end_at_limit,
       error_counters_wrap, overflow_counter_wraps, ecc_counters_wrap,
       cache_counters_wrap, prefetch_counter_clear_at_top,
       ecc_inject_bit_past_word
     - each commit check on its own, a table ending exactly at 2^48, DISABLE,
       unwritten tables, a single error counted on every lookup until the
       next commit, a double error counted once and then TABLE_INVALID, no
       lookup taken while a commit runs and the valid bit of a commit kept
       when a lookup in the commit's own cycle decodes the old word's double
       error, the six prefetch counters under random increments with a clear
       that beats an increment in its cycle and a 32-bit wrap, STATUS[1], and
       each pulse two cycles after the write is accepted on W, no later than
       the write response, with the new value or descriptor read from its
       cycle on. ERR_COUNT of a logged reason and of the late response,
       ELOG_OVERFLOW with the log full, ECC_SINGLE and ECC_DOUBLE,
       CACHE_HIT and CACHE_MISS and PF_ROWS_DROPPED are each taken one
       increment at a time from 2^32 - 2 to 1, then over the top with
       random increments, and then cleared in the cycle of an increment that
       would take them over it (one below the top for the counters that
       gain one a cycle, where a lost clear would also read zero). The
       expected values follow the specification's rule (32 bits that wrap, a
       clear that leaves zero) from the increments seen at the ports.
       PF_ROWS_DROPPED gets to the top through its port. The others would
       need up to 2^31 cycles, so the test loads the counter register from
       the testbench in an idle cycle, with the design's assertions off for
       three cycles around the load. A table marked bad answers TABLE_BAD
       after TABLE_INVALID and TABLE_ECC, TD_BAD_LO and TD_BAD_HI show the
       marks of both halves and ignore writes, and a valid, an invalid and a
       DISABLE commit each clear their own table's mark, while a mark that
       meets the commit's write stays. The lookup flags a table whose last
       row ends at 2^48. VERSION reads 0x00010300, ELOG_HEAD1 shows ROW_BAG
       in bit 22, ROWS_BAD and TABLE_BAD count in ERR_COUNT, and RAM 9
       counts in ECC_SINGLE and ECC_DOUBLE and is armed by ECC_INJECT.
       ECC_INJECT of RAMs 0 and 1 with a BIT whose low seven bits lie past
       the word (2,047, 2,046 double, 127, 120) is taken by the next commit
       or record and flips and counts nothing, while BIT 132 flips bit 4
     - E2, E5
   * - upd
     - the eight tests of `Update arithmetic bench`_
     - both units bit for bit, one operand per cycle, the latency
     - none yet, as the planned training path has no requirement items
   * - cache
     - the 21 tests of `Cache bench`_
     - see `Cache bench`_
     - E2, E3, E7, M1, C2, C3, C4, I3

Cache bench
~~~~~~~~~~~

The cache bench in ``dv/tests/cache`` drives ``nh_cache`` and ``nh_mshr``
through ``nh_cache_tb``, which wires the two together with flat ports: a
request lane per bank, the four ROB write lanes, both read ports, the
invalidate command, the error port and ECC injection. The Python side
(``cache_env.py``) drives and samples every interface once a cycle. Its memory
keeps a version of every sector, which a host write raises. An answer with
data must hold its sector at a version no older than the last invalidate that
had completed before the request, and an error answer must come from a sector
that was made to fail that way, or from a read that waited at least the
watchdog limit. The blocked mark of each read port and the port of every new
read are checked every cycle against the rule of the interface specification,
section Read ports and a blocked AR channel. Most tests end by waiting until
every request is answered and every MSHR is free, and a cycle watchdog of
200,000 cycles fails a test that hangs. Each test draws its stimulus from a
fixed seed of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 58 12

   * - Test
     - What it checks
     - Review
   * - test_reset_walk_and_first_access
     - Lookups wait for the reset walk (250 to 262 cycles), the R channels
       are ready during it, and it leaves no error event or double count.
     - R7
   * - test_reset_mid_traffic
     - Three resets with misses, merges and responses in flight. A request
       presented in the first cycle after reset waits for the walk and
       completes, and every MSHR is free at the end.
     -
   * - test_back_to_back_same_set_misses
     - Eight misses to one empty set back to back take eight ways, also with
       the requests of two sets interleaved over both banks.
     - R1
   * - test_same_set_spacing
     - Two lookups of one set 1 to 8 cycles apart see the older's allocation,
       and LRU updates 1 to 6 cycles apart chain, so a just-used way is not
       evicted.
     - R1
   * - test_same_sector_twice
     - One sector looked up twice in a row is read once, also for three
       sectors of one set with a slow memory.
     - R1
   * - test_hot_sector_64
     - One sector 64 times with its miss outstanding gives one read and 64
       correct answers, also with the ROB stalling.
     - R1
   * - test_all_ways_filling_bypass
     - A miss to a set whose eight ways are all filling bypasses: its own
       read, no merge into it, no line written, and no filling way given
       away.
     - R4
   * - test_lru_order
     - 160 hits and misses in one set follow a true-LRU model of eight ways.
     -
   * - test_invalidate_during_misses
     - An invalidate-range while misses are in flight: later requests get the
       host's new data. Then the message model's counterexample: an
       invalidate-all while all eight ways of a set are filling, after which
       new misses bypass and the old fills land in invalid lines.
     - R4
   * - test_invalidate_top_of_space
     - Nine byte ranges: ending inside the last sector of the 48-bit space,
       at 2^48 - 1 or at the start of the last sector, wrapping past the top
       into the first sectors, the whole space, a wrap from 0x1050 to
       0x1040, and an empty range. Exactly the sectors each range overlaps
       are read again.
     -
   * - test_dropped_then_lookup_and_late_on_reused_id
     - A dropped read times out for both of its waiters, the sector is read
       again, its MSHR index comes round with the generation advanced by one,
       and a response on the old ID is dropped and counted once.
     - R5, S4
   * - test_blocked_ar
     - With port 0's AR blocked, its reads time out whether presented or
       queued, the presented read stays presented, and its response after the
       release is one late response. Both ports work afterwards.
     - S1
   * - test_steer_from_blocked_port
     - With port 0 stuck, no new read goes to it from 32 cycles after the
       stall began, at most 64 are given to it before that, and only those and
       the reads already waiting may fail. After the release both ports take
       reads. With both ports stuck every read retires, and both work again
       afterwards.
     - S1
   * - test_error_responses
     - SLVERR and DECERR reach every waiter and the line is not kept. With 24
       waiters on one failing sector, at least 16 get the error and the rest
       get the error or read the sector again.
     -
   * - test_slow_read_among_fast
     - A read answered after 350 cycles at a 400-cycle limit, among 700 fast
       reads on reused MSHRs, is used and not retired.
     - R8
   * - test_failed_reads_keep_r_flowing
     - At a limit of 100 cycles and a 10-cycle memory, 1,600 misses of which
       60 are answered SLVERR or DECERR and 30 after 150 to 250 cycles, all
       in the first 400. Only those sectors fail, apart from good reads that
       the memory model itself offered too late, RREADY is never low for more
       than four cycles under a beat, and every late beat is counted.
     - R8
   * - test_watchdog_window
     - At a limit of 200 cycles, a response 192 cycles after its AR is used
       and one 203 cycles after is late, with a timeout and one late count.
     - R8
   * - test_answer_on_other_port
     - A response with the ID of a waiting read on the other read port, in
       the cycle of the read's own answer (OKAY on both, SLVERR on either)
       and 120 cycles before it, is one late count and is not used: the read
       takes the answer of its own port, once, and is not read again.
     -
   * - test_ecc_recovery
     - Double errors in a data, a tag and an LRU word give correct data and an
       event of their reason, and the data line is read again, with one
       ECC_DOUBLE count. A single data error is corrected and counted once
       without a read.
     -
   * - test_ecc_single_counted_once
     - One flipped bit in a cached data, tag or LRU word, hit 52 times back to
       back and spaced out, is corrected and counted once. The data line is
       read once more and then kept, the tag and LRU lines are not read
       again. Two lines of one bank with a flipped bit each, hit alternately,
       count once each.
     -
   * - test_ecc_double_counted_once
     - A double error in a cached data, tag or LRU word, hit 52 times back to
       back and spaced out, gives one event with the sector as INDEX and one
       ECC_DOUBLE count, and every answer is correct. A tag and an LRU word
       with a double error found first by the invalidate walk give one event
       each with INDEX the set's lowest sector.
     -
   * - test_three_bad_lines_in_a_bank
     - Double errors in three data lines of one bank, hit in turn ten times
       each. Every answer is correct, each line reports once to ten times
       (with seed 1: once, once and three times, the bound of two dropped
       lines per bank), and ECC_DOUBLE counts every event.
     -
   * - test_data_events_with_error_port_held
     - The error port is held back while two data double errors wait and
       eight lookups of another corrupted line arrive. New requests wait for
       room in the event FIFO, every answer is correct, and each line reports
       once (two lookups of the first, eight of the second), with one
       ECC_DOUBLE count each.
     -
   * - test_random_mixed
     - 2,400 random requests over about 200 sectors with SLVERR, DECERR,
       drops and 400-cycle delays at 1% each, host writes followed by
       invalidate-range and invalidate-all, ROB and AR stalls, at a 300-cycle
       limit. Every answer is checked and everything ends free.
     -
   * - test_throughput
     - All hits on both banks above 1.5 requests per cycle, and all misses at
       a 200-cycle latency above 1.0 read per cycle once the MSHRs have
       filled.
     -

``dv/known_issues.txt`` lists no test of the cache bench. The cases of the
review rows R1, R4, R5 and S1 and the counterexamples of the protocol models
(Cache and MSHR protocol models) are among the tests above.

Prefetch hints in the cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in ``test_hint.py`` of the cache bench. The bench offers a
hint to a bank only in a cycle in which that bank has no demand request
presented, and gives nh_mshr a fixed running command (queue 3, tag 0x5A17,
table 9). Which way a hint's decision saw is not visible at the ports, so
the bench keeps its own copy of every set from the allocations, fill writes
and error-fill tag updates between the two units, and judges each hint
outcome against the rule of the interface specification (Prefetch hints,
Rows) on every set state the decision may have seen. A fetched hint is
judged on the states since the set's last change before its own allocation,
because a bank allocates in decision order. The bench also checks every
cycle that each hint gets one one-hot outcome in order, that every fetched
hint has one allocation with the hint bit in an allowed way that was not
filling, that at least 64 MSHRs are free after a hint allocation (less the
demand allocations beside it), that the end notices match the hint MSHRs
that ended, and that every ROW record names the running command with BAG
zero and INDEX the byte address of a sector whose hint read failed. At the
end of a test every failed hint read must have had exactly one record. The
details of the model are in the bench's README.

.. list-table::
   :header-rows: 1
   :widths: 30 58 12

   * - Test
     - What it checks
     - Review
   * - test_hint_hit
     - A hint of a landed line is present, reads nothing and makes the line
       the newest, so the next miss of its full set evicts the second
       oldest.
     -
   * - test_hint_victim
     - A hint miss takes the lowest invalid allowed way, and in a full set
       the oldest allowed way, for masks 0xC0, 0xF0 and 0x0F.
     -
   * - test_hint_on_filling_line
     - A hint of a line whose demand read is out is present, and the sector
       is read once.
     -
   * - test_hint_miss_allocates
     - Hints of four missing sectors over both banks are fetched, each read
       once with one end notice and no ROB write, and demand lookups of the
       four then hit.
     -
   * - test_hint_drop_under_reserve
     - With 192 MSHRs held by delayed demand reads hints are dropped, with
       no read and no age change in a full set, and demand still takes the
       last 64. With 191 held one hint is fetched and the next dropped.
     -
   * - test_hint_drop_no_way
     - Hints with mask zero, with every way filling, and with mask 0x0F
       while ways 0 to 3 fill are dropped, and a hint with mask 0xF0 in the
       last set is fetched.
     -
   * - test_hint_merge_before_fill
     - Three demand lookups well before a hint's data lands merge into its
       read, get its data, and the sector is read once.
     -
   * - test_hint_merge_racing_fill
     - A demand lookup of a hint's sector at 14 offsets around the fill
       write gets the data, and the sector is read once. The sweep must
       include a lookup that joined the read and one that hit.
     -
   * - test_hint_invalidate_while_filling
     - An invalidate (range, then all) while a hint read is out: the read
       that lands afterwards leaves the line invalid, and the next lookups
       get the host's new data.
     -
   * - test_hint_error_fill
     - SLVERR and DECERR on a hint read with none, two or three demand
       waiters: one record each, the waiters get the error, and the line is
       not kept.
     -
   * - test_hint_watchdog_and_late
     - A lost hint read, with no waiter and with two, is retired with one
       ROW_TIMEOUT record, and its response after that is one late
       response.
     -
   * - test_hint_error_records_both_ports
     - Hint reads on both read ports fail together while nh_mshr's error
       port is held, and after its release each gives exactly one record
       with its reason and INDEX.
     -
   * - test_hint_tag_double_error
     - A hint that meets a tag word with a double error gives one
       CACHE_TAG_ECC event with the sector as INDEX, one count, and is
       fetched.
     -
   * - test_hint_lru_double_error
     - A hint that meets an LRU word with a double error gives one LRU_ECC
       event with the sector as INDEX and one count, and is present.
     -
   * - test_hint_and_demand_back_to_back
     - A demand lookup and a hint of one sector 1 to 4 cycles apart, in both
       orders. The hint is present after the demand and fetched before it,
       the demand gets the data and the sector is read once.
     -
   * - test_hint_random_mix
     - Ten rounds of 800 lookups over 300 sectors, 45% of them hints, with
       five masks, error responses and lost reads, ROB and AR stalls, a
       range invalidate and an invalidate-all. Every outcome, record, end
       notice and answer is checked.
     -
   * - test_hint_random_near_reserve
     - Hints among demand misses to a slow memory that hold the free MSHRs
       near and under the reserve. Hints must be both fetched and dropped,
       each as the model allows.
     -

The cover points of hints sit in the bench top, ``nh_cache_tb``, and are
counted with the other cover points (``dv/coverage/cover_points.txt``). They
follow the MSHRs from the traffic between the two units.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Hit when
     - Expected from
   * - cp_cache_hint_merge
     - a demand merge is accepted by an MSHR that a hint allocated
     - test_hint_merge_before_fill, test_hint_merge_racing_fill
   * - cp_cache_hint_present_filling
     - a hint is present while an allocation of its sector has not had its
       fill write
     - test_hint_on_filling_line
   * - cp_cache_hint_drop_reserve
     - a hint is dropped while nh_mshr counts at most 64 MSHRs free
     - test_hint_drop_under_reserve, test_hint_random_near_reserve
   * - cp_cache_hint_drop_no_way
     - a hint is dropped while nh_mshr counts at least 72 free, so the
       reserve was not the cause
     - test_hint_drop_no_way
   * - cp_cache_hint_record_alone
     - nh_mshr writes a record for a hint MSHR that no demand merged into
     - test_hint_error_fill, test_hint_watchdog_and_late
   * - cp_cache_hint_record_waiters
     - the same for a hint MSHR with demand waiters
     - test_hint_error_fill, test_hint_watchdog_and_late

These tests drive the two units alone. Hints sent by nh_agen and counted by
nh_pf are not part of this bench.

Update arithmetic bench
~~~~~~~~~~~~~~~~~~~~~~~

The scalar chain of the planned training path's update unit needs a square
root and a division, both correctly rounded. ``nh_upd_sqrt`` and
``nh_upd_div`` are built ahead of ``nh_upd`` and tested on their own in
``dv/tests/upd``. The bench top, ``tb_upd``, holds eight copies of the square
root, one divider and a driver with its own clock. For each run Python
writes the operands to a file, or names a walk over the codes (a first code,
a stride and a count), and then waits for the driver to finish. The driver
gives one operand per cycle to each unit in use, or leaves random cycles
idle, and writes every result to a file that Python reads in one piece.
Python does no work per cycle. With the 16.8 million roots of its two walks
and its build, the bench took 64 CPU-seconds under ``make test
BENCHES=upd`` before it held the whole unit, and 541 since, most of them in
the build.

The reference is softfloatpy, rounding to nearest even, with 0x7FC00000 for
every NaN result. The walks over every significand are checked by an exact
integer test instead, over the whole block in NumPy. A root r of x is right
when (r - h)^2 < x < (r + h)^2, where h is half the spacing of FP32 values
on each side of r. When r is a power of two, the spacing below it is half as
wide. A square root is never exactly halfway between two FP32 values, so
neither bound can be met. A sample of 20,000 results of each walk is also
compared with softfloatpy, which checks the integer test too.

Every run without idle cycles checks the rate and the latency: n operands
must go in over n cycles and come out over n consecutive cycles, the first
result 14 cycles (square root) or 16 cycles (division) after the first
operand. The driver's cycle watchdog ends a run in which a result is owed
and none arrives for 1,000 cycles, and the test then fails.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Test
     - Operands
     - Checked by
   * - sqrt_every_significand_odd_exponent
     - all 2^23 codes of biased exponent 127, the operands [1, 2), over the
       eight roots
     - integer test, softfloatpy sample, rate
   * - sqrt_every_significand_even_exponent
     - the same at biased exponent 128, [2, 4)
     - integer test, softfloatpy sample, rate
   * - sqrt_subnormal_sweep
     - every 61st subnormal code (137,512), then the 4,096 smallest and the
       4,096 largest
     - integer test, softfloatpy sample, rate
   * - sqrt_cases
     - 45 edge operands, five significands at every exponent with either
       sign, squares of 12-bit roots and their neighbours, 100,000 random
       operands of every class, 5,000 random subnormals and 1,000 NaNs of
       either sign, with idle cycles (123,605 in all)
     - softfloatpy
   * - div_edges
     - every pair of the edge operands, and each edge operand against 20
       random ones on either side, with idle cycles
     - softfloatpy
   * - div_random
     - 100,000 random pairs of every class
     - softfloatpy, rate
   * - div_hard_cases
     - 155,765 pairs: quotients within 2^-46 of a halfway point or of an
       FP32 value, normal and subnormal, a = round(b x q) and its
       neighbours, exact quotients, subnormal quotients and ties among them,
       quotients near 2^-126, 2^-149 and 2^-150, overflow and the largest
       finite value, long runs of ones, a / a, a / 1, a / -1 and powers of two
     - softfloatpy, rate
   * - reset_clears_pipeline
     - a reset with both pipelines full, then 1,000 random pairs
     - no valid result in the 40 cycles after reset, then softfloatpy

Each unit also carries its own assertions: the valid pipeline, no unknown
bit on a valid result, NaN exactly where IEEE 754 gives one and then only
0x7FC00000, the sign of every other result, a normal root for every finite
non-zero operand, and zeros and infinities of the divider by operand class.

The square root's exponent only shifts the radicand by its parity, so the
two walks take every path of the recurrence that a normal operand can. That
other exponents behave the same is an argument, not a test, and only the
random and edge operands try them. Subnormal operands are normalized first
and are swept with a stride, not every code. The division has no walk over
every significand. Its hard cases are those listed above.

The same bench top also holds a whole ``nh_upd``, whose ports Python drives
directly (``test_upd_unit.py``). The bench plays nh_red: it sends G(u) and
W(u) of each entry as final beats, with junk in the lanes past D, and
compares every beat that comes out with the update step computed in
softfloatpy (square, add, sqrt, div and mul_add on Float32, the mean from
the model's ``mean_scale``, and S over the full 512-leaf tree). Inputs are
driven after a rising edge and every handshake is sampled at the falling
edge, because the clock runs inside ``tb_upd`` and a rising edge is seen
only after the registers have moved. A test fails when an input beat is not
taken for 20,000 cycles or an expected beat has not come out after 50,000.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and check
   * - unit_every_dim
     - three entries at every D from 4 to 512 in steps of 4, in a random
       job slot with random LR and EPS: mild values, then 2% and 30% of
       zeros, infinities, NaNs, subnormals, huge and tiny values
   * - unit_worked_examples
     - the eight rows of the specification's examples (Update step), each
       checked against the bits given there as well as against the model
   * - unit_forward_between_entries
     - twelve entries of D = 72 with forward beats of two other slots and
       their end-of-job beats before, between and inside entries, input
       gaps and output stalls. The output must keep input order, with an
       entry's row in the place of its W(u)
   * - unit_poisoned_bags
     - poisoned G, poisoned W, a no-row W (ABORTED) and both poisoned. No
       row is written, and the first cause is G's before W's
   * - unit_buffer_errors
     - four single errors in G and W words (one in the last bit of the
       word) corrected and counted, then a double error in a G word and one
       in a W word: counted, one ACC_ECC record with BAG, ROW_BAG and the
       job's queue, tag and table, and the row not written
   * - unit_buffer_bit_past_word
     - single and double injections with a BIT past the 1,152-bit word, in
       G and W words. Nothing is flipped, counted or recorded, and the rows
       match the model
   * - unit_buffer_errors_in_one_entry
     - double errors in two G words of one entry give two records, and
       double errors in the G and W words of one chunk give G's record
       only. All four words are counted
   * - unit_chain_rate
     - 64 back-to-back entries of D = 4. The first 16 must enter the scalar
       chain exactly two cycles apart. They did, and all 64 entered it within
       375 cycles (``make test BENCHES=upd``), because at most 16 entries
       are held at once
   * - unit_random_stalls
     - D = 4, 36, 256 and 512 with forward beats, 30% input gaps, output
       ready half the time and the record output ready 30% of the time

nh_csr bench
~~~~~~~~~~~~

An UPDATE can only run end to end once every unit of the training path is
built, so ``dv/tests/csr`` runs nh_csr alone. Python plays the control
memory, which takes every read at once and answers in order after a random
or fixed latency, with SLVERR on chosen beats, and takes the tokens with
random stalls. Open bags interleave their tokens, so the test compares each
bag's tokens on their own with those the job's lists give, and requires the
bags to close in order: G(u) then W(u) for each entry u, W(u) as one token of
row r with ROW_BAG set. A forward job runs between UPDATEs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - test_update_tokens
     - four UPDATEs of 60 entries (int32 and int64, sum and weighted sum,
       empty and long gradient bags), each followed by a forward job, and
       the outcome counting entries
   * - test_update_rows_checks
     - ROWS_BAD for a repeated, a falling, a negative and a too large row
       and an int64 row past 2^32, the lower of an offsets and a row failure,
       the offsets at the same position, a failure at offset U, and failures
       in a later beat of a list of 1,000 rows. No contribution is read, and
       the record holds the reason and position
   * - test_update_abort
     - aborts after 0 to 40 entries have closed: entries 0 to j-1 as in a
       full run, j to k-1 with W(u) poisoned with no row and the cause,
       k - j <= 9, and the outcome counting k entries
   * - test_update_read_error
     - a failed contribution read, which ends the job on an entry boundary
       in the same way
   * - test_update_row_read_error
     - a failed read of the row list in the second pass: k is at most the
       recorded position
   * - test_update_one_contribution_rate
     - 4,096 entries of one contribution over 256 gradient rows with
       control reads answered after 200 cycles, every token checked, and
       the cycles per entry logged
   * - test_skip_check_after_rejected_update
     - an UPDATE rejected with ROWS_BAD at 2, and one rejected with
       OFFSET_ORDER at 4, each followed in its slot by an UPDATE with U = 0
       or a forward job with B = 0. The second job completes OK with no
       tokens and no record
   * - test_ecc_inject_bit
     - injections into the read buffer's 288-bit word, each followed by a
       forward job. A BIT whose low nine bits address the word is corrected
       and counted once, and one whose low bits lie past it (288, 300,
       1,000, 2,046 double, 2,047) flips and counts nothing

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
     - test_fp32_sum_all_queues, test_random,
       test_dimensions_and_index_widths, test_empty_bags_and_zero_bag_jobs,
       test_largest_batch, test_last_row_at_top,
       test_descriptor_commit_in_flight, model test_offsets.py
   * - X2
     - optional FP32 weights
     - test_pool_modes_and_formats, test_random, test_out_of_range, red
       modes_and_dims
   * - X3
     - pooling mode, output format, destination
     - test_pool_modes_and_formats, test_random, test_fp32_sum_all_queues,
       test_fp8_pool_modes_and_formats, fin formats_and_pools
   * - X4
     - FP32, FP16, BF16, INT8 and INT4 rows
     - test_pool_modes_and_formats, test_random, test_perf_lane_occupancy,
       fp widen_every_value. The FP8 rows of the interface specification
       have no item of their own and are tested in ``test_fp8.py``, test_random
       seeds 4 and 5 and fp widen_fp8_every_code.
   * - X5
     - dimension 4 to 512, up to 2^32 rows
     - test_dimensions_and_index_widths, test_back_to_back_tables,
       test_random, test_last_row_at_top (2^32 rows), test_fp8_table_commit
   * - X6
     - dequantization with one rounding
     - fp dequant_edges, dequant_random and dequant_carry_chains, model
       test_int8_single_rounding, test_pool_modes_and_formats
   * - X7
     - FP32 accumulation in CSR order, round to nearest even
     - red modes_and_dims and slot_patterns, fp fma_random and
       fma_carry_chains, every top test with random read latency
   * - X8
     - mean from the bit-exact reciprocal, empty bag gives zeros
     - fp recip_every_count and mean_every_count, fin mean_cases,
       test_mean_long_bag, test_mean_power_of_two, test_out_of_range
   * - X9
     - max as maximumNumber
     - fp max_cases and fma_max_mode, model test_max_with_nan_rows,
       test_pool_modes_and_formats, test_fp8_special_values
   * - E1
     - one record and one count per error, one completion per job
     - every top test (log, counters and records are compared at each
       check), test_error_log_overflow, test_error_log_keeps_first_records,
       test_output_writes_fail_in_several_bags
   * - E2
     - single-bit errors corrected and counted in every RAM
     - test_ecc_matrix, test_delta_base_single_error, common secded and ecc
       inject, red ecc_injection, cache test_ecc_single_counted_once
   * - E3
     - a cache tag or data double error drops the line and reads the sector
       again, output unchanged
     - test_double_error_round_trip, test_ecc_matrix,
       test_tag_error_found_by_invalidate, cache test_ecc_recovery
   * - E4
     - gather buffer or accumulator double error poisons that bag only
     - test_ecc_matrix, test_acc_ecc_after_row_error,
       test_acc_ecc_last_write, red ecc_injection
   * - E5
     - descriptor double error rejects the table's jobs until rewritten
     - test_descriptor_double_error_until_rewrite, test_ecc_matrix, regs
       ecc_counts and lookup_meets_commit
   * - E6
     - row read error poisons the bag, control read error rejects the job
     - test_row_read_errors, test_random, test_control_read_errors,
       test_offsets_second_pass, test_offsets_read_error_with_bad_offsets,
       test_control_late_response, test_short_bags_read_errors,
       test_short_bags_read_timeout, test_short_bags_buffer_double_error.
   * - E7
     - per-port watchdog, late responses dropped by generation
     - test_dropped_and_late_response, test_port_blocks_ar,
       test_generation_wrap, test_random, test_control_read_errors, cache
       test_watchdog_window and test_dropped_then_lookup_and_late_on_reused_id,
       test_control_late_response, test_output_write_timeout,
       test_completion_write_errors, test_default_watchdog (the reset
       limit), test_answer_on_wrong_port and
       test_short_bags_read_timeout
   * - E8
     - out-of-range index poisons or is skipped, per job
     - test_out_of_range, test_random, test_last_row_at_top, red
       slot_patterns
   * - E9
     - malformed CSR rejected with its position, next job runs
     - test_malformed_offsets, test_dispatch_rejections,
       test_offsets_second_pass, test_offsets_read_error_with_bad_offsets,
       model test_offsets_failure_after_malformed_offsets_in_an_earlier_read
   * - M1
     - invalidate commands ordered with the jobs of their queue
     - test_invalidate, test_invalidate_top_of_memory, cache
       test_invalidate_during_misses and test_invalidate_top_of_space
   * - M2
     - pause, abort and reset of one queue leave the others alone
     - test_abort, test_pause_with_jobs_waiting, test_queue_reset,
       test_doorbell_after_queue_reset, test_short_bags_abort_and_reset
   * - T1
     - INT8 lanes busy at least 85%
     - test_perf_lane_occupancy, test_perf_lane_occupancy_fp8 (the same
       target for FP8 E4M3 rows)
   * - T2
     - FP32 misses at least 55% of read bandwidth
     - test_perf_read_bandwidth
   * - T3
     - mean bit-exact, within 1 ulp, exact for powers of two
     - model test_mean.py, fp mean_every_count, fin mean_cases,
       test_mean_long_bag, test_mean_power_of_two
   * - T4
     - a cache double error adds at most one round trip
     - test_double_error_round_trip (see `Performance`_)
   * - I1
     - one output per bag, in job order
     - every top test (scoreboard)
   * - I2
     - outputs independent of memory timing
     - every top test with random latency and reordering, against a model
       without timing
   * - I3
     - every ROB slot, MSHR and ID free after abort or timeout
     - test_resources_after_abort, and the resource probes at the end of
       test_abort, test_queue_reset, test_random, the timeout and late
       response tests and the short-bag tests of faults, abort and reset
       (see `Benches`_), test_default_watchdog and
       test_index_beat_double_error (after the time-outs and after the early
       end). test_generation_wrap (MSHR indices used again), cache bench
       (every MSHR free at the end of a test).
   * - C1
     - row across a 4 KiB boundary
     - test_row_across_4k, test_fp8_rows_across_sectors_and_4k
   * - C2
     - one hot index 64 times with its miss outstanding
     - test_hot_index, cache test_hot_sector_64
   * - C3
     - late response after a timeout, on a reused ID
     - test_dropped_and_late_response, test_generation_wrap, cache
       test_dropped_then_lookup_and_late_on_reused_id
   * - C4
     - invalidate with misses to the table in flight
     - test_invalidate, cache test_invalidate_during_misses
   * - C5
     - bag of 65,535 indices under mean
     - test_mean_long_bag
   * - Z1
     - global reset alone, in mid-traffic, access in the first cycle after
     - test_reset_mid_traffic, cache test_reset_mid_traffic
   * - Z2
     - queue reset alone, in mid-traffic, access in the first cycle after
     - test_queue_reset, test_doorbell_after_queue_reset (a doorbell in the
       cycle a poll of QSTATUS shows the reset has ended)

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
     - test_row_read_errors, test_random
   * - cp_rd_age_4096
     - a read outstanding for 4,096 cycles
     - test_default_watchdog (planned)
   * - cp_rd_generation_advanced
     - an index presented under a generation other than its last
     - test_dropped_and_late_response, test_port_blocks_ar,
       test_generation_wrap
   * - cp_rd_late_response
     - a late response
     - test_dropped_and_late_response, test_generation_wrap
   * - cp_rd_late_on_reissued_index
     - a late response while its index is outstanding under the new
       generation
     - test_generation_wrap, test_dropped_and_late_response (both depend on
       timing)
   * - cp_rd_index_reused_after_late
     - an index that took a late response is answered normally
     - test_generation_wrap, test_dropped_and_late_response if its last job
       misses
   * - cp_rd0_ar_blocked_1000
     - ARVALID high and ARREADY low on port 0 for 1,000 cycles
     - test_port_blocks_ar
   * - cp_rd_sectors_across_4k
     - the last sector of a 4 KiB page and the first of the next taken within
       16 cycles
     - test_row_across_4k
   * - cp_ctrl_reads_outstanding_16
     - all 16 control read slots outstanding
     - test_control_reads_outstanding, and by timing test_generation_wrap
       and the throughput tests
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
     - test_control_late_response
   * - cp_ctrl_write_error
     - a completion write answered with SLVERR or DECERR
     - test_completion_write_errors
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
     - test_output_write_slverr, test_output_write_decerr
   * - cp_out_late_write_response
     - a late output write response
     - test_output_write_timeout
   * - cp_out_w_stall_64
     - WVALID high and WREADY low for 64 cycles
     - test_long_backpressure, test_long_stalls_and_all_interrupts
   * - cp_axis_stall_64, cp_axis_stall_1000
     - TVALID high and TREADY low for 64, for 1,000 cycles
     - test_long_backpressure, test_long_stalls_and_all_interrupts
   * - cp_axis_back_to_back
     - a packet starts in the cycle after the last one ended
     - test_perf_lane_occupancy
   * - cp_axis_poisoned
     - a poisoned packet
     - test_row_read_errors, test_out_of_range, test_random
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
     - test_interrupts, test_long_stalls_and_all_interrupts
   * - cp_irq_cleared
     - an interrupt falls
     - test_completion_irq, test_queue_reset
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
   * - cp_fp8_e4m3_zero, cp_fp8_e5m2_zero
     - a checked job pooled an FP8 +0 or -0 element
     - test_fp8_special_values, test_fp8_pool_modes_and_formats
   * - cp_fp8_e4m3_subnormal, cp_fp8_e5m2_subnormal
     - the same for a subnormal element
     - test_fp8_special_values, test_fp8_pool_modes_and_formats
   * - cp_fp8_e4m3_normal, cp_fp8_e5m2_normal
     - the same for a normal element below the largest
     - every FP8 test
   * - cp_fp8_e4m3_largest, cp_fp8_e5m2_largest
     - the same for +-448 (E4M3) or +-57,344 (E5M2)
     - test_fp8_special_values, test_fp8_pool_modes_and_formats
   * - cp_fp8_e4m3_nan, cp_fp8_e5m2_nan
     - the same for a NaN element
     - test_fp8_special_values, test_random seeds 4 and 5
   * - cp_fp8_e5m2_infinity
     - the same for an E5M2 infinity
     - test_fp8_special_values, test_random seeds 4 and 5

Which elements a job read is known to the model, not to the ports, so the
eleven FP8 points are the bench's own and sit in ``nh_tb_top`` rather than in
``nh_tb_cover.sv``. After each check the scoreboard takes every job whose
outputs and record matched the model (a job that ended early is left out),
reads the codes of the rows its unpoisoned bags pooled and sets one bit of the
bench input ``fp8_checked`` per class it found, for one clock edge. Each bit
is a labelled ``cover property``, so ``make coverage`` counts and checks these
points as it does the others. A hit is one check that found the class, not
one element.

   * - cp_delta_code8_idx32, cp_delta_code8_idx64, cp_delta_code16_idx32,
       cp_delta_code16_idx64, cp_delta_code32_idx32, cp_delta_code32_idx64
     - a delta job of that code width and index width ran to its end (OK or
       ERROR) and matched the model
     - test_delta_code_widths
   * - cp_delta_row_skipped
     - a delta job that matched the model skipped a decoded row
     - test_delta_out_of_range, test_delta_code_widths
   * - cp_delta_row_poisoned
     - a bag of a delta job that matched the model was poisoned by a decoded
       row past LAST_ROW
     - test_delta_out_of_range, test_delta_code_widths
   * - cp_delta_wrap
     - a bag of a delta job that matched the model had a running sum that
       left 0 to 2^32 - 1 before it was taken modulo 2^32
     - test_delta_full_table
   * - cp_delta_base_slverr, cp_delta_base_decerr, cp_delta_base_timeout
     - a job ended early on a base read answered SLVERR or DECERR or retired,
       within the bounds of the specification
     - test_delta_base_read_errors
   * - cp_delta_base_double
     - a job ended early on a base word with a double error, within the
       bounds of the specification
     - test_delta_base_double_error

The delta points need the descriptor, the codes and the bases, which the
ports show only as control read data, so they are not seen on the ports. They
sit in ``nh_tb_delta_cover``, which ``nh_tb_top`` instantiates, on a bench
input that the bench raises for one cycle after a check in which the job's
outputs, completion record and error records matched the model
(``nhtb/cover.py``). The code width, skip, poison and wrap points are taken
from the job's descriptor and arrays, and each base fault point from the test
that placed the fault, once the job has ended early within the bounds. A
point is therefore hit only by a job that passed its check.

What an UPDATE does inside the engine is not seen on the ports either, so the
training path's points sit in ``dv/tests/top/nh_tb_update_cover.sv``, a
module bound into ``nh_top`` that takes unit signals by hierarchical
reference. A netlist has no units, so netlist builds leave it out. An
entry's kind is taken from the rows nh_red pooled into G(u), so an entry
whose contributions were all skipped counts as empty.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Hit when
     - Expected from
   * - cp_upd_entry_empty, cp_upd_entry_one, cp_upd_entry_many
     - nh_upd opens an unpoisoned entry whose G(u) pooled no row, one row
       or more than one
     - test_update_zero_and_one_entry, test_update_d4_shared_sectors
   * - cp_upd_row_bag_copy
     - nh_red stores the row of a W(u) without arithmetic
     - test_update_d4_shared_sectors
   * - cp_upd_row_not_written
     - nh_out drops a training row beat that is not to be written
     - test_update_contributions_out_of_range
   * - cp_upd_wait_drain
     - an UPDATE heads its queue while jobs of that queue are in flight
     - test_update_forward_jobs_same_queue
   * - cp_upd_wait_other_update
     - an UPDATE heads its queue while another queue's UPDATE is in flight
     - test_update_two_queues_one_table
   * - cp_upd_wait_record
     - a queue's next entry waits for its UPDATE's completion record
     - test_update_d4_shared_sectors
   * - cp_upd_walk_start, cp_upd_walk_end
     - the start or end walk of an UPDATE has finished
     - test_update_d4_shared_sectors
   * - cp_upd_table_bad
     - the queue manager marks a trained table bad
     - test_update_failed_write_marks_table_bad
   * - cp_upd_rows_bad
     - the first pass of an UPDATE fails a row number with ROWS_BAD
     - test_update_malformed_rows
   * - cp_upd_early_end_row_bag
     - the window issues a W(u) poisoned by its job's early end
     - test_update_abort
   * - cp_upd_buf_single, cp_upd_buf_double
     - the check pass of nh_upd counts a single or a double error in the
       update buffer
     - test_update_buffer_ecc

Every one of these points was hit in ``make test BENCHES=top
COCOTB_TEST_FILTER=test_update`` at ``SEED`` 1. With the upd, fin, red and
regs benches of ``make test`` merged in by ``dv/coverage/coverage.sh``, the
lines that the training path added or changed under ``rtl/`` (the files of
nh_upd, nh_qmgr_upd and nh_qmgr_err and the changed lines of the other units)
were hit on 798 of 803 lines and 1,089 of 1,101 branch records (counted as in
Coverage, section Figures). Package functions such as ``inv_from_range`` have
no figure. These were not reached:

* nh_csr_check lines 214, 215 and 241 to 244 hold an UPDATE's first offsets
  failure until the ROWS check has passed its position. An UPDATE whose
  malformed offset comes back before the ROWS beat of the same position,
  for example with the ROWS read answered late, would reach them.
* nh_qmgr_err lines 67 and 74 (the arms where the error register keeps its
  event because nh_regs has not taken it) need an event of the queue manager
  while the error log's input is busy with another source. Lines 77 and 78
  (a completion write error) are reached by test_completion_write_errors,
  which the UPDATE run does not include.
* nh_qmgr_upd lines 104, 114, 125 and 136 are the waits of a walk for the
  cache's invalidate port, of the UPDATE's send for the dispatch port and of
  its done for a cycle without another job's done. An invalidate command or
  a forward dispatch or completion of another queue in the same cycle would
  reach them. Line 140, the default state, is reached by no legal state.
* nh_upd line 506 saturates the single-error count of one check read at
  three. ECC_INJECT flips one bit per arming, so only a bench that corrupts
  several buffer words at once would reach it.

The module was compiled against the port list of ``nh_top`` with Verilator
(``--assert --coverage-user``) and slang, and run on a stub with scripted
traffic in which every point was hit with the expected counts. The top bench
now builds and runs on the design, and ``make coverage`` counts the points
there (Coverage, section Cover points). That target runs outside CI and needs
lcov, and the counts of its last full run are given in Coverage, section
Results. The six points that run left unreached (the control read, completion
write and output write points above) are reached by the tests of
``test_responses.py``.

ECC matrix
----------

``test_ecc_matrix`` arms ECC_INJECT with an even bit below 16 (a data bit in
every RAM), runs the traffic that writes and then reads the RAM, and checks
the outputs, the records and ECC_SINGLE and ECC_DOUBLE of every RAM. A single
error must leave everything as the model gives it and count exactly once in
ECC_SINGLE of its RAM, or at least once for the descriptor and buffer RAMs,
whose word can be read more than once before it is rewritten. Every RAM not
injected must count nothing.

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
     - a TABLE_INVALID record must read with ECC set, and it must be the only
       record with ECC set
   * - 2 offset, index and weight buffer
     - corrected, counted
     - CSR_ECC, job REJECTED, with nothing output in the first offsets pass
       and as an early end after it
     - the job's first offsets word takes the flip, so it must be REJECTED
       with CSR_ECC in the first pass, INDEX 0 and nothing output
   * - 3 cache tag
     - corrected, counted
     - CACHE_TAG_ECC, line invalidated, sector read again, outputs unchanged
     - a fill, then two lookups of the line. Exactly one record (reason only,
       job fields zero, INDEX a sector of the row) and one count are
       required, and outputs must equal the model.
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
     - ACC_ECC, that bag poisoned, one record with INDEX zero, the job runs
       on
     - bag 0 poisoned with ACC_ECC and INDEX zero in the record and the
       completion, exactly one count in ECC_DOUBLE
   * - 8 row metadata
     - corrected, counted
     - META_ECC, the row left out of its bag, the bag poisoned, one record
       with INDEX zero, the job runs on
     - the job's first row takes the flip: bag 0 poisoned with META_ECC,
       exactly one count in ECC_DOUBLE

The RAM numbers are those of ECC_INJECT. A corrected error writes no record.
The ECC_DOUBLE count of each RAM is given in the interface specification,
section Corrected errors, and every double error of the test must count
exactly once in its RAM. Each cache case first invalidates row 5 and fills
its line with the error armed, so the armed write is that fill.

The tests of ``test_ecc_inject_bit.py`` arm each RAM with BIT 2047, and with
BIT 2046 and DOUBLE, and then run the same kind of traffic (an UPDATE for
RAM 9). Only the low bits of BIT that address the stored word are used, and
the specification does not give every RAM's word width. For any width below
2,048 that is not a power of two or one less, those low bits of 2047 and
2046 lie past the word, so nothing may flip. No ECC_SINGLE or ECC_DOUBLE may
count, ARM must clear, and outputs and records must match the model. RAMs 0
and 1 have a test each, because an assertion that stops the simulator must
not hide the other RAMs.

Seeds and the watchdog
----------------------

``SEED`` (default 1) is passed to Verilator as ``+verilator+seed`` with
``+verilator+rand+reset+2``, and the design is built with
``--x-assign unique --x-initial unique``, so every register and memory that
reset does not set starts random. ``SEED`` also sets ``COCOTB_RANDOM_SEED``.
The fp, red and fin benches draw their stimulus from that seed plus a fixed
offset per test, and the common bench from ``$urandom`` under the Verilator
seed, so a new seed gives new stimulus. The cache and top benches draw each
test's stimulus from a fixed seed of its own (test_random takes seeds 1 to
5), so their stimulus is the same in every run and ``SEED`` changes only
the initial state. The model tests use fixed seeds. A failure is repeated
with the same ``SEED`` and ``COCOTB_TEST_FILTER``.

A hung test fails, never passes:

* top: the bench counts clock edges and fails a test past its own limit
  (20,000 to 4,000,000 cycles). A register access fails after 2,000 cycles, a
  wait for completion records after its limit (100,000 cycles unless the test
  sets one), and STATUS.CACHE_READY must rise within 2,000 cycles of reset.
  Each test also has a simulated-time limit, and a protocol violation fails
  the test as soon as the wrapper counts it.
* cache: the bench fails a test past 200,000 cycles, and each wait for
  answers, an invalidate or an injection has its own limit.
* red and fin: a wait for outputs gives up after 200,000 cycles and the
  comparison then fails on the missing outputs.
* common: tests not done after 200,000 cycles fail, and the simulator run has
  a 300-second limit.
* every bench: the test runner kills a bench after its wall-clock limit (600
  seconds, 900 for the cache bench and 1,800 for the top bench) and fails it,
  as it fails a bench that leaves no results file.

Prefetch unit proofs
--------------------

nh_pf is proved on its own in ``formal/pf`` (Formal proofs, section Prefetch
unit). The harness hands off commands and drops in any cycle, answers list
reads in any order with one last beat each, and plays nh_agen, the banks and
nh_mshr so that reports, outcomes and hint ends only follow rows taken and
sectors sent. It checks that every command handed off leaves its pending
slot once (by a drop or by starting, oldest first), that a running command
finishes only with its rows reported, nothing in nh_agen, no hint sector
outstanding and no list read open, that the unit's sector count equals the
harness's and never goes below zero, that rows are accounted exactly (looked
up + skipped + dropped = COUNT for each command, and PF_ROWS_DROPPED gets
exactly the rows the drops left), and that every open list read belongs to
the running command, so no beat can land in another command's buffer. Rows
are checked for order, position and value against the list in memory.

The same properties run as SVA in the pf bench, which ``make test`` runs on
Verilator with coverage, so the cover points below are counted by
``make coverage``. A drop by ABORT and one by RESET arrive at nh_pf as the
same pulse of ``i_drop_queue``, so the bench marks each pulse as one or the
other at random and the two points count pulses that met a held command.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - cp_pf_drop_abort
     - a queue drop marked as ABORT meets a pending command or the live
       running command of its queue
   * - cp_pf_drop_reset
     - the same for a queue drop marked as RESET
   * - cp_pf_drop_newer
     - a hand-off meets a pending command of its queue
   * - cp_pf_drop_ways
     - a CACHE_WAYS write meets a pending command or the live running command
       of its queue
   * - cp_pf_drop_commit
     - a descriptor commit meets the live running command's table
   * - cp_pf_drop_stale
     - a command is handed off with its dropped flag set
   * - cp_pf_drop_list_slverr
     - the first failed list read of the live running command ends, failed by
       SLVERR
   * - cp_pf_drop_list_decerr
     - the same, failed by DECERR
   * - cp_pf_drop_list_timeout
     - the same, retired by the watchdog
   * - cp_pf_record_csr_read
     - a CSR_READ record is taken
   * - cp_pf_record_csr_timeout
     - a CSR_TIMEOUT record is taken
   * - cp_pf_replaced_running
     - a hand-off meets the live running command of its queue after it has
       sent a row

Other checks
------------

Formal proofs in ``formal/`` (SymbiYosys), the Murphi models of the cache
protocol in ``model/`` and the mutation test in ``dv/mutants`` are described
in Formal proofs, Cache and MSHR protocol models and Mutation test.

Not verified yet
----------------

* The 32-bit counters are taken across their wrap only in the regs bench,
  at the ports of ``nh_regs``. All but PF_ROWS_DROPPED get there by a load
  of the counter register from the testbench, because 2^32 events through
  the ports would take up to 2^31 cycles, so the increments below the
  loaded value are not shown. Only one reason of ERR_COUNT besides the late
  response, one RAM of ECC_SINGLE and ECC_DOUBLE (a RAM outside
  ``nh_regs``), one queue of CACHE_HIT and CACHE_MISS and one prefetch
  counter are taken over the top in a run. The counts of 2^16 are taken
  across their wrap on one queue only (test_ring_counts_wrap).
* test_commit_meets_descriptor_double_error steps the commit one cycle at a
  time across the job's descriptor lookup, and it passed on an earlier design
  in which a TABLE_ECC clear of the old word, decoded in the cycle after the
  commit's RAM write, still cleared the new valid bit (a fault found by
  reading the RTL and since fixed). The steps do not reach that cycle, so the
  fault has no test at the ports.
* At the default limit of 4,096 cycles only reads that AR accepted are timed
  (test_default_watchdog). A read that waits behind a stalled AR is retired
  4,097 cycles after its MSHR allocation, which the ports do not show, and
  this is checked only at a limit of 500 cycles (test_port_blocks_ar).
* The resource probes are read only once the ports are idle. A slot or MSHR
  that is held too long but released before then is not seen.
* The weighted round-robin order between queues is checked only in the common
  bench (``tb_wrr_arb``). At the top the order between queues is free.
* The nh_pf proof does not close by k-induction yet. Its properties hold to
  the bounded depths given in Formal proofs, section Prefetch unit, and in
  the pf bench, and that a running command finishes under fair inputs has no
  proof.
* The mutant rows of nh_pf's pending drops and hand-off order (M45, M46)
  name the pf bench only, because a row names one bench. The top tests of
  pending commands kill both (Mutation test, section Results), but ``make
  mutants`` does not run them against these rows. The top tests of P5 check
  the bound on reads of a dropped command with an allowance of 8 cycles from
  MSHR to AR of their own, beside the 8 cycles the specification gives to
  lookups already in a bank, and no test drops a command that was
  dispatched between a register write and its response. The tests of pending
  commands ring one command at a time and wait for its completion record,
  so two hand-offs a few cycles apart, or a hand-off in the cycle in which
  the unit starts or finishes a command, are not aimed at.
* The row list of an UPDATE is checked in the first pass only. The second
  pass takes each row number as it reads it again, the low word of an int64
  one, so a list that memory changed between the passes gives the changed
  row to nh_agen unchecked, and a row past LAST_ROW would then be read and
  written outside the table. The specification gives no rule for that case,
  and no test makes it.
* The formal proof of the nh_csr window is bounded at 10 cycles from reset,
  and the line, replay and ID checks of nh_mshr at 9, at small sizes. Neither
  depth reaches every state (for example a ring that wraps or an MSHR used
  twice). The control master, ring fetch and dispatch of nh_qmgr (with abort
  and queue reset), the two offset passes and the job ends of nh_csr, and the
  watchdog bound and link check of nh_mshr are proved for all time. The job
  ends are proved with the window's rules for ends, closes and the end of job
  as assumptions, and the bounds j <= F < k and k - j <= 16 of an early end
  and nh_csr_stream have no proof. That a job is never lost is proved only
  for its last link: nh_qmgr_cpl has a job's completion record taken within
  19 cycles of its push when the job's done comes within 4 cycles, AW and W
  are each taken within 3 cycles and no command record is offered. That
  nh_csr and nh_out bring every dispatched job to its done is shown by no
  proof (Formal proofs, sections Results and Not covered).
* The log order of a group's records is not checked where the run leaves
  the group open: a bag that an early end may have cut, a job with more than
  one acceptable result, or a tag used by two jobs of a queue between two
  checks (see `Method`_). test_error_log_keeps_first_records checks every
  group it makes. Rejections at dispatch are checked in ring order per
  queue, not in dispatch order across queues, which the ports do not show.
* The bound on cache data words with errors in three lines of one bank is
  checked only in the cache bench (test_three_bad_lines_in_a_bank). That
  uncorrectable tag and LRU words count once rests on the forwarding of the
  last four decisions over a RAM read, which simulation shows and no proof
  does. A refill of a sector that lands with a new bad word while its scrub
  slot is still held would not be counted, which the memory round trip
  should rule out but nothing shows.
* The delta cover points are raised by the bench once a job has passed its
  check, not seen at the ports, so they show that a checked job had the
  property and not what the engine did inside. The base double error lands
  in a base beat only because the bench holds that read until every other
  read of the job has landed. A base read that the engine makes in one
  burst with offsets, codes or weights would put the error elsewhere, and
  the test would then fail on the record's INDEX.
* Which way a line is in is not visible at the ports. The partition tests
  infer it from the probe queue's reads, so a victim rule that happens to
  leave the same lines in the cache would pass. A clear of CACHE_HIT or
  CACHE_MISS in the cycle of an increment, and their wrap, are checked in
  the regs bench only (see the 32-bit counters above). The lookup counts are checked only by the
  partition tests and test_random, whose jobs never end early, because the
  rows issued by a job ended early are not known.
* ``nh_upd_sqrt``, ``nh_upd_div`` and ``nh_upd`` are tested only in their
  own bench and in the top UPDATE tests, on Verilator. They have no proof
  and no run on the event-driven simulator, and only ``nh_upd`` has mutant
  rows (M53 to M56, killed by the upd bench). The
  divider is tested on about 260,000 chosen and random pairs and the square
  root on every significand at two exponents only (see `Update arithmetic
  bench`_).
* ``nh_upd`` holds a forward or end-of-job beat at its input while any
  closed entry's training row has not left, so forward jobs that share
  nh_red's output with an UPDATE lose about the update latency at each
  entry boundary. No test measures forward throughput beside an UPDATE.
* When the G and W words of one chunk of the update buffer are both
  uncorrectable, ``nh_upd`` counts both but writes only the G word's
  record (unit_buffer_errors_in_one_entry shows it).
* No top test of UPDATE injects a row read timeout or an uncorrectable
  accumulator word, or an update buffer error past the first beat written, or ends an UPDATE
  early by a failed control read (only by ABORT and a queue reset). The
  model takes row read faults, failed writes and the update buffer's words
  by entry, and the bounds of an early end are checked by the scoreboard.
* The UPDATE tests run at ``SEED`` 1 in CI. test_update_random was also run at
  ``SEED`` 2 to 10: it passed at 2, 3, 4 and 7 once the burst address above
  was mended, and at 5, 6, 8, 9 and 10 it fails within the first 3 ns, before reset has
  taken hold, on nh_rob's check of a released slot (5 and 6), on nh_upd's
  a_buffer_bounded (10, at time 0) and on the bench's check of outputs in
  reset (8 and 9). test_every_unit_short fails the same way at ``SEED`` 5, so
  this is not particular to UPDATE, and it was not looked into further.

* The early end of an UPDATE is checked by the bench's bounds
  (``nhtb/update_faults.py``), not by the model, which has none. The row
  metadata word of W(u) gets no injected error in an UPDATE, and the
  errors land in entry 0 only. The first-pass buffer error may land in the offsets or in the
  ROWS word, which the ports do not tell apart. A forward job's lookup
  that comes after W(u)'s bypass read was never seen to share it, so that
  direction of a merge is not exercised.
* A forward job that reads trained rows while an UPDATE writes them is
  checked only on rows of one sector, so a row read as a mix of old and new
  sectors is not aimed at.
* A double error in a bag's last write to an accumulator chunk is not read,
  and so neither counted nor logged, when the bag is already poisoned at its
  close. This is the specified rule, and no test injects such an error into
  a poisoned bag.
