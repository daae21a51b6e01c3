Cache and MSHR protocol models
==============================

The protocol between the lookup pipeline of nh_cache and the MSHRs of nh_mshr
was model-checked with two small Murphi models before the RTL was written. Both
are in ``model/`` and are checked with rumur. ``make model`` (or
``model/run.sh``) generates each verifier, compiles it with ``-O2 -mcx16`` and
runs it with a limit of five minutes. The script fails if a model finds an
error, gives no verdict or runs out of time. ``model/run.sh faults`` also
checks twelve copies with a deliberate test fault, each of which must fail.
Model names after ``faults`` (or in ``make model MODEL_ARGS="faults
train_msgs"``) limit the run to those models and their faults, and
``MODEL_THREADS`` sets the number of verifier threads. Two more models, of
the planned prefetch hint command, are described in `Prefetch hints`_, and
one of the planned training path in `Training path`_.

Both models keep every field that means nothing in a state undefined (a free
MSHR has no sector, an invalid way no tag), which keeps the state count small.
Each model ends with a liveness property: from every reachable state, a state
is reachable in which every request has been answered and every MSHR is free.
Rumur's deadlock check is on as well.

Message model
-------------

``model/cache_msgs.m`` holds the messages between lookups, MSHRs, the cache
lines and one read port. A lookup is one atomic step here. The model contains:

* lookups that hit, merge into the MSHR named by a filling line, allocate a
  victim way or bypass, and wait when no MSHR is free or the MSHR is full;
* MSHR allocation in rotation;
* one AR register that presents one read at a time and may stay blocked;
* a memory that accepts reads, answers them in any order with data (its value
  when the read was accepted) or an error, or drops them;
* the watchdog, which may retire any read that is allocated and not yet
  answered, whether queued, presented or accepted;
* the error fill (tag write, error to every waiter, free), the fill write that
  ends the filling state, replay to the waiters, and the free;
* host writes to memory and invalidates that clear matching lines, filling
  ones included.

A message that a state does not expect is an assertion: a merge into an MSHR
that no longer holds the line, an AR acceptance or a response that names a live
ID whose MSHR is not waiting for it, a fill or error fill of a line that is not
filling for that MSHR. The invariants check that one sector has at most one
valid line, that a filling line belongs to a live MSHR of that sector and way,
that waiter counts match the requests, and that a settled valid line holds its
own sector's data. Every answer is checked against memory: a request gets the
value memory had at its last invalidate or later.

Generations are kept as a lag: the number of times the MSHR has been retired
since the ID was presented. An ID matches when the lag is 0 modulo the number
of generations, which is what comparing an 8-bit generation does.

Left out: the second read port and the port choice, ages and limits (a retire
may happen at any time), the lookup pipeline, ECC and reset.

Pipeline model
--------------

``model/cache_pipe.m`` is one bank, cycle by cycle. Each rule is one clock, and
its parameters are the inputs of that cycle: a new request for a sector, an
invalidate op or nothing, and a read response (data or error) for one MSHR or
none. The model holds the tag and LRU RAM, the words each op read, the filling
flops, the forward history, the decision stage, the write stage, the MSHRs
with their waiter counts, the replay FIFO, the fill write buffer and the data
RAM. Error-fill tag updates and invalidate ops enter the pipeline ahead of
lookups.

The invariants check one valid way per sector as lookups will see it, that a
filling way is owned by a live MSHR, that an MSHR that has not finished keeps
its way filling, that a settled valid way holds its own sector, and that every
request is in exactly one place (pipeline, replay FIFO or waiter list) until it
is answered once. A hit that reads another sector's data, a merge into an MSHR
of another sector and a fill that lands on a way that is not filling are
assertions.

Way masks
~~~~~~~~~

Every lookup is decided with a way mask, the CACHE_WAYS snapshot of its job
(see the interface specification, section Row cache, subsection Partitions).
The mask is an input of the cycle in which the lookup reaches the decide
stage, any of the four masks of the two ways. It is not carried with the
lookup through the pipeline and the replay FIFO. With carried masks (and
numbered ways) the model explored more than 1.2 million states in seven
minutes without finishing. A mask chosen afresh at every decision covers
every mask a lookup could carry, the design's one fixed snapshot included, so
a pass here holds for the design too. Cycles in which no miss is decided fire
with one mask only, to avoid four copies of the same step.

The decide stage picks the victim as the RTL does (a free candidate, else the
candidate that the age matrix names as oldest), and a separate check restates
the rule of the specification at every miss:

* an allocated way is in the lookup's mask and not filling;
* if an allowed way is neither valid nor filling, the victim is such a way;
* otherwise the victim was used before every other allowed valid way that is
  not filling;
* a miss bypasses only when every allowed way is filling (always, for mask
  zero).

The check is an assertion in the cycle of the decision, because it concerns
the set as that lookup saw it. Hits and merges ignore the mask. Four cover
points must each be reached, or the run fails:

* a miss decided in the cycle after an allocation of another sector in a way
  outside its own mask, which it sees only through the forward history (it
  then allocates in its own way);
* the same, where that allocation took the only allowed way and the second
  miss bypasses;
* a miss with mask zero that bypasses although a way is free;
* a merge into a line outside the lookup's mask.

The ways stay symmetric (a scalarset), as they were, because numbered ways
doubled the state count (1.04 million), and that run was stopped after ten
minutes, still in its liveness pass. So the model does not check that the free victim is the
lowest-numbered one. Any other choice among free ways is the same state with
the ways renamed, so the protocol does not depend on it. The order is for the
cache bench to check on ``nh_cache_victim``.

Left out: the read ports and generations (covered by the message model), ECC,
the hit FIFO and its credits, the second data RAM half, and the hit and miss
counters. With two ways and two sectors a miss never has two valid
candidates, so the choice of the oldest among several valid ways is not
reached, nor an age order among the allowed ways that differs from the order
of the whole set. Both need three ways and three sectors. That size was not
tried, because two ways are already past the limit, so both are left to the
cache bench (``lru_oldest``).

The RTL reads tags three cycles before the decision and forwards the last four decisions. The model
reads them two cycles before and forwards three. The full depth explored more
than 1.2 million states without finishing in five minutes, so it was cut. The
rule that ties the two numbers (forward window = read-to-decide distance + 1)
is the same in both, and the planted short-window fault below fails at either
depth.

Sizes and runs
--------------

Both models use one set of two ways, two MSHRs, two sectors and a waiter limit
of two (16 in the design). The runs below were made with rumur 2025.02.02 on an
8-core machine shared with other jobs (load average 10 to 15), so the times are
pessimistic.

The cache_pipe row is from the model with way masks, run by ``make model``
at a load average of 16 to 19, where it passed in 285 s, inside the
five-minute limit with little to spare. A run of the same model without the
limit at a load average of 30 to 35 took 511 s. At that load the model
without masks took 182 s for 344,464 states and 6,889,280 rules (70 s at the
load above), so masks cost about 2.8 times the time, and on a busy machine
``make model`` can fail this model on time alone.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Model
     - Size
     - States
     - Rules fired
     - Time
   * - cache_msgs
     - 2 ROB slots, 1 read port, 2 reads held by memory, 2 generations, one
       host write
     - 1,203,904
     - 11,154,124
     - 68 s
   * - cache_pipe
     - 2 requests in the bank, replay FIFO of 2, fill buffer of 1, read two
       cycles before the decision, 4 way masks
     - 522,618
     - 14,921,280
     - 285 s

Rules decided
-------------

These came out of writing and running the models. They are rules of the design,
and the RTL follows them.

1. A lookup never holds the pipeline. A lookup that cannot proceed (no MSHR
   candidate, merge refused, hit while its data RAM half's fill buffer is full)
   goes round again through the bank's replay FIFO. A hold would keep out the
   error-fill tag update that frees the MSHR the lookup waits for.
2. Input priority of a bank: error-fill tag update, invalidate walk, data-error
   retry, replay FIFO, new request.
3. The decide stage takes the newest of the decisions made in the last
   (read-to-decide distance + 1) cycles to the same set, bubbles included, in
   place of the RAM words. In the RTL that is four decisions.
4. Every tag writer passes the decide stage: allocation, error-fill tag update,
   invalidate and ECC recovery. The reset walk writes the RAMs directly while no
   op is in the pipeline.
5. An MSHR accepts a merge only while it waits for its read, while its answer
   is queued or being replayed, or, for an error, until its tag update has
   passed the decide stage. It must also hold that set and way and have fewer
   than 16 waiters. Otherwise the merge is refused and the lookup goes round
   again, which is always safe.
6. The replay of an answer ends only in a cycle in which no merge for that MSHR
   arrives. After its replay a data fill whose line is still filling refuses
   merges and frees when its write lands in the data RAM.
7. An error fill (SLVERR, DECERR or watchdog) clears valid and filling of its
   line by a tag update through the pipeline. The MSHR frees once that update
   has passed the decide stage and every waiter has its error.
8. A bypass miss has its own MSHR, is never merged into and writes no line.
   The candidates are the ways of the lookup's mask that are not filling. The
   victim is the lowest-numbered candidate that is not valid, else the least
   recently used valid candidate, else the miss bypasses.
9. An invalidate clears valid only. A filling line stays filling, its fill
   still answers its waiters and lands in the invalid line, and the way cannot
   be a victim until then.
10. An MSHR retired while its read is still presented on AR is not allocated
    again until AR accepts that read. Only accepted reads can come back late.
11. Every waiting read whose age reaches its port's limit is retired in the
    same cycle: exactly LIMIT + 1 cycles after the last of its allocation, its
    first cycle on AR and its AR handshake. Its generation advances and later
    responses are late. A beat answers a read only on the read's own port and
    is judged in the cycle of its R handshake, and a load onto AR, an AR
    handshake or an answer wins over retirement in the same cycle. The error
    records then queue one per port per cycle, lowest MSHR index first.
12. An ID comes round again under the same generation only after 256
    retirements of one MSHR, at least 256 x LIMIT cycles. The memory system
    must answer or drop an accepted read within that time (1,048,576 cycles at
    the default limit).
13. A reset is the AXI reset of both read ports. The memory system is reset
    with the block, so no response to a read issued before a reset arrives
    after it. There is no logic for that case.

Counterexamples
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Counterexample
     - Outcome
     - Covered by
   * - Message model, first version: a read presented on a blocked AR outlives
       two retirements of its MSHR, and when AR accepts it its ID matches the
       MSHR's newer read (assertion "AR accepted for a read not presented").
     - Rule 10.
     - ``test_blocked_ar``
   * - Message model without the environment bound: a response held by memory
       through every generation of its MSHR matches again.
     - Rule 12, kept in the model as an assumption.
     - ``test_dropped_then_lookup_and_late_on_reused_id`` (late response on
       the reused ID, generation advanced by one)
   * - Pipeline model, first run: the invariant "an MSHR that has not finished
       keeps its way filling" failed in the cycle between an error-fill tag
       update's decision and its write.
     - A fault of the invariant, not of the protocol. The invariant now allows
       that cycle.
     - none needed

Deliberate test faults
----------------------

Each of these is a copy with one line changed, made by ``model/run.sh
faults``. All five fail, which shows the checks can see them. The two faults
of the hint models are listed with those models.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Fault
     - What the model reports
     - RTL test that covers the case
   * - Victim taken from invalid ways without the filling check (message
       model)
     - After an invalidate of a filling line a miss reallocates that way
       ("an MSHR that has not finished owns a filling line").
     - ``test_invalidate_during_misses``, assertion ``a_victim_not_filling``
   * - Environment bound removed (message model)
     - Generation wrap through the AR register and memory.
     - ``test_dropped_then_lookup_and_late_on_reused_id``
   * - Forward window one short (pipeline model)
     - A valid settled way does not hold its own sector's data (before the
       way masks were added, the first report was one sector allocated
       twice).
     - ``test_same_set_spacing`` (fails at a spacing of 4 cycles with a window
       of three in the RTL)
   * - Merge accepted after the replay ended (pipeline model)
     - A waiter is lost ("no request lost or answered twice").
     - ``test_random_mixed`` (the request never gets its answer)
   * - Victim taken without the way mask (pipeline model)
     - A miss allocates a way outside its mask ("victim outside the lookup's
       mask").
     - cache bench ``test_allowed_ways_filling_bypass`` (a mask of ways 2
       and 3, both filling, other ways free: the miss must bypass) and the
       victim check of every partition test, assertion ``a_alloc_allowed``

The same three faults were also put into copies of the RTL, one at a time, and
the bench was run against each: every one fails the test named above. The
short window first survived every test, because no test spaced two lookups of
one set exactly four cycles apart. ``test_same_set_spacing`` was added for it.
The victim fault first survived too, because the invalidate walk outlasted
the reads in flight. The reads in ``test_invalidate_during_misses`` now take
longer than the walk.

Prefetch hints
--------------

These two models are of the planned prefetch hint command, which is not built
yet. They were written from the plan of that command, before its RTL, and the
two models above are left as they are because they model the design as
built. ``model/hint_msgs.m`` starts from the message model and
``model/hint_pipe.m`` from the pipeline model. Both keep every check of the
model they start from and add the ones below.

Message model with hints
~~~~~~~~~~~~~~~~~~~~~~~~

A hint lookup is one atomic step, like a demand lookup. It is issued only
while the prefetch unit has a running command that has not been dropped. A
hint that hits or finds its line filling updates LRU and ends. A hint miss
allocates a way and an MSHR with no waiters, but only when more MSHRs are
free than the reserve, so that the reserve stays free after it. Otherwise it
is dropped. A hint never bypasses. A demand lookup that finds a line filling
for a hint merges into its MSHR as into any other.

The command is modelled by its state (idle, running, or draining after a
drop) and two counters, its hint reads not yet ended and its records not yet
written. A drop stands for every way a command ends early (replacement by a
newer command of its queue, abort, queue reset, a CACHE_WAYS write, a
descriptor commit, a list read error) and for the end of its list. A draining
command issues nothing and ends only when its read count is zero. The next
command starts only after that.

A hint read that fails (SLVERR, DECERR or a watchdog retirement) owes one
record, which is written before its MSHR frees. Demand waiters merged into it
get their errors as before, in addition. The free of a hint MSHR is its end
notice to the prefetch unit.

The new checks are:

* a reply is given only by an MSHR with a waiter, so a hint never answers a
  request, and every demand answer is checked against memory as before;
* hints never hold more than the number of MSHRs less the reserve, and each
  hint allocation leaves the reserve free;
* the read count of the running command equals the number of live hint
  MSHRs, never underflows at an end notice and is zero when the command
  ends;
* a record is owed at most once per failed hint read, is written exactly
  once, and every record is written before its command ends;
* an end notice or a record never arrives while no command is running, and
  because commands run one at a time, every live hint read belongs to the
  running command, so its record names the command that issued it;
* the liveness property also requires the command to return to idle.

The reserve is scaled to one MSHR of two. In the design it is 64 of 256. What
the protocol depends on is that hints may hold at most the number of MSHRs
less the reserve and that demand may take the reserve. With one of two, a
hint is refused by the reserve while a demand miss holds the other MSHR, and
a demand miss takes the last MSHR while a hint holds one. The model allocates
any free MSHR rather than the next one in rotation, which covers the rotation
and lets the MSHRs be a scalarset.

Left out: the list reads of the command (a command is dropped in any state,
which covers a list read error, but the list read itself and its late
response are not modelled), hint sectors on their way from the prefetch unit
to the decide stage, two hint reads outstanding at once, and everything the
message model already leaves out.

Pipeline model with hints
~~~~~~~~~~~~~~~~~~~~~~~~~

A cycle's input may now be a hint for a sector as well as a request, an
invalidate or nothing. A hint enters the bank only in a cycle in which
nothing else enters, so it never holds a demand request, an error-fill tag
update, an invalidate or a replay. It is decided once. A hit or a filling
line gives an LRU update, which is written and forwarded like a hit's, with
no data RAM read. A miss allocates under the cycle's way mask, exactly as a
demand miss does, when a way qualifies and more MSHRs are free than the
reserve (MSHRs reserved by decisions not yet written count as taken). Any
other hint is dropped at the decide stage and writes nothing. A hint never
goes through the replay FIFO.

The hint's MSHR has no waiters. When its data response arrives its replay
ends in the same cycle, unless a merge arrives in that cycle, and it frees
when its data lands in the data RAM. A demand lookup that decided a merge
while the line was filling can therefore reach the write stage after the
MSHR has stopped taking merges. The merge is then refused and the lookup
goes round again and hits.

Four cover points are added to the three mask cover points of the pipeline
model (which now also count a hint's allocation as the neighbour), and every
one must be reached:

* a demand merge into a hint's MSHR;
* a hint that finds the line filling for a demand miss;
* a hint dropped by the reserve while a way is free;
* the data response of a waiterless MSHR while a demand lookup of its sector
  is in the decide stage or its merge decision is on the way to the MSHR.

The model keeps the pipeline model's invariants (one valid way per sector, a
filling way owned by a live MSHR, a settled valid way holding its own data,
every request in exactly one place) and adds that hint MSHRs never hold the
reserve. Requests in the bank still count only demand lookups, so a hint that
answered a request or was answered would break the count.

To stay inside the time limit the model has one demand request in the bank
(two before) and reads the tags one cycle before the decision, with a forward
window of two (two cycles and three before). The rule that ties the window to
the read distance is kept. With two cycles the run explored more than 810,000
states in 323 s, sharing the machine with two other verifiers, without
finishing. The mask cover points for a miss beside another allocation are
reached through a hint beside a demand miss, since two demand lookups are
never in the bank together. Left out: hint records and the command count
(both in the message model with hints), and everything the pipeline model
already leaves out.

Sizes and runs
~~~~~~~~~~~~~~

The rows below are from one run of ``model/run.sh faults`` (the script that
``make model`` runs) with rumur 2025.02.02, at a load average of 15 to 19 on
the shared 8-core machine. In the same run the pipeline model without hints
ran past its limit in its liveness pass, as described above for a busy
machine.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Model
     - Size
     - States
     - Rules fired
     - Time
   * - hint_msgs
     - 2 ways, 2 MSHRs with a reserve of 1, 2 sectors, 1 ROB slot, 1 read
       port, 2 reads held by memory, 2 generations, one host write
     - 965,724
     - 10,859,161
     - 156 s
   * - hint_pipe
     - 2 ways, 2 MSHRs with a reserve of 1, 2 sectors, 1 request in the
       bank, replay FIFO of 2, fill buffer of 1, read one cycle before the
       decision, 4 way masks
     - 182,102
     - 6,772,740
     - 184 s

The first size of the message model with hints had three MSHRs in rotation
and ran for ten minutes, past 7.6 million states, without finishing. With the
MSHRs as a scalarset and one read held by memory it still explored more than
2 million states in 236 s without finishing, run beside two other verifiers,
so the model was cut to two MSHRs. Two hint reads outstanding at once are therefore not reached.

Rules decided for hints
~~~~~~~~~~~~~~~~~~~~~~~

These came out of writing the models. The RTL of the prefetch hint command
must follow them.

1. The reserve is checked in the decide stage of the bank, not only in the
   prefetch unit. A hint miss allocates only when more than 64 MSHRs are free,
   counting those reserved by decisions not yet written as taken, so at least
   64 stay free after it. The prefetch unit's own hold-back only saves
   lookups that would be dropped.
2. Demand misses may take the reserve.
3. A hint enters a bank only in a cycle in which no other op enters. Input
   priority becomes: error-fill tag update, invalidate walk, data-error retry,
   replay FIFO, new request, hint.
4. A hint is decided once. If it cannot allocate (no allowed way qualifies,
   or the reserve) it is dropped and counted in the decide stage, with no tag
   or LRU write, no forward entry and no replay. A hint miss never bypasses.
5. A hint that hits or finds its line filling writes only the LRU update, as
   a hit would, and it passes through the forward history like any decision.
   It reads no data RAM, so it never holds back the fill write buffer, and it
   never merges.
6. A waiterless MSHR follows the same states as any other. It takes demand
   merges on the same conditions (rule 5 above) and answers those waiters.
   Its replay ends in the cycle of its data response unless a merge arrives
   in that cycle. It then refuses merges and frees when its data lands. It
   must never accept a merge after its replay has ended because it has no
   waiters of its own.
7. A failed hint read (SLVERR, DECERR or watchdog) owes exactly one record
   from the cycle its MSHR enters the error state. The record is written
   before the MSHR frees, whether or not demand waiters merged into it.
8. The free of a hint MSHR is its end notice to the prefetch unit, which then
   decrements the running command's read count. The count is raised when the
   MSHR is allocated. The count therefore reaches zero only after the
   command's last record has been written.
9. A dropped command issues nothing more and stays the running command until
   its count is zero. The next command starts only then, so every live hint
   read and every record belongs to the running command.
10. Hint sectors that have left the prefetch unit but not yet been decided
    must be counted by the command as well, and the count lowered when they
    hit or are dropped, or a command could end while one of its hints is
    still in a bank and allocate under the next command. The models do not
    check this, because the message model's lookups are atomic and the
    pipeline model has no command.

Counterexamples for hints
~~~~~~~~~~~~~~~~~~~~~~~~~

None of these runs found a fault in the planned protocol. The counterexamples
hit were faults of the models.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Outcome
   * - Pipeline model with hints, first run: every hint was decided with mask
       zero, because masks were offered only for demand misses, so no hint
       ever allocated and four cover points were missed.
     - Masks are now offered for a hint miss that has an MSHR above the
       reserve.
   * - Pipeline model with hints: a hint allocates way 1 for sector 1 and, in
       the cycle before the write, the invariant "a filling way is owned by a
       live MSHR" fails.
     - A fault of the invariant, which allowed that cycle for demand
       allocations only. It now allows it for hint allocations too.
   * - Pipeline model with hints: the cover point of a hint dropped by the
       reserve beside a free way was missed, because it asked for an allowed
       victim and the mask is then fixed at zero.
     - The cover point now asks for a free way whatever the mask.

Deliberate test faults for hints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``model/run.sh faults`` also makes these two copies, and each must fail.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Fault
     - What the model reports
     - RTL test that will cover the case
   * - A hint miss allocates while any MSHR is free, ignoring the reserve
       (message model with hints)
     - A command starts, a hint for sector 0 allocates one MSHR and a hint for
       sector 1 takes the other ("hint allocation breaks the reserve").
     - *planned*: a top test that keeps every MSHR above the reserve busy
       with demand misses and checks that no hint allocates
   * - A waiterless MSHR accepts a merge after its replay has ended
       (pipeline model with hints)
     - A hint allocates the way of sector 1, a demand lookup of sector 1
       decides a merge in the cycle of the hint's data response, its merge
       is taken after the replay has ended, and the MSHR frees with that
       waiter ("no request lost or answered twice").
     - *planned*: a cache bench test that sends a demand lookup of a hint's
       sector in the cycles around the hint's data response

Training path
-------------

``model/train_msgs.m`` is a message model of the planned training path,
written from its plan before any RTL of its walks. An UPDATE job writes
trained rows back to a table that forward jobs and prefetch hints of other
queues read through the cache, and the end walk over the table's region must
leave no copy of a row from before the update. The model follows one 64-byte
sector of the trained table, whose bytes of the trained row are either old
or new in memory. It starts from the message model above and keeps its
lines, MSHRs, fills, error fills and replays, but not its read port.

Message model of the training path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job goes through its steps in order, and everything else can happen at
any point of it:

* The row bag W(u) looks the sector up with way mask zero. A hit is read, a
  filling line is merged into, and a miss bypasses with its own MSHR and
  allocates nothing. The row write is issued only after the row bag has its
  data. A poisoned row bag (any read error) writes nothing.
* The row write goes around the cache. It lands in memory at some point, and
  the sector becomes new. Its response is OKAY (only after it has landed),
  SLVERR or DECERR (it has landed or never will), or a retirement by
  nh_out's watchdog, after which the write can still land.
* Once the write has ended, the end walk clears every valid line of the
  sector, filling ones included. A filling line stays filling, and its fill
  lands in the invalid line. The completion record follows the walk. A
  failed write marks the table bad before the record.
* Software repairs a bad table. Once the retired write can no longer land,
  it rewrites the rows (the sector becomes new), invalidates the table's
  region and then rewrites the descriptor.
* Two lookups of another queue are decided at any time, each one atomic
  step. A lookup hits, merges into a filling line, allocates a free way or
  bypasses (always with way mask zero, else only when no way is free). It
  waits while it needs an MSHR and none is free.
* Another queue's hint lookup allocates a free way and an MSHR with no
  waiter when the sector has no valid line. A hint that finds the line valid
  only updates LRU, which has no effect with one sector, and any other hint
  is dropped. Neither takes a step in the model.
* A read is served by memory at one point, which fixes its data (the
  sector's value then), and its data response or error arrives later. A
  read error or a watchdog retirement can come before or after it is
  served.

A start state chooses how the row and the walk's range cover the sector,
fully or in part (a table whose base or end is not a multiple of 64). The
walk clears the sector in both cases.

The checks are these:

* After the end walk of a job that did not mark the table bad, and after the
  repair of a bad table, every settled valid line holds memory's value.
* A lookup decided after that point gets memory's value, whether it hits,
  merges, allocates or bypasses.
* The row bag always reads the row before its write.
* The message model's invariants on lines and MSHRs hold: at most one valid
  line of the sector, a filling line owned by a live MSHR of its way, an
  MSHR that has not finished owning its filling line, and waiter counts that
  match the lookups waiting.
* A merge into an MSHR that no longer holds the line, or a fill or error
  fill of a line not filling for that MSHR, is an assertion.
* From every state, a state is reachable in which every lookup has been
  answered, every MSHR is free, the write can no longer land and the job is
  done (completed good, or repaired). Rumur's deadlock check is on as well.

The model has two ways, two MSHRs and two lookups of another queue, beside
the row bag and the hints. That is the smallest size at which a read from
before the walk and one from after it are both in flight, each with its
own line, while other lookups merge into them. A copy with three MSHRs and
one with three lookups also passed when run by hand. Neither is part of
``make model``.

Left out: other sectors of the set (they can only evict a line), LRU and
way masks other than all ways and zero, the waiter limit and lookups that go
round again, the hint reserve, hint commands and records, counters, the read
ports with their AR channel and generations (the message model above has
them), ECC and reset. Lookups and the walk are single steps, since the walk
holds every queue's lookups while it runs. How an invalidate op and lookups
meet inside a bank is the pipeline model's subject. Only one row write is
modelled. Neighbouring rows that share a sector are written by several
writes, and the walk waits for all of them in the same way. The start walk
over the gradients is not modelled, since the engine never writes them, and
neither are two UPDATEs in a row.

Run
~~~

The figures below are from ``make model MODEL_ARGS="faults train_msgs"``
with ``MODEL_THREADS=2``, rumur 2025.02.02, at a load average of 16 to 17 on
the shared 8-core machine.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 14 12

   * - Model
     - Size
     - States
     - Rules fired
     - Time
   * - train_msgs
     - 2 ways, 2 MSHRs, 1 sector, 2 lookups of another queue, the row bag,
       hints, 1 row write, full or partial overlap
     - 45,522
     - 272,518
     - 2 s

Rules decided for the training path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These came out of writing and running the model. The RTL of the training
path must follow them, and they belong in its specification.

1. nh_qmgr starts the end walk only when nh_out reports that every row write
   of the job has ended, answered or retired, and writes the completion
   record only after the walk. A walk that starts while a write is still
   out lets a line allocated after the walk keep the row from before the
   write.
2. The end walk clears every valid line in its range, filling ones included,
   as any invalidate does (rule 9 above). A walk that left filling lines
   valid would let their fills land as valid lines with the old row.
3. The end walk clears every sector that its range overlaps, so the first
   and last sector of a table whose base or end is not a multiple of 64 are
   cleared too.
4. A row write that ends in SLVERR, DECERR or retirement marks the trained
   table bad before the completion record, and the end walk still runs. A
   retired write can land after the walk, and a line that another queue
   allocated in between then keeps the row from before it. Waiting for the
   retired write's late response instead is no remedy, because that
   response may never come.
5. Once the completion record of a good job is written, the rows are new for
   every lookup decided after the end walk, which takes in every job
   dispatched after the record. A lookup decided before the walk keeps its
   read from before it. An allocating miss, a merge or a bypass (way mask
   zero) decided before the walk can be answered after the walk, and after
   the completion record, with the row from before the write. Such a lookup
   counts as one that started before the walk, and the specification must
   say so. A job of another queue that runs across the completion record can
   therefore read old rows after it.
6. The repair of a bad table starts once the retired write can no longer
   land. Software then rewrites the rows, invalidates the table's region,
   and only then rewrites the descriptor. The invalidate is needed even for
   rows that are rewritten with the values the late write carried, because
   a job or hint that was running when the table was marked can have cached
   the row from before that write. How software learns that a retired write
   can no longer land is not settled yet. The model takes it as given, and
   the specification must say it.

Counterexamples for the training path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first run of the model stopped on a deadlock. In the state where the
job was done and the sector was cached, a lookup that hit changed nothing,
so no rule led anywhere. That was a fault of the model. A lookup now begins
with its own request step, as in the message model above. The planned
protocol passed from then on. Two copies were then made that judge an
answer by the time it arrives rather than the time its lookup was decided.
Both failed, which gave rule 5. Each counterexample below, and each planted
fault in the next table, is to become a test of the training path's top
bench. None of these tests is written yet, since the training path has no
RTL.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Planned top bench test
   * - Answers judged at arrival: another queue's lookup misses and
       allocates, the row bag merges into its read, the read is served old
       and answers the row bag, the row write lands and is answered, the end
       walk runs, and the lookup is then answered with the old row (11
       rules).
     - ``test_update_reads_across_completion`` runs forward jobs of another
       queue with WAYS 0xFF and WAYS zero on slow read ports, so that their
       reads of the trained rows are decided before the end walk and
       answered after the completion record. Their rows may be old or new
       per sector, and a job dispatched after the record reads only new
       rows.
   * - Answers judged at arrival, bypasses only: a lookup with way mask zero
       bypasses, its read and the row bag's are served old, the row write
       lands and is answered, the end walk runs, and the bypass is answered
       with the old row (13 rules).
     - The same test, with the WAYS zero job.

Deliberate test faults for the training path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``model/run.sh faults`` makes these five copies, and each must fail. Every
one fails the invariant "after the walk every settled valid line holds
memory's value". The length is the number of rules in the error trace after
the start state, from the same ``make model`` run.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Fault
     - Error trace
     - Planned top bench test
   * - The end walk starts while the row write is out
     - The row bag reads the row, the write is issued, the walk runs, a
       hint allocates and its read is served old, its fill lands, and then
       the write lands (11 rules).
     - ``test_update_walk_after_last_response`` holds row write responses
       back while another queue's forward job and a PREFETCH read the
       trained rows. The walk must start after the last response, and a
       forward job after the completion record reads new rows.
   * - The walk skips filling lines
     - A hint allocates, the row bag merges into its read, which is served
       old, the write lands and is answered, the walk runs, and the hint's
       fill then lands as a valid line (10 rules).
     - ``test_update_walk_over_filling_lines`` keeps another queue's reads
       of the trained rows in flight across the walk, with a read latency
       longer than the walk. A forward job after the completion record
       reads new rows.
   * - The walk takes only sectors that its range covers fully (partial
       overlap)
     - A hint fills the sector old, the row bag hits it, the write lands
       and is answered, and the walk leaves the line (9 rules).
     - ``test_update_unaligned_table`` trains a table whose base and end
       are not multiples of 64, with its first and last sectors cached
       before the UPDATE. A forward job after the completion record reads
       new rows.
   * - A failed row write leaves the table good
     - The write is retired, the walk runs, a hint allocates and its read
       is served old, its fill lands, and then the retired write lands (12
       rules).
     - ``test_update_write_retired_lands_late`` has a row write retired by
       the watchdog land after the walk (with SLVERR and DECERR variants),
       while another queue's forward job and PREFETCH run across it. The
       table is marked bad before the completion record, and a later
       UPDATE, forward job and PREFETCH on it are rejected.
   * - The repair rewrites the descriptor before it invalidates
     - The write ends in an error without landing, the walk runs, a hint
       caches the old row, the completion record is written, software
       rewrites the rows and then the descriptor (14 rules).
     - In ``test_update_bad_table_repair`` a job that was running at the
       mark caches old rows. The test then rewrites the rows, invalidates
       the region and rewrites the descriptor, and a forward job reads the
       repaired rows.
