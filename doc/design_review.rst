Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it and reported only faults they could show. A second reading of the plan and
the requirements added the S cases below. Each row gives the failing case, its
severity, the fix now in the specification or the design, and the test or run
that covers it. A test marked *planned* does not exist yet. A test that exists
but fails is listed in ``dv/known_issues.txt``, and the README's known issues
say which.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two misses to one empty set enter a bank back to back. The younger
       reads the tags before the older's allocation is written and both take
       way 0, so a later hit returns the wrong row. A hot sector looked up
       twice in a row is allocated twice.
     - high
     - Same-set check between tag read and tag write. A pending allocation
       is forwarded (same sector merges, another sector excludes the way, LRU
       updates chain), or the younger lookup waits.
     - pipeline protocol model; cache bench ``test_back_to_back_same_set_misses``,
       ``test_same_set_spacing``, ``test_same_sector_twice``,
       ``test_hot_sector_64``; top ``test_hot_index``
   * - R2
     - In skip mode a bag whose first index is out of range loses its first
       flag, and its first row adds into the previous bag's leftover sum. A
       bag whose indices are all skipped has no first row (max) and n = 0
       (mean).
     - high
     - A has-data bit per window slot starts each bag from +0 or its first
       row. A skipped last index becomes a no-row marker. A bag with no rows
       outputs +0 in every mode.
     - top ``test_out_of_range``; red bench ``slot_patterns``
   * - R3
     - A job that outputs nothing never gets job done, so its completion is
       never written and, once the four job slots fill, every queue hangs. A
       direct report could overtake an earlier job's record.
     - high
     - Every dispatched job sends one end-of-job token down the token path.
       Completion records are written from a dispatch-order list of job
       slots.
     - top ``test_malformed_offsets``, ``test_empty_bags_and_zero_bag_jobs``,
       ``test_dispatch_rejections``
   * - R4
     - An invalidate clears the valid bit of a line whose fill is in flight,
       a new miss takes that way and the old fill then writes stale data under
       the new tag.
     - high
     - The victim is invalid and not filling, else the LRU valid way that is
       not filling, else the miss bypasses.
     - message protocol model (and its planted victim fault); cache bench
       ``test_invalidate_during_misses``; top ``test_invalidate``
   * - R5
     - A dropped row read frees its MSHR by timeout while the line stays
       valid and filling. A later lookup merges into the reused MSHR and gets
       the wrong data, or waits forever.
     - high
     - Timeouts and error responses take the error-fill path. The MSHR is
       freed only after the tag update is visible, and a merge checks that
       the MSHR still holds its set and way.
     - message protocol model; cache bench
       ``test_dropped_then_lookup_and_late_on_reused_id``; top
       ``test_dropped_and_late_response``
   * - R6
     - Only the read ports had generation-tagged IDs. A late control read
       fills the next job's index buffer, and a late write response is
       credited to the next job.
     - high
     - Generation-tagged IDs on every master port. A job whose control read
       fails or is retired ends early by the rule of the specification. Its
       read tags are free before its end-of-job token, and each window slot
       it held is emptied once the reads in flight in that slot are back
       (assertions in nh_csr).
     - top ``test_control_read_errors``, ``test_offsets_second_pass``;
       output-write timeout test (planned)
   * - R7
     - Tag and LRU RAMs are read before they are ever written. After reset
       the first lookups see garbage as valid lines or double errors.
     - high
     - A reset walk writes every tag invalid and every LRU word. Descriptor
       validity is a flop per table.
     - cache bench ``test_reset_walk_and_first_access``; top
       ``test_random_initial_state``
   * - R8
     - A watchdog kept as a FIFO in issue order retires a healthy read on a
       reused MSHR, and blocks the port behind one slow read.
     - medium
     - An issue age per transaction in flops, checked in parallel, the oldest
       expired one retired through a priority encoder. The specification
       gives the retirement window.
     - cache bench ``test_slow_read_among_fast``, ``test_watchdog_window``
   * - R9
     - A mean reciprocal held as fixed point with 32 fraction bits returns
       1 - 2^-18 for n = 49,152 and a sum of 49,152, 64 ulp low.
     - high
     - The reciprocal is a normalized Q1.33 significand from a 256-entry
       value and slope table and one Newton-Raphson step, and the exponent of
       n is applied before one rounding.
     - model test ``test_mean``; fin bench ``mean_cases``; top
       ``test_mean_long_bag``
   * - R10
     - "Exact for power-of-two lengths" cannot hold for a subnormal quotient
       (2^-149 / 2).
     - medium
     - The result is the correctly rounded quotient, exact whenever that is
       representable. The specification lists the subnormal cases.
     - nh_fin bench and model tests with subnormal ties
   * - R11
     - FP32 output with bags of one row caps reads at 50%, below the 55%
       target.
     - medium
     - The target is measured with bags of 40, and the specification states
       the 64 x L bytes per cycle bound.
     - top ``test_perf_read_bandwidth``
   * - R12
     - Mixed hits and misses at two lookups per cycle overload one-port data
       RAMs and the ROB write ports.
     - medium
     - Data RAM split by set bit 1 with a fill write buffer, and the ROB in
       four banks by slot bits [1:0].
     - top-level run with 50% hits (planned)
   * - S1
     - Port 0's memory accepts 64 reads, drops them and holds ARREADY low.
       Reads queued behind the blocked AR never start ageing, their ROB slots
       never fill and every queue hangs.
     - high
     - A read's age starts when its MSHR is allocated, unissued reads are
       retired too, and a presented AR stays presented under its old
       generation until accepted. A port whose AR has held a read unaccepted
       for 32 cycles is marked blocked and takes no new reads until it
       accepts again, so each watchdog period does not poison a new batch.
     - message protocol model (its blocked-AR counterexample); cache bench
       ``test_blocked_ar``, ``test_steer_from_blocked_port``; top
       ``test_port_blocks_ar``
   * - S2
     - Control reads of one stream share an ID. A lost response lets the next
       response fill the wrong reservation, so a job pools another job's
       indices and completes OK.
     - high
     - Every outstanding control transaction has its own ID, {generation,
       transaction slot}.
     - top ``test_control_read_errors``
   * - S3
     - After a reset in mid-traffic, a response to a read issued before the
       reset matches a new read with the same ID.
     - high
     - ``i_rst_n`` is specified as the AXI reset of every port, so the memory
       path is reset with the engine.
     - top ``test_reset_mid_traffic``
   * - S4
     - A 4-bit generation wraps after 16 retirements of one MSHR, and a very
       late response is taken as data.
     - high
     - 8-bit generations, MSHRs and transaction slots allocated in rotation,
       a minimum watchdog limit, and a stated bound on response delay. The
       specification states that a row-read response later than the bound
       can be taken for the read then waiting under its ID, as a requirement
       on the memory system.
     - cache bench ``test_dropped_then_lookup_and_late_on_reused_id``; top
       ``test_dropped_and_late_response``, ``test_generation_wrap`` (one
       MSHR index retired 288 times with late responses on both ports)
   * - S5
     - Abort and pause named "the running job" while four jobs can be in
       flight, so software cannot tell which job ends or when the queue is
       quiet.
     - medium
     - Abort ends every job of the queue that has not issued all its rows.
       Jobs that had issued all their rows complete with their own status and
       record. PAUSED reads 1 only when none of the queue's jobs is in
       flight.
     - top ``test_abort``
   * - S6
     - No unit had the job, bag and index of a failed row read, and the
       number of records for a read with several waiters was open.
     - medium
     - Row metadata carries the index, each ROB slot keeps its read outcome,
       and nh_deq writes one record per failed row.
     - top ``test_row_read_errors``

FP8 rows and delta-encoded indices
----------------------------------

The two later features were reviewed the same way before their RTL was
written, by a reviewer who had the requirements, the architecture with its
plan for both features and the release's interface specification. FP8 held up
under every case worked (subnormals, E4M3 without infinity, E5M2 infinities
and NaNs under sum and max, rows across sectors, the rate). The four findings
below are all in delta mode.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - An int32 delta job with SKIP on a table with LAST_ROW = 0xFFFF_FFFF,
       base 0x7FFF_FFFF and codes {0, +1}. Row 0x8000_0000 is valid, but a
       signed int32 range check skips it and the job completes OK with a
       wrong sum (or poisons the bag without SKIP).
     - high
     - The decoded row number is unsigned and travels zero-extended on the
       token, so it is out of range only above LAST_ROW whatever IDX64 says.
       Every row record of a delta job carries it in INDEX.
     - top ``test_delta_full_table`` (rows 0x7FFF_FFFF, 0x8000_0000 and
       0xFFFF_FFFF, both SKIP settings, a wrap past 2^32 with 8-bit codes),
       ``test_delta_out_of_range``
   * - D2
     - An int64 delta job with bags 0 to 7 open gets SLVERR on the read of
       bases 8 to 15. Treated as an offsets fault, the record would give
       INDEX 8 and allow outputs up to bag 7 only, while the engine rightly
       outputs 8 bags, and the record would name a bag where the rules give
       zero.
     - medium
     - A base fault records the first base position p of the failed read or
       bad word, gives BAG zero as other control-data records do, and allows
       at most p bags out. A bad base word counts once.
     - top ``test_delta_base_read_errors`` (SLVERR, DECERR and a timeout with
       a late response, in the first base read and in mid-job),
       ``test_delta_base_double_error``, each followed by a good job in the
       same queue
   * - D3
     - IDX64 set, 32-bit codes, INDICES = 0x1004. Both the element-size rule
       and the code-size rule would apply, and the RTL would reject what the
       model accepts.
     - low
     - In delta mode INDICES is checked against the code size only.
     - top ``test_delta_dispatch_checks`` (every code size at aligned and
       misaligned INDICES and BASES, CODE_W 3, DELTA clear with garbage in
       CODE_W and BASES)
   * - D4
     - A driver sets DELTA on a release 1.0 block, which ignores bit 24 and
       reads 8-bit codes as int32 indices, possibly completing OK with the
       wrong rows.
     - low
     - VERSION is raised to 0x00010100, and the specification says that
       unlisted descriptor bits and words are written as zero.
     - top ``test_delta_version``

Cache partitions and prefetch hints
-----------------------------------

The next two later features were reviewed together before their RTL was
written, by a reviewer who had the requirements and the whole architecture
with its plan for both. Masked victim choice, same-set forwarding across
masks, demand merges into a read that no lookup waits on, an invalidate with
hint fills outstanding, the reserve of 64 MSHRs and the two rates held up
under the cases worked. The five findings are all in the prefetch hint
command, and each fix is in the specification (Prefetch hints) and the RTL
with the top-level test named below. The partition cases the reviewer worked
are kept as tests too, in the second table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Queue 0 runs the all-miss FP32 shape, so fewer than 64 MSHRs are ever
       free and no hint issues. Queue 3 holds PREFETCH Pa, job J1, PREFETCH
       Pb, job J2. Pa is still held when queue 3 reaches Pb, so with one
       command per queue J2 waits without bound.
     - high
     - Hand-off never waits. A newer command of a queue replaces its pending
       or running one, which is dropped with its remaining rows counted as
       dropped.
     - top test ``test_prefetch_drops.test_prefetch_replaced_under_mshr_pressure``
   * - P2
     - Queue 2's running command has a hint read outstanding when queue 2 is
       aborted or reset, queue 6's command starts at once, and the read
       returns DECERR. The record names queue 6's command, its end is counted
       against that command, and a late list response lands in its buffer.
     - medium
     - A dropped running command stays the running command, issuing
       nothing, until every read it started has ended. Its records name it.
     - top test ``test_prefetch_drops.test_prefetch_abort_reset_reads_outstanding``
       (abort and reset)
   * - P3
     - A PREFETCH's list read returns SLVERR after its OK completion was
       written at hand-off and a later job of its queue has completed. The
       job rule would write a second, REJECTED completion out of ring order.
     - medium
     - A list read error or timeout ends the command as abort does and
       writes one record with the first list position of the read. No
       completion is written. The list is held in flops, so it has no
       double error.
     - top test ``test_prefetch_drops.test_prefetch_list_read_errors``
   * - P4
     - In the benefit run the INT8 job's ROB is full after about 410 cycles
       and a demand token waits at nh_agen almost every cycle, so a rule of
       "no demand token this cycle" admits almost no hint rows.
     - medium
     - nh_agen takes a hint row in any cycle in which it accepts no demand
       token, waits for ROB slots included. Demand keeps first claim on each
       bank.
     - top tests ``test_prefetch_perf.test_perf_prefetch_benefit`` and
       ``test_prefetch_perf.test_perf_lane_occupancy_prefetch``
   * - P5
     - Queue 4's command, handed off under all-ones masks, starts after
       software has split the ways between queues 1 and 4 and evicts queue
       1's lines. A command on a table whose descriptor was rewritten reads
       the old region.
     - low
     - A CACHE_WAYS write of queue q drops every command of queue q, and a
       descriptor commit of table t every command on table t, pending or
       running.
     - top tests ``test_prefetch_drops.test_prefetch_cache_ways_write`` and
       ``test_prefetch_drops.test_prefetch_descriptor_commit``

The partition cases below held up in the review. Each is kept as a test.

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Case worked
     - Outcome
     - Covered by
   * - Queue 0 with ways 4 to 7 and queue 1 with ways 0 to 3 miss in one set
       back to back. The younger reads the tags before the older's
       allocation is written.
     - The forwarded decision shows the older's way filling, so each
       allocates in its own ways.
     - cache ``test_victim_within_mask``, ``test_partitions_keep_their_lines``;
       pipeline model cover points; top ``test_partition_isolation``
   * - A lookup of a sector that another queue has just allocated outside
       the lookup's own mask.
     - It merges into that read. The mask is consulted for victims only.
     - cache ``test_merge_outside_mask`` (cover point
       ``cp_cache_merge_outside_mask``); pipeline model cover point
   * - A queue with WAYS zero, and a queue whose allowed ways are all
       filling.
     - Every miss bypasses, hits come from lines other queues allocated.
     - cache ``test_mask_zero``, ``test_mask_zero_merges``,
       ``test_allowed_ways_filling_bypass``; top
       ``test_partition_mask_zero``, ``test_partition_hits_across_queues``
   * - CACHE_WAYS written while a job of the queue runs.
     - The job keeps its snapshot to the end, lookups going round again
       included.
     - top ``test_partition_mask_changes``
   * - A tag or data word with a double error in a line of ways 4 to 7.
     - The line is dropped and the sector read again as a bypass, whatever
       the mask.
     - top ``test_partition_double_error`` (the data word costs 202 cycles
       against a 202-cycle round trip in it, ``make test``)

Training path
-------------

The last later feature, the training path (an UPDATE job that applies a
row-wise Adagrad step and writes the rows back), was reviewed the same way
before its RTL was written, by a reviewer who had the requirements and the
whole architecture with its plan for the feature. The rate bound held up: 17
lookups per entry on two banks and nine write beats per 516-byte row give
about 9 cycles per row, with about 208 MSHRs, 400 ROB slots and 26 of 32 write
slots in use. The five findings below were fixed in the plan and are built
in the RTL (specification, Training). T4's fix came first, as the short-bag
stream of nh_csr (specification, Short bags), because forward jobs of
one-index bags need it too. The top tests named below pass in the top bench
with ``SEED`` 1, except the update-rate measurement, which is listed in
``dv/known_issues.txt``. The message model of the training path's coherence
(``doc/protocol_models.rst``, Training path) already covers a walk over a
range that covers part of a sector (T5) and a retired row write that lands
after the walk (T2).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - An UPDATE with one contribution per entry and another queue's job
       behind it. The window alternates gradient and row bags, so G(u+4)
       often opens before W(u+4). An abort, a queue reset or a second-pass
       read fault closes the open bags and opens no later one, so the update
       unit gets a lone poisoned G(u+4) and waits for ever or pairs it with
       the next job's first bag. Bag numbers 2u also overflow the 16-bit bag
       fields past u = 32,767.
     - high
     - A training job ends early only on an entry boundary: when G(u) is
       open without W(u), nh_csr also issues W(u) as a poisoned bag with no
       row. G and W carry the entry number u and a G/W flag, and the update
       unit checks that each W matches its G.
     - top ``test_update_recovery.test_update_abort_and_reset_points`` and
       ``test_update_second_pass_read_faults`` (one contribution per entry,
       a forward job of another queue behind, counts within the bounds,
       resources free), ``test_update.test_update_abort`` and
       ``test_update_65535_entries``; the update unit's assertion that each
       W(u) follows its G(u)
   * - T2
     - Queue 0 holds UPDATEs k and k+1 on one table. A row write of k times
       out and is retired, k completes with ERROR and k+1 reads the old row
       and writes its update. k's late write then lands and undoes step
       k+1, and a forward job that cached the row in between keeps a stale
       line.
     - medium
     - An output write error or timeout in an UPDATE marks the trained
       table bad before the completion record, as a descriptor double error
       does, so every later job, UPDATE and PREFETCH on it is rejected until
       software rewrites the descriptor.
     - message model ``train_msgs`` (its planted fault "failed write leaves
       the table good" fails it); top
       ``test_update_errors.test_update_failed_writes_table_bad`` (SLVERR,
       DECERR and a retired write with a late response, with an UPDATE, a
       job and a PREFETCH of the table queued behind in the same and in
       another queue, rejected with TABLE_BAD until the descriptor is
       committed again), ``test_update.test_update_failed_write_marks_table_bad``
       and ``test_update_retired_write_marks_table_bad``
   * - T3
     - B = 0 with the last gradient row taken as B - 1 wraps to
       0xFFFF_FFFF, so every contribution passes the range check and reads
       outside the gradient matrix.
     - medium
     - A contribution is in range only when 0 <= c < B, compared against B
       itself, so B = 0 puts every contribution out of range.
     - top ``test_update_errors.test_update_grad_rows_zero_and_one`` (B = 0
       and B = 1 under both SKIP settings, contributions at B - 1, B and a
       negative int64 value) and
       ``test_update.test_update_contributions_out_of_range``
   * - T4
     - The update-rate shape with 200-cycle control reads. Each gradient bag
       of one contribution needs a control read of its own, because window
       slots read their own bags, so the job runs at about one entry every
       50 cycles against the target of 12. Forward jobs of one-index bags
       have the same limit.
     - medium
     - nh_csr reads the index and weight arrays of consecutive short bags
       as one sequential stream into buffer space of its own, and keeps the
       per-slot refills for long bags. The update-rate shape and a forward
       shape of one-index bags are both measured with 200-cycle control
       reads.
     - top ``test_short_bags.test_perf_short_bags`` (the forward shape, 75%
       of the output's 64 bytes per cycle) and the other tests of
       ``test_short_bags.py``, and ``test_perf_update.test_perf_update_rate``;
       both miss their targets (``dv/known_issues.txt``)
   * - T5
     - GRAD and the table base need only be multiples of 4. With GRAD =
       0x1_0000_0010, D = 4 and B = 1, a start walk that matches only lines
       inside the range misses sector 0x1_0000_0000, which the previous
       UPDATE cached, and every row is updated with the last step's
       gradient. The end walk has the same fault at an unaligned table base
       or end.
     - medium
     - The walks use the invalidate-range rule, which invalidates every
       cached sector that overlaps the range at any alignment.
     - message model ``train_msgs`` (a range over part of the sector, and
       its planted fault "walk takes only fully covered sectors"); top
       ``test_update_coherence.test_update_new_gradients_unaligned`` (two
       UPDATEs with new gradients written between them at unaligned GRAD,
       table base and end, a forward job after each) and
       ``test_update.test_update_gradients_read_anew``
