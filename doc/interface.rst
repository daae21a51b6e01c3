Nuthatch-SLS interface specification
====================================

Nuthatch-SLS gathers rows of embedding tables from memory and pools each bag of
rows into one vector. Software writes table descriptors through the register
slave, places job descriptors in one of eight rings in memory and rings the
queue's doorbell. The engine fetches the job, reads its offsets and indices
over the control master, reads the rows over the two read ports (through a
256 KiB row cache), reduces every bag in FP32 and writes one output row per bag
to memory or to the output stream. Each job ends with one completion record in
the queue's completion ring.

This document is what the ports and registers show. It is complete enough to
write a reference model and a testbench from, and where two requests can meet
on one address or resource it gives the outcome or says that the order is
free.

Clock and reset
---------------

The engine and every port run on ``i_clk`` at 400 MHz. There is no other clock
and no clock-domain crossing.

``i_rst_n`` is a synchronous, active-low reset and must be held low for at
least 16 cycles. From the first rising edge of ``i_clk`` with ``i_rst_n`` low
until ``i_rst_n`` rises, no port accepts a transfer: every ready and valid
output is low. Before that first edge the outputs are undefined. In the first cycle after
``i_rst_n`` rises every slave channel (``awready``, ``wready``, ``arready`` of
the register slave) and every master response channel (``rready``, ``bready``)
may accept a transfer, and does so at the latest within two cycles. Reset
returns every register to its reset value, clears the descriptor valid bits,
the error log and all counters, and ends every job without a completion record.

``i_rst_n`` is the AXI reset (ARESETn) of every port. The interconnect and
memory behind the four masters are reset together with the engine, so no
response to a request issued before reset arrives after it, and no write burst
is left half sent. A system that cannot reset its memory path with the engine
must hold ``i_rst_n`` low until that path is idle.

After reset the row cache clears its tags (256 cycles). ``STATUS.CACHE_READY``
rises when it is done. Registers can be accessed and doorbells rung at once;
jobs wait for the cache.

A queue can also be reset alone by software (see `Pause, abort and queue
reset`_). It touches no other queue.

Ports
-----

Every AXI port follows AMBA AXI4 (and AXI4-Lite, AXI4-Stream) with the
handshake rule that a valid signal never waits for ready and the payload holds
while valid is high and ready low. Byte addresses are 48 bits. Every master
drives ``*cache`` as ``4'b0011`` and ``*prot`` as ``3'b000``.

.. list-table:: Top-level ports of ``nh_top``
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port group
     - Dir
     - Width
     - Use
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - slave
     - 32 data, 16 address
     - AXI4-Lite register slave: ``awvalid awready awaddr awprot wvalid wready
       wdata wstrb bvalid bready bresp arvalid arready araddr arprot rvalid
       rready rdata rresp``
   * - ``o_m_ctrl_*``, ``i_m_ctrl_*``
     - master
     - 256 data, 12 ID
     - AXI4 control master, all five channels: ``aw{valid,ready,id,addr,len,
       size,burst,cache,prot}``, ``w{valid,ready,data,strb,last}``,
       ``b{valid,ready,id,resp}``, ``ar{valid,ready,id,addr,len,size,burst,
       cache,prot}``, ``r{valid,ready,id,data,resp,last}``
   * - ``o_m_rd0_*``, ``i_m_rd0_*``
     - master
     - 512 data, 16 ID
     - AXI4 read port 0, AR and R channels as on the control master
   * - ``o_m_rd1_*``, ``i_m_rd1_*``
     - master
     - 512 data, 16 ID
     - AXI4 read port 1
   * - ``o_m_out_*``, ``i_m_out_*``
     - master
     - 512 data, 13 ID
     - AXI4 output write master, AW, W and B channels
   * - ``o_m_axis_*``, ``i_m_axis_tready``
     - master
     - 512 data
     - AXI4-Stream output: ``tvalid tready tdata tkeep tlast tuser`` (36-bit
       ``tuser``)
   * - ``o_irq``
     - out
     - 8
     - level interrupt per queue

Transfers on each master
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Master
     - Transfers
   * - control, reads
     - Job descriptors (two beats), offsets, bag bases, indices or codes,
       weights, and the row lists of PREFETCH commands. INCR bursts
       of 32-byte beats (``arsize`` 5) of 1 to 16 beats that never cross a
       4 KiB boundary. Addresses are aligned to 32 bytes. ID is
       {8-bit generation, 4-bit transaction slot}.
   * - control, writes
     - Completion records, one 32-byte beat each with ``wstrb`` all ones.
       ID as for reads.
   * - read port 0 and 1
     - One 64-byte sector per read: ``arlen`` 0, ``arsize`` 6, INCR, address
       aligned to 64 bytes. ID is {8-bit generation, 8-bit MSHR index}. A read
       may go to either port. Responses may return in any order across IDs.
   * - output writes
     - Output rows and the rows of UPDATE jobs. INCR bursts of 64-byte beats
       (``awsize`` 6) of 1 to 16 beats that never cross a 4 KiB boundary,
       with ``wstrb`` set on exactly the bytes of the row. ID is {8-bit
       generation, 5-bit transaction slot}, and up to 32 are outstanding.
   * - output stream
     - One packet per bag (see `Output`_).

A master never has two transactions outstanding with the same ID.

Registers
---------

The register slave is 32 bits wide with 16-bit byte addresses. Address bits
1:0 are ignored. A write must have ``wstrb`` all ones. A read or write of an
address not in the map, and a write with any other ``wstrb``, returns SLVERR
and has no effect. Writes to read-only registers are ignored and return OKAY.
A write to TD_COMMIT gets its response once the descriptor is in its RAM. Reserved bits read as zero
and ignore writes. The C header ``sw/nh_regs.h`` holds the same map.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4E48534C
     - constant
   * - 0x0004
     - VERSION
     - RO
     - 0x00010300
     - [31:16] major, [15:8] minor, [7:0] zero. Release 1.0 read
       0x00010000, release 1.1, with the FP8 row formats and delta-encoded
       indices, 0x00010100, and release 1.2, with cache partitions by queue
       and prefetch hints, 0x00010200. This value adds the UPDATE job (see
       `Training`_).
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] CACHE_READY: the cache reset walk is done, [1] PF_BUSY: the
       prefetch unit holds a pending or running command (see `Prefetch
       hints`_)
   * - 0x0010
     - WDOG_CTRL
     - RW
     - 4096
     - [19:0] watchdog limit in cycles for control-master reads and writes
   * - 0x0014
     - WDOG_RD0
     - RW
     - 4096
     - [19:0] limit for read port 0
   * - 0x0018
     - WDOG_RD1
     - RW
     - 4096
     - [19:0] limit for read port 1
   * - 0x001C
     - WDOG_OUT
     - RW
     - 4096
     - [19:0] limit for output writes
   * - 0x0020
     - ECC_INJECT
     - RW
     - 0
     - [3:0] RAM, [8] DOUBLE, [26:16] BIT, [31] ARM (see `Error injection`_)
   * - 0x0024
     - IRQ_SUMMARY
     - RO
     - 0
     - [7:0] ``o_irq``
   * - 0x0040
     - TD_BASE_LO
     - RW
     - 0
     - [31:0] staged table base address, bits 31:0
   * - 0x0044
     - TD_BASE_HI
     - RW
     - 0
     - [15:0] staged base address, bits 47:32
   * - 0x0048
     - TD_LAST_ROW
     - RW
     - 0
     - [31:0] staged number of rows minus one
   * - 0x004C
     - TD_CFG
     - RW
     - 0
     - [15:0] STRIDE in bytes, [25:16] DIM, [30:28] FORMAT
   * - 0x0050
     - TD_COMMIT
     - RW
     - 0
     - write: [5:0] TABLE, [31] DISABLE. Read: [5:0] last table, [8] last
       commit was valid
   * - 0x0058
     - TD_VALID_LO
     - RO
     - 0
     - valid bits of tables 31 to 0
   * - 0x005C
     - TD_VALID_HI
     - RO
     - 0
     - valid bits of tables 63 to 32
   * - 0x0060
     - TD_BAD_LO
     - RO
     - 0
     - tables 31 to 0 marked bad by a failed row write (see `Trained table
       marked bad`_)
   * - 0x0064
     - TD_BAD_HI
     - RO
     - 0
     - tables 63 to 32 marked bad
   * - 0x0080
     - ELOG_COUNT
     - RO
     - 0
     - [5:0] records held (0 to 32)
   * - 0x0084
     - ELOG_OVERFLOW
     - RW
     - 0
     - [31:0] records dropped because the log was full; a write clears it
   * - 0x0088
     - ELOG_POP
     - WO
     - -
     - any write removes the oldest record
   * - 0x0090
     - ELOG_HEAD0
     - RO
     - 0
     - oldest record: [4:0] REASON, [10:8] QUEUE, [31:16] JOB_TAG
   * - 0x0094
     - ELOG_HEAD1
     - RO
     - 0
     - [15:0] BAG, [21:16] TABLE, [22] ROW_BAG (the record is of an
       UPDATE's row bag or row write), [30] ECC (the record itself was
       uncorrectable), [31] VALID (log not empty)
   * - 0x0098
     - ELOG_HEAD2
     - RO
     - 0
     - INDEX bits 31:0
   * - 0x009C
     - ELOG_HEAD3
     - RO
     - 0
     - INDEX bits 63:32
   * - 0x0100 + 4r
     - ERR_COUNT[r]
     - RW
     - 0
     - events of reason r (r = 0 to 31); a write clears it
   * - 0x0180 + 8m
     - ECC_SINGLE[m]
     - RW
     - 0
     - corrected words of RAM m (m = 0 to 9); a write clears it
   * - 0x0184 + 8m
     - ECC_DOUBLE[m]
     - RW
     - 0
     - uncorrectable words of RAM m; a write clears it
   * - 0x0200 + 8q
     - CACHE_HIT[q]
     - RW
     - 0
     - demand sector lookups of queue q that hit (q = 0 to 7, see `Hit and
       miss counters`_); a write clears it
   * - 0x0204 + 8q
     - CACHE_MISS[q]
     - RW
     - 0
     - demand sector lookups of queue q that missed; a write clears it
   * - 0x0240
     - PF_ROWS
     - RW
     - 0
     - hint rows looked up (see `Prefetch counters`_); a write clears it
   * - 0x0244
     - PF_SKIPPED
     - RW
     - 0
     - hint rows skipped as out of range; a write clears it
   * - 0x0248
     - PF_ROWS_DROPPED
     - RW
     - 0
     - hint rows of dropped commands neither looked up nor skipped; a write
       clears it
   * - 0x024C
     - PF_PRESENT
     - RW
     - 0
     - hint lookups that found their sector valid; a write clears it
   * - 0x0250
     - PF_FETCHED
     - RW
     - 0
     - hint lookups that allocated and read their sector; a write clears it
   * - 0x0254
     - PF_DROPPED
     - RW
     - 0
     - hint sectors dropped; a write clears it

Counters are 32 bits and wrap. A write that clears a counter in the cycle of
an increment leaves it at zero.

Table descriptors
~~~~~~~~~~~~~~~~~

Software writes TD_BASE_LO, TD_BASE_HI, TD_LAST_ROW and TD_CFG and then the
table number to TD_COMMIT. The commit checks the staged descriptor and writes
it whole into the descriptor RAM with its valid bit. A descriptor is valid
when all of these hold:

* FORMAT is 0 (FP32), 1 (FP16), 2 (BF16), 3 (INT8), 4 (INT4), 5 (FP8 E4M3)
  or 6 (FP8 E5M2);
* DIM is 4 to 512 and a multiple of 4;
* the base address and STRIDE are multiples of 4;
* STRIDE is at least the row size (see `Row formats`_);
* base + LAST_ROW x STRIDE + row size is at most 2^48.

An invalid descriptor clears the table's valid bit. Writing TD_COMMIT with
DISABLE set clears the valid bit without a check. A job dispatched to a table
whose valid bit is clear is rejected with TABLE_INVALID. The staging registers
keep their values after a commit. A commit takes effect for every job
dispatched after the write response, and a job dispatched before the
TD_COMMIT write keeps the snapshot it took at dispatch. A job dispatched
between the write and its response takes either the old or the new
descriptor with its valid bit, whole and never mixed. When such a job finds
an uncorrectable word in the old descriptor it is rejected with TABLE_ECC,
and the valid bit stays as the commit sets it.

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 7) has its registers at 0x1000 + 0x40 x q.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - RING_BASE_LO
     - RW
     - 0
     - descriptor ring base, bits 31:0 (64-byte aligned; bits 5:0 ignored)
   * - 0x04
     - RING_BASE_HI
     - RW
     - 0
     - [15:0] base bits 47:32
   * - 0x08
     - RING_SIZE
     - RW
     - 0
     - [4:0] log2 of the number of ring entries, 1 to 15; 0 stops fetching
   * - 0x0C
     - RING_TAIL
     - RW
     - 0
     - [15:0] doorbell: count of descriptors written by software
   * - 0x10
     - RING_HEAD
     - RO
     - 0
     - [15:0] count of descriptors fetched by the engine
   * - 0x14
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring base, bits 31:0 (32-byte aligned)
   * - 0x18
     - CPL_BASE_HI
     - RW
     - 0
     - [15:0] bits 47:32
   * - 0x1C
     - CPL_SIZE
     - RW
     - 0
     - [4:0] log2 of the number of completion entries, 1 to 15
   * - 0x20
     - CPL_HEAD
     - RW
     - 0
     - [15:0] count of records consumed by software
   * - 0x24
     - CPL_TAIL
     - RO
     - 0
     - [15:0] count of records written by the engine
   * - 0x28
     - WEIGHT
     - RW
     - 1
     - [7:0] jobs per round-robin turn (0 counts as 1)
   * - 0x2C
     - QCTRL
     - RW
     - 0
     - [0] ENABLE, [1] PAUSE, [2] ABORT (write 1), [3] RESET (write 1);
       ABORT and RESET read as zero
   * - 0x30
     - QSTATUS
     - RO
     - 0
     - [0] ENABLED, [1] PAUSED, [2] RESETTING, [3] BUSY, [6:4] jobs in
       flight
   * - 0x34
     - IRQ_EN
     - RW
     - 0
     - [0] completion interrupt enable
   * - 0x38
     - IRQ_STATUS
     - W1C
     - 0
     - [0] a completion record was written (set when CPL_TAIL counts the
       record, once its write response has arrived or the write has been
       retired)
   * - 0x3C
     - CACHE_WAYS
     - RW
     - 0xFF
     - [7:0] WAYS: the cache ways in which the queue's jobs may allocate a
       line, bit w for way w (see `Partitions`_)

The counts in RING_HEAD, RING_TAIL, CPL_HEAD and CPL_TAIL run modulo 2^16. A
ring of 2^n entries holds descriptor k at RING_BASE + 64 x (k mod 2^n). The
engine fetches while RING_TAIL - RING_HEAD is not zero, the queue is enabled
and not paused, and a completion entry is free (2^n_cpl - (CPL_TAIL -
CPL_HEAD) entries, counting those already promised to jobs in flight).
Software must not write more than 2^n descriptors ahead of RING_HEAD.
``o_irq[q]`` is IRQ_STATUS[0] and IRQ_EN[0] of queue q.

Memory formats
--------------

All multi-byte values are little-endian. Word w of a record is bytes 4w to
4w+3.

Job descriptor
~~~~~~~~~~~~~~

A ring entry is 64 bytes.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - OPCODE: 1 job, 2 invalidate range, 3 invalidate all, 4 prefetch
       (see `Prefetch command`_), 5 update (see `Update job`_)
   * - 0
     - [13:8]
     - TABLE
   * - 0
     - [17:16]
     - POOL: 0 sum, 1 weighted sum, 2 mean, 3 max
   * - 0
     - [19:18]
     - OUT_FMT: 0 FP32, 1 BF16, 2 FP16
   * - 0
     - [20]
     - DEST: 0 memory, 1 stream
   * - 0
     - [21]
     - IDX64: offsets and indices are int64 (else int32)
   * - 0
     - [22]
     - SKIP: out-of-range indices are skipped (else they poison the bag)
   * - 0
     - [23]
     - HAS_WEIGHTS
   * - 0
     - [24]
     - DELTA: the index array holds delta codes (see `Delta-encoded
       indices`_)
   * - 0
     - [26:25]
     - CODE_W: size of a delta code, 0 for 8 bits, 1 for 16 bits, 2 for 32
       bits
   * - 1
     - [15:0]
     - JOB_TAG, returned in the completion record and the stream
   * - 1
     - [31:16]
     - BAGS: number of bags B, 0 to 65,535
   * - 2, 3
     - [47:0]
     - OFFSETS: address of B + 1 offsets
   * - 4, 5
     - [47:0]
     - INDICES: address of the index array
   * - 6, 7
     - [47:0]
     - WEIGHTS: address of the FP32 weights, one per index
   * - 8, 9
     - [47:0]
     - OUT_BASE: address of bag 0's output row
   * - 10
     - [31:0]
     - OUT_STRIDE: bytes between output rows
   * - 11
     -
     - reserved
   * - 12, 13
     - [47:0]
     - BASES: address of the B bag bases of a delta job
   * - 14, 15
     -
     - reserved

For the invalidate-range command, words 2 and 3 hold the start byte address
and words 4 and 5 the end byte address (exclusive), 48 bits each. Every
cached 64-byte sector that overlaps [start, end) is invalidated, at any
address. For example, an end of 2^48 - 1 takes in the last sector of the
space (bytes 2^48 - 64 to 2^48 - 1). A range whose end is below its start
wraps past 2^48 - 1 and is treated as the two ranges [start, 2^48) and
[0, end), so start 0xFFFF_FFFF_FFC8 with end 0x50 invalidates the last sector
and the sectors at 0x0 and 0x40. A range whose end equals its start is empty
and invalidates nothing. The invalidate-all command uses only OPCODE and
JOB_TAG.

Software must write every bit and word that the table does not list as zero,
and a job's DELTA, CODE_W and BASES as zero when it does not use delta codes.
The engine ignores them, so a later release can give them a meaning. Because
release 1.0 ignored DELTA, a driver must read VERSION before it sets DELTA.

A job is checked at dispatch in this order, and the first check that fails
gives the reason (an UPDATE is checked as `Update job`_ gives):

1. BAD_FIELD when OPCODE is not 1 to 5, OUT_FMT is 3, OFFSETS is not a
   multiple of the element size (4 or 8), INDICES is not a multiple of the
   element size (without DELTA) or of the code size (1, 2 or 4 bytes, with
   DELTA), DELTA is set with CODE_W 3, DELTA is set and BASES is not a
   multiple of 4, POOL is weighted sum and WEIGHTS is not a multiple of 4,
   or DEST is memory and OUT_BASE or OUT_STRIDE is not a multiple of 4.
   Without DELTA, CODE_W and BASES are not checked.
2. NO_WEIGHTS when POOL is weighted sum without HAS_WEIGHTS.
3. TABLE_INVALID or TABLE_ECC when the table cannot be used, then TABLE_BAD
   when it is marked bad (see `Trained table marked bad`_).
4. BAD_FIELD when DEST is memory and OUT_STRIDE is less than the output row
   size, or the last output row ends past 2^48. These need the table's DIM,
   so they come after the table check.

Prefetch command
~~~~~~~~~~~~~~~~

A PREFETCH command (OPCODE 4) uses these fields of the 64-byte ring entry:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - OPCODE: 4
   * - 0
     - [13:8]
     - TABLE
   * - 0
     - [21]
     - IDX64: the list holds int64 row numbers (else int32)
   * - 1
     - [15:0]
     - JOB_TAG, returned in the completion record and in records
   * - 1
     - [31:16]
     - COUNT: number of row numbers in the list, 0 to 65,535
   * - 4, 5
     - [47:0]
     - LIST: address of the list of row numbers

Every other bit and word is written as zero, and the engine ignores them. A
PREFETCH is checked at dispatch in this order, and the first check that fails
gives the reason:

1. BAD_FIELD when LIST is not a multiple of the element size (4 or 8).
2. TABLE_INVALID, TABLE_ECC or TABLE_BAD when the table cannot be used, as
   for a job.

A PREFETCH that fails a check is rejected as a job is: one record of the
reason with QUEUE, JOB_TAG and TABLE, and a REJECTED completion with OPCODE
4. What a PREFETCH that passes does is given in `Prefetch hints`_.

Offsets and indices
~~~~~~~~~~~~~~~~~~~

The offsets are B + 1 signed integers o[0] to o[B]. Bag b holds the indices at
positions o[b] to o[b+1] - 1 of the index array, in that order, and the weight
of position k is at WEIGHTS + 4k. An index is a signed integer of the same
width as the offsets.

The offsets are checked whole before any row is read, in position order:

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Check
     - Reason
     - Recorded position
   * - o[k] < 0 or o[k] >= 2^32
     - OFFSET_RANGE
     - k
   * - o[k] < o[k-1]
     - OFFSET_ORDER
     - k
   * - o[k] - o[k-1] > 65,535
     - BAG_TOO_LONG
     - k

The first failing position is recorded (for one position, in the order of the
table). A job with B = 0 reads no offsets and completes OK with no output.

An index i is out of range when i < 0 or i > LAST_ROW of the job's table.

Delta-encoded indices
~~~~~~~~~~~~~~~~~~~~~

A job with DELTA set gives each bag's rows as a base and a running sum of
codes. The offsets keep their meaning and width, but position k now names
code c[k] at INDICES + k x s, where s is the code size of CODE_W (1, 2 or 4
bytes). Each code is a signed integer of that size. Bag b also has a base,
an unsigned 32-bit row number at BASES + 4b, whatever IDX64 says. The row
number at position k of bag b is

   r[k] = (base[b] + c[o[b]] + c[o[b]+1] + ... + c[k]) mod 2^32

with every code sign-extended. The row number is unsigned, so it is out of
range only when it is greater than LAST_ROW, also in an int32 job. An
out-of-range row is poisoned or skipped as the job's SKIP bit says, and a
skipped position still counts in the running sum. Weights stay one per
position, at WEIGHTS + 4k. An empty bag reads no code, and its base is read
but not used. Every record that names a row of a delta job (INDEX_OOR,
INDEX_SKIPPED, the row read errors and ROB_ECC) carries the decoded row
number r[k], zero-extended to 64 bits, in INDEX.

For example, take 8-bit codes and a bag of four positions with base
0xFFFF_FFFE and codes {+1, -3, +5, 0x7F}. The rows are 0xFFFF_FFFF, 0xFFFF_FFFC,
0x0000_0001 (the sum wraps past 2^32) and 0x0000_0080. On a table with
LAST_ROW = 0xFFFF_FFFF every one is in range, even in an int32 job. On a table
with LAST_ROW = 99 and SKIP set, the first, second and fourth are skipped,
with INDEX_SKIPPED records of INDEX 0xFFFF_FFFF, 0xFFFF_FFFC and 0x80, and the
bag pools row 1 alone.

The bases are read in the second offsets pass (see `Early end of a job`_), so
a job rejected in the first pass reads none.

Row formats
~~~~~~~~~~~

Row r of a table starts at base + r x STRIDE. With dimension D:

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Format
     - Row size (bytes)
     - Layout
   * - FP32
     - 4D
     - D binary32 values
   * - FP16
     - 2D
     - D binary16 values
   * - BF16
     - 2D
     - D bfloat16 values
   * - INT8
     - ceil4(D) + 8
     - D unsigned bytes, zero to 3 pad bytes, FP32 scale, FP32 bias
   * - INT4
     - ceil4(D/2) + 8
     - D unsigned nibbles, element k in byte k/2 (low nibble first), pad,
       FP32 scale, FP32 bias
   * - FP8 E4M3
     - D
     - D E4M3 values, element k in byte k, no scale or bias
   * - FP8 E5M2
     - D
     - D E5M2 values, element k in byte k, no scale or bias

ceil4 rounds up to a multiple of 4. For example an INT8 row of dimension 128
is 136 bytes and, at a 64-byte aligned start, touches three sectors. Pad bytes
are never used. A row is read as every 64-byte sector it touches.

Completion record
~~~~~~~~~~~~~~~~~

A completion record is 32 bytes, written at CPL_BASE + 32 x (CPL_TAIL mod
2^n). Records of one queue are written in ring order.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - [1:0]
     - STATUS: 0 OK, 1 ERROR, 2 REJECTED, 3 ABORTED
   * - 0
     - [7:4]
     - OPCODE of the descriptor (0 if it could not be read)
   * - 0
     - [12:8]
     - REASON of the first error (0 if none)
   * - 0
     - [18:16]
     - QUEUE
   * - 1
     - [15:0]
     - JOB_TAG (0 if the descriptor could not be read)
   * - 2
     - [15:0]
     - BAGS_OUT: bags output, poisoned ones included
   * - 2
     - [31:16]
     - BAGS_POISONED
   * - 3
     - [31:0]
     - SKIPPED: indices skipped as out of range
   * - 4, 5
     - [63:0]
     - INDEX of the first error: the offending offset position, index value
       or address, as in its error record
   * - 6
     - [15:0]
     - BAG of the first error (zero for REJECTED and ABORTED)
   * - 6
     - [16]
     - ROW_BAG of the first error (an UPDATE only, see `Counts and
       records`_)
   * - 7
     - 
     - reserved, written as zero

STATUS is REJECTED for a job ended by a job-level error (descriptor, table,
offsets, a control read), ABORTED for a job ended by abort, ERROR for a job
that ran to its end with at least one poisoned bag or a failed output write,
and OK otherwise. Skipped indices alone leave the status OK. The first error
is the rejection or abort reason for REJECTED and ABORTED. For ERROR it is the
cause of the lowest-numbered poisoned bag (the first cause in that bag's index
order), or the output write error when no bag was poisoned. ACC_ECC stands
after every cause that a row of the bag has (INDEX_OOR, a row read error,
ROB_ECC, META_ECC), so it is the bag's cause only when none of its rows has
one. When several output writes of a job fail, the first error is the failed
write of the lowest bag, and between two failed writes of that bag (a row
written in more than one burst) OUT_WRITE comes before OUT_TIMEOUT. BAG is
then that bag and INDEX zero, as in the write's error record. Neither choice
depends on the order in which the errors are found. An invalidate command
completes OK with zero counts, and so does a PREFETCH that passes its checks,
at hand-off (see `Prefetch hints`_).

Error record
~~~~~~~~~~~~

An error record holds REASON, QUEUE, JOB_TAG, BAG, TABLE and INDEX.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Reasons
     - Fields
   * - INDEX_OOR, INDEX_SKIPPED, ROW_SLVERR, ROW_DECERR, ROW_TIMEOUT,
       ROB_ECC
     - every field, INDEX the index value of the row (the decoded row number
       in a delta job)
   * - ACC_ECC, META_ECC
     - QUEUE, JOB_TAG, BAG and TABLE; INDEX zero
   * - OFFSET_RANGE, OFFSET_ORDER, BAG_TOO_LONG
     - QUEUE, JOB_TAG, TABLE; INDEX the offset position; BAG zero
   * - ROWS_BAD
     - QUEUE, JOB_TAG, TABLE; INDEX the position in ROWS; BAG zero
   * - CSR_READ, CSR_TIMEOUT, CSR_ECC
     - QUEUE, JOB_TAG, TABLE; INDEX the array position p given in `Early end
       of a job`_; BAG zero
   * - INDEX_SKIPPED of a PREFETCH
     - QUEUE, JOB_TAG, TABLE; INDEX the list position of the row; BAG zero
   * - ROW_SLVERR, ROW_DECERR, ROW_TIMEOUT of a hint read
     - QUEUE, JOB_TAG, TABLE of the command that made the read; INDEX the
       sector's byte address; BAG zero
   * - CSR_READ, CSR_TIMEOUT of a PREFETCH list read
     - QUEUE, JOB_TAG, TABLE; INDEX the list position of the read's first
       element; BAG zero
   * - BAD_FIELD, NO_WEIGHTS, TABLE_INVALID, TABLE_ECC, TABLE_BAD, ABORTED,
       OUT_WRITE, OUT_TIMEOUT
     - QUEUE, JOB_TAG, TABLE (BAG for the output errors); INDEX zero
   * - RING_READ, RING_TIMEOUT
     - QUEUE; the rest zero
   * - CPL_WRITE
     - QUEUE, JOB_TAG and TABLE of the entry whose record failed (both zero
       when its descriptor could not be read, and TABLE zero for an
       invalidate command); BAG and INDEX zero
   * - CACHE_TAG_ECC, CACHE_DATA_ECC, LRU_ECC
     - INDEX the sector address (byte address / 64) of the lookup that found
       the word, which for a tag word can be another line of the set; the set's
       lowest sector (tag bits zero) when an invalidate walk or an error-fill
       tag update found it; the rest zero

The reason codes are:

.. list-table::
   :header-rows: 1
   :widths: 10 30 10 50

   * - Code
     - Reason
     - Code
     - Reason
   * - 1
     - RING_READ
     - 15
     - ROW_SLVERR
   * - 2
     - RING_TIMEOUT
     - 16
     - ROW_DECERR
   * - 3
     - BAD_FIELD
     - 17
     - ROW_TIMEOUT
   * - 4
     - TABLE_INVALID
     - 18
     - ROB_ECC
   * - 5
     - TABLE_ECC
     - 19
     - ACC_ECC
   * - 6
     - CSR_READ
     - 20
     - CACHE_TAG_ECC
   * - 7
     - CSR_TIMEOUT
     - 21
     - CACHE_DATA_ECC
   * - 8
     - CSR_ECC
     - 22
     - LRU_ECC
   * - 9
     - OFFSET_ORDER
     - 23
     - OUT_WRITE
   * - 10
     - OFFSET_RANGE
     - 24
     - OUT_TIMEOUT
   * - 11
     - BAG_TOO_LONG
     - 25
     - CPL_WRITE
   * - 12
     - NO_WEIGHTS
     - 26
     - ABORTED
   * - 13
     - INDEX_OOR
     - 27
     - LATE_RESPONSE
   * - 14
     - INDEX_SKIPPED
     - 28
     - META_ECC
   * - 30
     - ROWS_BAD
     - 31
     - TABLE_BAD

ROW_BAG is set only in records of an UPDATE's row bag W(u) and of its row
writes (see `Entries, gradient bags and row bags`_). Codes 0 and 29 are never
logged. An OK completion record has REASON,
INDEX and BAG zero, also when indices were skipped.

Job processing
--------------

Dispatch
~~~~~~~~

Each enabled, unpaused queue with a fetched descriptor competes for dispatch.
Queues are served by weighted round-robin at job granularity: the queue that
holds the turn dispatches up to WEIGHT jobs in a row while it has jobs ready,
then the turn moves to the next ready queue in index order. Up to four jobs
(of any queues) are in flight at once. A job is in flight from dispatch until
its completion record has been written.

At dispatch the job takes a snapshot of its table descriptor and of its
queue's CACHE_WAYS. Jobs of different tables, formats, modes and partitions
follow each other with no drain.

Bags and rows
~~~~~~~~~~~~~

For each bag in order the engine reads each index's row and pools the rows in
index order. Out-of-range indices are handled by the job's SKIP bit:

* SKIP clear: the bag is poisoned and an INDEX_OOR record is written with the
  index.
* SKIP set: the index is left out, counted in SKIPPED, and an INDEX_SKIPPED
  record is written.

An empty bag, and a bag whose indices were all skipped, outputs +0 in every
element, whatever the pooling mode.

Short bags
~~~~~~~~~~

A bag of 1 to 8 positions is short. Its indices (or codes) and, in a
weighted-sum job, its weights are not read by its window slot. Instead the
engine reads the index array of consecutive short bags of a job as one
sequential stream, in ascending address order, and reads each beat once for
every short bag whose positions it holds. A weighted-sum job reads its weight
array in a second stream of the same kind. Stream reads are INCR bursts of 1
to 16 beats on the control master, like every other control read. Bags of
more than 8 positions are long, and once open they keep the per-slot refills
described in `Early end of a job`_. Empty bags read nothing. For example,
with 32-bit indices and 2,000 bags of one index, the stream reads the 250
beats of the index array once each, and every beat serves eight bags.

Each stream has its own buffer space of 8 beats. A short bag reserves the
stream beats that hold its positions when it is taken for opening, which is
at most 16 bags ahead of the window, and a stream read is issued only for
beats that are already reserved, so that its whole response has room. A beat
that also holds positions of the previous short bag of the job is shared and
not reserved again. A beat is released when the last bag that takes
positions from it has closed, or when its job has ended. The stream therefore
reads only beats that hold positions of bags whose offsets the second pass
has read, and never past the beat that holds the job's last position
(o[B] - 1). A short bag that finds no free space waits, and so does every
bag behind it.

Every job keeps exactly the tokens, their order, the records and the early
end bounds that it has with per-slot refills alone. Only the reads change. A
read may now carry positions of several bags, and every position is taken
from exactly one read, the one made for its bag.

A beat can hold the last positions of a short bag and the first ones of a
long bag, or the other way round. The stream then reads it for the short bag
and the long bag's slot reads it again for the long one, in either order.
Stream beats land only in the stream's buffer space and refill beats only in
their slot's space, so the two reads never meet on a buffer entry. A fault
on one of the two reads affects only the bags served by that read.

A fault in a stream read does not end the job when the response arrives,
because the bags it serves may not be open yet. Instead the beat is marked
failed, and the job ends early when the window comes to take a position from
it. A beat is failed when it is answered with SLVERR or DECERR (CSR_READ),
and every beat of a read retired by the watchdog that had not arrived by then
is failed with CSR_TIMEOUT. The beats of the read that did arrive are used as
usual, and a late response to the retired read is dropped as LATE_RESPONSE.
An uncorrectable stream word (CSR_ECC) is found the same way, when the window
first takes a position from it. The bag F that takes the first position from
a failed beat or bad word is open, so j <= F < k as for every early end. The
record's INDEX p is the first position of the read's failed beats (or of the
word) that belongs to F, so o[F] <= p < o[F+1]. When the index and the weight
of one position are both at fault, the cause of the index is recorded. Faults
that no open bag reaches, for example in beats of bags that never open
because the job has already ended, are neither recorded nor counted, and a
job that has already ended records nothing more.

Open bags take positions in an order that depends on timing, so F is the
first bag in time, not always the lowest. For example, take 32-bit indices
and one-index bags, so that bag b holds index b. A stream read of the four
beats of indices 96 to 127 answered with SLVERR ends the job when the first
of bags 96 to 127 takes its index. That bag is F, the record has CSR_READ
and p = F, and the job outputs k bags with j <= F < k, bags j to k-1
poisoned. With bags of three positions instead, bag 32 holds positions 96
to 98 and bag 42 positions 126 to 128, so the same read gives one of bags
32 to 42 as F and p = o[F]. If only the read's first beat is answered and
the read is then retired, the beats of positions 104 to 127 are failed with
CSR_TIMEOUT. F is then one of bags 34 to 42, and p is 104 for bag 34
(positions 102 to 104), which took its first two positions from the beat
that arrived, and o[F] for the others.

Stream reads are control reads of their job. An abort or a queue reset
cancels none of them. Every stream read ends with data, an error or
retirement before the job's completion record is written, and its ID and its
buffer space return to free.

Numerics
~~~~~~~~

FP32 is IEEE 754 binary32 with subnormal inputs and outputs, round to nearest
even, and the canonical quiet NaN 0x7FC00000 for every NaN result. Exact zero
results take their sign from IEEE 754 rules for round to nearest.

Each row element is first turned into FP32:

* FP32 as is, except that a NaN becomes 0x7FC00000;
* FP16, BF16, FP8 E4M3 and FP8 E5M2 widen exactly, and a NaN becomes
  0x7FC00000. The two FP8 formats are those of the OCP 8-bit Floating Point
  Specification (OFP8). E4M3 has bias 7, no infinities and only S.1111.111
  as NaN, so its largest value is 448. E5M2 has bias 15 and IEEE 754
  infinities and NaNs, and its largest finite value is 57,344. Every FP8
  value, subnormals included, is a normal FP32 value or a signed zero, and
  an E5M2 infinity becomes the FP32 infinity of its sign (see the table
  below);
* INT8 and INT4: fma(scale, q, bias) with one rounding, where q is the
  unsigned element (0 to 255 or 0 to 15).

Some FP8 codes and their FP32 values:

.. list-table::
   :header-rows: 1
   :widths: 24 14 22 40

   * - Format
     - Code
     - FP32
     - Value
   * - E4M3
     - 0x01
     - 0x3B000000
     - 2^-9, the smallest subnormal
   * - E4M3
     - 0x7E
     - 0x43E00000
     - 448, the largest value
   * - E4M3
     - 0x80
     - 0x80000000
     - -0
   * - E4M3
     - 0x7F, 0xFF
     - 0x7FC00000
     - NaN
   * - E5M2
     - 0x01
     - 0x37800000
     - 2^-16, the smallest subnormal
   * - E5M2
     - 0x7B
     - 0x47600000
     - 57,344, the largest finite value
   * - E5M2
     - 0x7C, 0xFC
     - 0x7F800000, 0xFF800000
     - +infinity, -infinity
   * - E5M2
     - 0x7D to 0x7F, 0xFD to 0xFF
     - 0x7FC00000
     - NaN

Then, per element, with acc starting at +0 for every bag:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - POOL
     - Step per row, in the bag's index order
   * - sum
     - acc = acc + x
   * - weighted sum
     - acc = fma(w, x, acc), one rounding, w the index's FP32 weight as stored
   * - mean
     - acc = acc + x, then the mean step below
   * - max
     - the first row sets acc = x, then acc = maximumNumber(acc, x)

maximumNumber is that of IEEE 754-2019: if one operand is a NaN the other is
returned, two NaNs give 0x7FC00000, and +0 is larger than -0. Note that a bag
of one row equal to -0 gives +0 under sum and mean but -0 under max.

Mean. Let n be the number of rows added (skipped indices are not counted). For
n = 0 the result is +0. Otherwise the sum s is scaled by a reciprocal of n
that is defined to the bit:

1. e is the position of the leading one of n (0 to 15), and M = n << (15 - e)
   is a 16-bit value with M[15] = 1.
2. i = M[14:7] and t = M[6:0].
3. V[k] = floor(2^32 x 256 / (256 + k) + 1/2) for k = 0 to 256, so V[0] = 2^32
   and V[256] = 2^31. The table holds V[i] and D[i] = V[i] - V[i+1] for
   i = 0 to 255.
4. y0 = V[i] - floor(D[i] x t / 128).
5. p = M x y0, q = 2^48 - p, R = floor(y0 x q / 2^46).
6. The result is s x R x 2^-(33 + e), computed exactly and rounded once to FP32
   (round to nearest even, a subnormal result rounded once like any other).
   A NaN sum gives 0x7FC00000, an infinite sum the same infinity and a zero sum
   the same zero.

R is 2^33 for n a power of two, so the result is then the correctly rounded
quotient s / n. It is exact whenever s / n is representable in FP32. For
example s = 2^-149 with n = 2 gives +0 (the tie rounds to even) and
s = 3 x 2^-149 with n = 2 gives 2^-148. For every n from 1 to 65,535 the
result is within 1 ulp of the float64 quotient s / n.

The output element is then converted to OUT_FMT. BF16 and FP16 use round to
nearest even with overflow to infinity and correctly rounded subnormals. A NaN
becomes 0x7FC0 (BF16) or 0x7E00 (FP16).

Poisoned bags
~~~~~~~~~~~~~

A poisoned bag still outputs one row. Every element is the quiet NaN of the
output format (0x7FC00000, 0x7FC0 or 0x7E00) and the stream marks the packet.
A bag is poisoned by an out-of-range index without SKIP, an error response or
timeout on one of its rows, an uncorrectable error in the gather buffer or in
the bag's accumulator, and by the early end of its job.

Output
~~~~~~

The output row of bag b has D elements in OUT_FMT, packed little-endian with
no gap, so it is 4D or 2D bytes.

With DEST memory, the row is written at OUT_BASE + b x OUT_STRIDE. Rows are
written in bag order, split into bursts at 4 KiB boundaries, with ``wstrb``
set on the row's bytes only. Write responses may return in any order.

With DEST stream, each bag is one packet of ceil(row size / 64) beats. Byte j
of the row is byte j mod 64 of beat j / 64. ``tkeep`` is all ones except on the
last beat, where it marks the remaining bytes from byte 0 up. ``tlast`` marks
the last beat. ``tuser`` is constant over the packet:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``tuser`` bits
     - Field
   * - [2:0]
     - queue
   * - [18:3]
     - job tag
   * - [34:19]
     - bag
   * - [35]
     - poison

A job with zero bags outputs nothing.

Row cache
---------

The row cache holds 64-byte sectors of table rows, read from memory on the
two read ports. It has 512 sets of 8 ways and two banks. Sector address s
(the byte address divided by 64) falls in set s mod 512, and the set's lowest
bit picks the bank. Every set has an age matrix that orders its ways from
least to most recently used. A line is valid once it has been allocated, and
it is filling from its allocation until its read has landed in the cache.

Each sector of a row is one demand lookup. A bank takes one lookup per cycle
and decides it on the set's tags and ages:

* The sector is in a valid way whose fill has landed: a hit. The way becomes
  the most recently used.
* The sector is in a way that is still filling: the lookup merges into that
  line's read and gets its data when the read lands. The way becomes the most
  recently used.
* Otherwise a miss. The lookup allocates a victim way (see `Partitions`_),
  which becomes valid, filling and the most recently used, and its read goes
  out on a read port.
* A miss with no victim bypasses the cache: it reads its sector on a read
  port of its own and its data is not kept.

Hits and merges are served from any way, whatever partition the lookup or
the line belongs to. A lookup that cannot proceed in its cycle (no free MSHR,
an MSHR with 16 waiters, no room for hit data) goes round the bank's pipeline
again and is decided anew. The cache holds clean copies only. Invalidate
commands, the reset walk and the handling of uncorrectable words (see
`Errors`_) clear lines whatever partition they belong to.

Partitions
~~~~~~~~~~

CACHE_WAYS of a queue names the ways in which its jobs may allocate. It is
snapshotted at dispatch with the table descriptor, so a write takes effect
for every job dispatched after the write response, and a job dispatched
before the write keeps the old value to its end, lookups that go round again
included. A job dispatched between the write and its response takes either
value, whole. The job reads CACHE_WAYS in the same cycle as its table
descriptor, during its dispatch, so its mask and its descriptor are always
of one moment, and a job whose dispatch began before a write but read the
two after the write's response takes the new mask, as it takes a new
descriptor. The reset value 0xFF allows every way, which is the behaviour
of release 1.1.

A way is a candidate for a miss of a job when its bit is set in the job's
snapshot and the way is not filling. The victim is chosen in this order:

1. the lowest-numbered candidate that is not valid;
2. else the candidate that is least recently used among the candidates,
   taken from the set's full age matrix (way i is the victim when the
   matrix says that it was used before every other candidate).

A miss with no candidate bypasses, as a miss does when every way of its set
is filling. With WAYS zero every miss of the queue bypasses, which suits a
queue that streams rows it reads once: its hits are still served from lines
that other queues allocated. Hits, merges and allocations update the age
matrix as above whatever the snapshot says, so one queue's use of a way ages
the ways of every other queue. A line is never moved when a mask changes: a
line outside its queue's new mask stays, and hits, until a miss of a queue
that may allocate there evicts it or an invalidate clears it.

For example, queue 0 with WAYS 0xF0 and queue 1 with WAYS 0x0F share the
cache without evicting each other's lines. With queue 0 at 0xFF and queue 1
at 0x0F, a miss of queue 0 takes the least recently used of all eight ways,
and a miss of queue 1 the least recently used of ways 0 to 3.

Hit and miss counters
~~~~~~~~~~~~~~~~~~~~~

CACHE_HIT[q] and CACHE_MISS[q] count the demand lookups of queue q's jobs.
Every sector that a job reads is counted exactly once, when the lookup is
decided for the last time:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Outcome of the lookup
     - Counted in
   * - hit on a line whose fill has landed
     - CACHE_HIT
   * - merge into a line that is filling (whichever queue allocated it)
     - CACHE_MISS
   * - allocation of a victim way
     - CACHE_MISS
   * - bypass: no candidate, WAYS zero, or a tag word with a double error
     - CACHE_MISS
   * - a lookup that goes round again
     - not counted until it is decided
   * - a hit whose data word has a double error
     - CACHE_HIT, and its second read of the sector is not counted

So over jobs that each read every sector of their rows, CACHE_HIT plus
CACHE_MISS of the queue grows by the number of sectors of the rows read
(an out-of-range or skipped index reads no row, and an INT8 row of 136 bytes
reads two or three sectors as it lies). Whether a given lookup hits or misses
depends on timing, because a line read by one bag may still be filling when
the next bag looks it up. A lookup reaches the counter two cycles after it
is decided and before its sector's data leaves the cache, so every lookup of
a job is counted when its completion record is written, and a write that
clears a counter can be followed by the counts of lookups decided in the two
cycles before it. A queue reset leaves the counters as they are.

Where lookups meet
~~~~~~~~~~~~~~~~~~

* Two lookups of one set are never decided in the same cycle, since one bank
  holds the set and decides one lookup a cycle. Each is decided on the set as
  the earlier one left it: a way that the earlier lookup allocated is filling
  and is no candidate for the later one. Lookups enter a bank in the order
  nh_agen issues them, which follows token order across jobs, but a lookup
  that goes round again enters behind younger ones, so between two jobs the
  order of their lookups to one set is free. Queue 0 with WAYS 0xF0 and queue
  1 with WAYS 0x0F that miss in one set back to back each allocate in their
  own ways, in either order.
* A lookup of a sector that another lookup has just allocated, in a way
  outside the later lookup's own snapshot, merges into that read (or hits, if
  it has landed) and counts as a miss (or hit) for its own queue. The mask is
  consulted for victims only.
* A CACHE_WAYS write while a job of the queue runs leaves that job's lookups
  on its snapshot to the end. The next job of the queue that is dispatched
  after the write response uses the new value.
* A miss of a queue with WAYS zero that meets a line of its sector filling
  for another queue merges, as any lookup does.

Prefetch hints
--------------

A PREFETCH command (OPCODE 4, see `Prefetch command`_) names a table and a
list of COUNT row numbers. It asks the engine to bring those rows' sectors
into the row cache for jobs that follow, in any queue. It delivers no data,
writes no output and never delays a job: its lookups use only the bank
cycles that demand lookups leave idle.

Hand-off
~~~~~~~~

A PREFETCH that passes its dispatch checks takes a snapshot of its table
descriptor and of its queue's CACHE_WAYS, exactly as a job does (see
`Partitions`_), and is handed off to the prefetch unit. Its completion record
(STATUS OK, OPCODE 4, REASON zero, every count zero, INDEX and BAG zero) is
written after hand-off, in ring order with the queue's other records: after
the records of the queue's earlier entries and before those of its later
ones. A PREFETCH counts among the four entries in flight from its dispatch
until that record is written, like a job. Hand-off never waits for the
prefetch unit, so the queue's next entry is dispatched as if the PREFETCH
were a job that completes at once. Nothing that happens to the command after
hand-off changes its completion record or writes a second one.

The prefetch unit holds at most one pending command per queue and one
running command. A command handed off by queue q replaces queue q's pending
command, and also drops queue q's running command if there is one, because
the newer hints are the ones that matter. Commands run one at a time, in the
order of their hand-off (a replacement takes its place behind every command
handed off before it). A PREFETCH with COUNT zero looks up nothing, so it
serves to cancel its queue's earlier command.

A command is finished when every one of its COUNT rows has been looked up,
skipped or dropped, and every list read and sector read that it started has
ended (with data, an error or retirement). Only then does the next command
start. A dropped running command issues nothing more but stays the running
command until its reads have ended, so every record of a failed read names
the command that made the read. ``STATUS.PF_BUSY`` reads 1 while the unit
holds a pending or running command, a dropped one included.

Rows
~~~~

The list holds COUNT elements of 4 bytes (int32) or, with IDX64, 8 bytes
(int64), starting at LIST. Element k is at list position k. The unit reads
the list over the control master in order, in reads of whole 32-byte beats
that hold list elements, and sends at most one row a cycle to the address
generator. It sends a row only while the count of free MSHRs, which is two
cycles old, is at least 64 plus the row's own sectors (counted as if the row
were in range) plus every counted sector of the command's earlier rows. Each
sector of an in-range row is counted from the cycle in which the row is sent
until the third cycle after its lookup is decided, or until a drop keeps it
out of the banks. With no demand traffic the unit therefore waits for MSHRs
instead of sending rows whose lookups cannot allocate.

A row number r is in range when it is not negative and r <= LAST_ROW of the
snapshot. An out-of-range row (a negative int32 or int64 value, or one above
LAST_ROW) is skipped: it reads nothing, counts in PF_SKIPPED and writes an
INDEX_SKIPPED record with the command's QUEUE, JOB_TAG and TABLE, BAG zero
and INDEX its list position k. An in-range row is looked up: it counts in
PF_ROWS, and each 64-byte sector that its bytes [BASE + r x STRIDE, BASE + r
x STRIDE + row size) overlap is one hint lookup, in address order. A hint
lookup takes no gather-buffer slot and no row metadata.

Hint lookups enter a bank only in a cycle in which nothing else enters it
(a demand lookup, a lookup going round again, an invalidate step or an error
recovery step), so demand keeps first claim on every bank. A hint lookup is
decided once, on the set as the lookups before it left it:

* The sector is valid, whether its fill has landed or not: it is present.
  The way becomes the most recently used, as for a hit. The lookup reads no
  data and joins no read. It counts in PF_PRESENT.
* Otherwise it is a miss. It allocates a victim way under the snapshot's
  CACHE_WAYS by the rule of `Partitions`_ and an MSHR with no waiter, and its
  read goes out on a read port like any other row read. It counts in
  PF_FETCHED. It does so when an allowed way qualifies and, counting every
  allocation decided before it, at least 65 MSHRs are free, so that at least
  64 stay free for demand. Otherwise the lookup is dropped: it changes no
  tag and no age and counts in PF_DROPPED. Because the unit sends rows as
  above, the count falls below 65 for a hint only when demand misses, or
  the refetch of a data-word double error, took MSHRs after its row was
  sent. Only then can a hint be dropped with 65 or more free, in three
  cases: MSHRs freed in the two cycles before its decision are not counted
  yet, a hint decided in the other bank in the same cycle counts as an
  allocation whatever its outcome, and an MSHR that the bank holds for a
  refetch counts as taken. A hint is also dropped, whatever the count, while
  MSHR allocation is held because a read port has too many reads waiting
  for its AR (`Read ports and a blocked AR channel`_), which needs a port
  whose AR takes reads more slowly than they are given to it. A demand miss
  decided in the same cycle as a hint counts as after it, since demand may
  take the reserve. A hint never bypasses, never goes round again and never
  waits for an MSHR.
* A tag word with a double error is handled as for a demand lookup (recorded,
  the way written back invalid) and the lookup then follows the miss rule.
  A hint reads no data word, so it never finds a data-word error. An LRU word
  with a double error is handled as for a demand lookup.

Demand misses may use all 256 MSHRs. A demand lookup that finds a line
filling for a hint merges into its read as into any other, counts as a miss
of its own queue (see `Hit and miss counters`_) and gets the read's data or
error. Hint lookups are not counted in CACHE_HIT or CACHE_MISS.

When a hint's read lands OKAY, its data is written into the line as for any
fill and the MSHR is freed. When it ends in SLVERR, DECERR or retirement by
the watchdog, the line is cleared as for any failed fill, and because no bag
carries the fault the read writes one record of its own: ROW_SLVERR,
ROW_DECERR or ROW_TIMEOUT with the running command's QUEUE, JOB_TAG and
TABLE, BAG zero and INDEX the sector's byte address. Every demand row merged
into the read poisons its bag and writes its record as usual, in addition.
A late response to a hint read is dropped and counted as LATE_RESPONSE as on
any read.

Drops
~~~~~

A dropped command sends no more rows. Its rows not yet looked up or skipped
count in PF_ROWS_DROPPED (for a pending command, all COUNT of them), and the
sectors of a looked-up row that had not yet entered a bank count in
PF_DROPPED. Lookups already in a bank are decided and their reads run to
their end, filling the cache. A drop writes no record and no completion.
These drop a command:

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Cause
     - Commands dropped
   * - ABORT or RESET of queue q
     - queue q's pending and running command, and one being dispatched in
       the cycle of the write
   * - hand-off of a newer command of queue q
     - queue q's pending and running command
   * - a write of queue q's CACHE_WAYS
     - every command of queue q whose snapshot was taken before the write
   * - a TD_COMMIT of table t (with or without DISABLE)
     - every command on table t whose snapshot was taken before the commit
   * - a list read that ends in SLVERR or DECERR
     - that command, with one CSR_READ record
   * - a list read retired by the watchdog
     - that command, with one CSR_TIMEOUT record

A drop by a register write reaches the prefetch unit at most two cycles after
the cycle in which the write is accepted on W, and the write's response is
not sent before then. From the cycle after, no row of the dropped command
is sent and no sector of it enters a bank. A command dispatched between the
write and its response that took the old mask or descriptor is dropped at
hand-off, all its rows counted in PF_ROWS_DROPPED. So from the cycle after
the write response, no hint lookup made under the old mask or of the old
descriptor enters a bank, and no read of the old region starts later than
the lookups already in a bank's pipeline (which allocate within 8 cycles of
entering). Pause does not affect a handed-off command. A queue reset does not
wait for the prefetch unit: a failed read of a command dropped by the reset
still writes its record naming that queue and JOB_TAG, so such a record can
follow the queue's reset.

A list read error record has REASON CSR_READ or CSR_TIMEOUT, the command's
QUEUE, JOB_TAG and TABLE, BAG zero, and INDEX the list position of the first
element of the failed read (0 for the first read). Rows of the failed read
are not used, so the rows of earlier reads are looked up or skipped and the
rest are dropped. When several list reads of one command fail, only the
first to end writes a record; the others are counted in neither ERR_COUNT nor
the log. The list is held in flops, so it has no uncorrectable word.

Prefetch counters
~~~~~~~~~~~~~~~~~

The counters are global, for all queues, and follow the rules of the other
counters (32 bits, wrapping, cleared by a write).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Counts
   * - PF_ROWS
     - rows looked up (in range, sent to the lookup)
   * - PF_SKIPPED
     - rows skipped as out of range
   * - PF_ROWS_DROPPED
     - rows of dropped commands neither looked up nor skipped
   * - PF_PRESENT
     - hint lookups that found their sector valid
   * - PF_FETCHED
     - hint lookups that allocated and read their sector
   * - PF_DROPPED
     - hint lookups dropped at the bank, and sectors of looked-up rows that
       a drop kept from entering a bank

Once a command has finished, its rows satisfy looked up + skipped + dropped
= COUNT, and the sectors of its looked-up rows equal PF_PRESENT + PF_FETCHED
+ PF_DROPPED of that command. Each event reaches its counter at most four
cycles after it happens. Rows dropped in one cycle (by a drop that takes
several commands at once) reach PF_ROWS_DROPPED at 65,535 at most a cycle,
so a larger drop takes a cycle more for each 65,536 rows. PF_BUSY stays 1
until every count has reached its counter, so when PF_BUSY reads 0 every
finished command's counts are in the counters.

Where hints meet
~~~~~~~~~~~~~~~~

* A hint lookup and a demand lookup of one sector never enter a bank in the
  same cycle. When the demand lookup is decided first and misses, the hint
  finds the line valid and filling and is present. When the hint is decided
  first and allocates, the demand lookup merges into its read. Either way
  the sector is read from memory once.
* A demand lookup that merges into a hint's read in the cycle in which the
  read's data lands either joins the read and gets its data or goes round
  again and hits the filled line. Which one is free; the sector is not read
  again and the lookup counts as a miss only when it joined the read.
* A hint miss and a demand miss of one set are decided one after the other,
  each on the set as the earlier left it, so a way allocated by one is no
  candidate for the other. Which is first is free.
* An invalidate (range or all) clears every line in its range, whether a
  hint allocated it and whether it is filling. A hint read that lands after
  the invalidate has cleared its line does not make the line valid. After
  the invalidate has completed, every lookup in its range, a hint's
  included, reads memory again, so a job that follows reads the host's
  updated rows.
* Hints of different commands never meet, since one command runs at a time.

Training
--------

An UPDATE job (OPCODE 5) applies one row-wise Adagrad step to a set of rows of
one table, the trained table, from the gradients of the pooled outputs that
the dense engine has written to memory. The gradient of a trained row is
itself a pooled sum, of gradient rows instead of table rows, so the job runs
through the same gather and pooling path as a forward job. Training is chosen
per job. Forward jobs and PREFETCH commands of other queues run beside it.

Update job
~~~~~~~~~~

The UPDATE entry uses the job descriptor's words where the meaning carries
over:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - OPCODE: 5
   * - 0
     - [13:8]
     - TABLE: the trained table
   * - 0
     - [17:16]
     - POOL: 0 sum, 1 weighted sum of the gradient rows
   * - 0
     - [21]
     - IDX64: ROWS, the offsets and CONTRIB are int64 (else int32)
   * - 0
     - [22]
     - SKIP: out-of-range contributions are skipped (else they poison the
       entry's gradient)
   * - 0
     - [23]
     - HAS_WEIGHTS
   * - 0
     - [24]
     - DELTA: must be zero
   * - 1
     - [15:0]
     - JOB_TAG
   * - 1
     - [31:16]
     - ENTRIES: number of list entries U, 0 to 65,535
   * - 2, 3
     - [47:0]
     - OFFSETS: address of U + 1 offsets into CONTRIB
   * - 4, 5
     - [47:0]
     - CONTRIB: address of the contribution list (gradient row numbers)
   * - 6, 7
     - [47:0]
     - WEIGHTS: address of the FP32 weights, one per contribution
   * - 8, 9
     - [47:0]
     - GRAD: address of gradient row 0
   * - 10
     - [15:0]
     - GRAD_STRIDE: bytes between gradient rows
   * - 11
     - [31:0]
     - GRAD_ROWS: number of gradient rows B, unsigned
   * - 12, 13
     - [47:0]
     - ROWS: address of the U row numbers of the trained table
   * - 14
     - [31:0]
     - LR: learning rate, FP32
   * - 15
     - [31:0]
     - EPS, FP32

OUT_FMT, DEST and CODE_W are ignored and bits that the table does not list
must be written as zero. The list has U entries. Entry u names the trained
row r = ROWS[u] and its contributions, positions OFFSETS[u] to
OFFSETS[u+1] - 1 of CONTRIB. The offsets follow `Offsets and indices`_ with
U in place of B, and the weight of position k is at WEIGHTS + 4k. Gradient
row c holds D FP32 elements at GRAD + c x GRAD_STRIDE, where D is the trained
table's DIM.

The trained table must have FORMAT FP32 and a STRIDE of at least 4D + 4. Row r
keeps its momentum m as the FP32 word at byte 4D of the row, after the D
elements. Forward jobs on the table read only the elements.

An UPDATE is checked at dispatch in this order, and the first check that
fails gives the reason:

1. BAD_FIELD when POOL is mean or max, DELTA is set, OFFSETS, CONTRIB or ROWS
   is not a multiple of the element size (4 or 8), POOL is weighted sum and
   WEIGHTS is not a multiple of 4, or GRAD or GRAD_STRIDE is not a multiple
   of 4.
2. NO_WEIGHTS when POOL is weighted sum without HAS_WEIGHTS.
3. TABLE_INVALID or TABLE_ECC when the table cannot be used, then TABLE_BAD
   when the table is marked bad (see `Trained table marked bad`_).
4. BAD_FIELD when FORMAT is not FP32, STRIDE is less than 4D + 4,
   GRAD_STRIDE is less than 4D, GRAD + B x GRAD_STRIDE is past 2^48, or
   base + LAST_ROW x STRIDE + 4D + 4 is past 2^48.

A rejected UPDATE reads nothing past its descriptor and writes no row. An
UPDATE with U = 0 reads no offsets, writes no row and completes OK once both
of its walks have run.

Row list and contributions
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first pass reads ROWS whole beside the offsets, and checks both before
any row is read. The offsets are checked as in `Offsets and indices`_. Each
row number, a signed integer of the list's width, is checked in list order:

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Check
     - Reason
     - Recorded position
   * - ROWS[u] < 0 or ROWS[u] > LAST_ROW
     - ROWS_BAD
     - u
   * - u > 0 and ROWS[u] <= ROWS[u-1]
     - ROWS_BAD
     - u

A failure rejects the job as malformed offsets do, with INDEX the first
failing position. When an offsets check and a row check both fail, the
lower position is recorded, and at the same position the offsets check.

The second pass does not check ROWS again. Software must not change ROWS,
the offsets or CONTRIB while the UPDATE runs. A row number that changed
between the passes is used as the second pass reads it, and one outside the
table poisons W(u) with INDEX_OOR (ROW_BAG set), so that entry writes no row.

A contribution c is out of range when c < 0 or c >= B, so with B = 0 every
contribution is out of range. An out-of-range contribution is skipped (SKIP
set), counted in SKIPPED with an INDEX_SKIPPED record, or it poisons the
entry's gradient with an INDEX_OOR record (SKIP clear). Either record has
INDEX c, BAG u and ROW_BAG clear.

Update step
~~~~~~~~~~~

For entry u, with r = ROWS[u], w the D elements of row r and m its momentum,
the new row is computed as follows. Every operation rounds to nearest even
and follows `Numerics`_ for NaNs, infinities, zeros and subnormals.

1. G is the pooled sum (POOL sum) or weighted sum (POOL weighted sum) of the
   gradient rows GRAD[c] of the entry's contributions in position order,
   computed exactly as a forward bag is pooled. An entry with no contribution,
   or whose contributions were all skipped, has G = +0 in every element.
2. S is the sum of the D squares G[k] x G[k], each square rounded to FP32,
   added in a balanced binary tree over 512 leaves with G[k] x G[k] at leaf k
   and +0 at leaves D to 511. At every level, node i is the sum of nodes 2i
   and 2i + 1 of the level below. A square is never -0, so the padding
   changes no result.
3. g is the mean of S with n = D, as defined for mean pooling in
   `Numerics`_, so g = S / D correctly rounded when D is a power of two.
4. m' = m + g, d = sqrt(m') correctly rounded, e = d + EPS, and mult = LR / e
   correctly rounded.
5. w'[k] = fma(-mult, G[k], w[k]) with one rounding, for every k.

The row is written back as D + 1 words, w'[0] to w'[D-1] and then m', over
its bytes 0 to 4D + 3. Bytes of the row past 4D + 3 are not written. A NaN
result is written as 0x7FC00000.

Examples, FP32 values given as bits where they are not exact decimals:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Inputs
     - Steps
   * - D = 4, G = (1, 2, 2, 4), w = (1, 1, 1, 1), m = 0, LR = 0.5,
       EPS = 0
     - S = 25, g = 6.25, m' = 6.25, d = 2.5, mult = 0.2 (0x3E4CCCCD),
       w' = (0x3F4CCCCD, 0x3F19999A, 0x3F19999A, 0x3E4CCCCC)
   * - D = 12, every G[k] = 1, every w[k] = 0.25, m = 2, LR = 0.1
       (0x3DCCCCCD), EPS = 1e-8 (0x322BCC77)
     - S = 12, g = 1 (the mean with n = 12 is exact here), m' = 3,
       d = 0x3FDDB3D7, e = d (EPS is below half an ulp of d),
       mult = 0x3D6C7B91, every w'[k] = 0x3E44E11C
   * - D = 4, no contribution (G = +0), every w[k] = 1, m = 0, LR = 0.01,
       EPS = 0
     - S = g = m' = d = e = +0, mult = +infinity, every
       w'[k] = fma(-infinity, +0, 1) = 0x7FC00000, m' = +0. The same entry
       with m = 1 gives mult = 0.01 and w' = w.
   * - D = 4, G = (NaN, 1, 1, 1), every w[k] = 1, m = 0, LR = 0.5, EPS = 0
     - S, g, m', d, e and mult are 0x7FC00000, and so is every w'[k]
   * - D = 4, every G[k] = 1, w = (+infinity, 1, -0, 3), m = 1, LR = 1,
       EPS = 0
     - S = 4, g = 1, m' = 2, d = 0x3FB504F3, mult = 0x3F3504F3, w' = (+infinity,
       0x3E95F61A, 0xBF3504F3, 0x4012BEC3)
   * - D = 4, every G[k] = 2^-70, every w[k] = 2^-126, m = 0, LR = 2^-20,
       EPS = 0
     - each square is 2^-140 (subnormal), S = 2^-138 (0x00000800),
       g = 2^-140 (0x00000200), d = 2^-70, mult = 2^50, every
       w'[k] = 0xB5800000 (-2^-20, the tie-free sum rounded once)
   * - D = 4, every G[k] = 1, every w[k] = 2^-130, m = 0, LR = 2^-140,
       EPS = 0
     - m' = d = 1, mult = 2^-140 (0x00000200), every w'[k] = 0x0007FE00, a
       subnormal result

Entries, gradient bags and row bags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second pass reads the offsets and ROWS again, one entry at a time in
list order, as it reads a delta job's bases. For entry u it opens two bags in
the window of `Early end of a job`_: the gradient bag G(u), whose rows are the
gradient rows of the contributions, and then the row bag W(u), whose one row
is the trained row r. Both follow the window's rules. Records, counts and
the completion record name a bag of an UPDATE by its entry number u in BAG,
and an error record of W(u) sets ROW_BAG (ELOG_HEAD1 bit 22). Row reads of
G(u) use the queue's CACHE_WAYS. The sectors of W(u), the row's D elements
and its momentum word, are looked up with no way allowed: a hit is read, a
filling line is merged into, and a miss is read as a bypass and allocates
nothing. Both count in CACHE_HIT and CACHE_MISS like any demand lookup.

A read error, timeout or uncorrectable gather buffer word on a row of G(u)
or W(u) is recorded as for a forward row, with INDEX c for a gradient row and
r for the trained row. An uncorrectable accumulator word of either bag gives
ACC_ECC, and so does an uncorrectable word of the update buffer (RAM 9), with
BAG u and ROW_BAG set for a word of W(u). An entry whose G(u) or W(u) is
poisoned, or whose update buffer word was uncorrectable, writes no row. The
entry is still counted in ENTRIES_OUT and also in ROWS_NOT_WRITTEN.

Row writes go to the output write master at base + r x STRIDE, 4D + 4 bytes,
in INCR bursts of 64-byte beats split at 4 KiB, with ``wstrb`` set on exactly
those bytes, in entry order. Write responses may return in any order. An
UPDATE never uses the output stream.

Walks and barriers
~~~~~~~~~~~~~~~~~~

An UPDATE is dispatched only when none of its queue's jobs is in flight and
no other UPDATE is in flight in any queue, and its queue's next entry is
dispatched only after its completion record has been written. Jobs and
commands of other queues are dispatched beside it as usual, within the four
jobs in flight.

Two invalidate walks keep the cache coherent with the job's reads and writes.
Each follows the rules of the invalidate-range command, so every cached
sector that overlaps its range is invalidated at any alignment, and each
holds every queue's lookups while it runs.

* The start walk, over [GRAD, GRAD + B x GRAD_STRIDE), runs after dispatch
  and before the job's first row is looked up, so the job reads the
  gradients that memory holds at its dispatch. With B = 0 the range is empty
  and invalidates nothing.
* The end walk, over [base, base + LAST_ROW x STRIDE + 4D + 4), runs once
  every row write of the job has been answered or retired, and the
  completion record is written after it. A job rejected at dispatch runs
  neither walk. Every other UPDATE, rejected in its first pass, ended early
  or complete, runs both.

A forward job or hint of another queue that reads a trained row while the
UPDATE runs sees the old or the new row, and a row read then can mix old and
new sectors. Once the completion record has been written, every lookup sees
the new rows.

Trained table marked bad
~~~~~~~~~~~~~~~~~~~~~~~~

A row write answered with SLVERR or DECERR, or retired by the output
watchdog, makes the job ERROR as any output write error does, and marks the
trained table bad before the completion record is written. A retired write
can still land later and undo a later step, so from then on every job,
UPDATE and PREFETCH dispatched to that table, in any queue, is rejected with
TABLE_BAD until software has repaired the rows and committed the table's
descriptor again. Any TD_COMMIT of the table, valid, invalid or with DISABLE,
clears the mark. TD_BAD_LO and TD_BAD_HI show the marks. A job already
dispatched to the table runs on.

Counts and records
~~~~~~~~~~~~~~~~~~

The completion record of an UPDATE uses the job's fields with these
meanings:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - word 2 [15:0]
     - ENTRIES_OUT: entries that reached the output, whether their row was
       written or not (k of `Early end of a job`_)
   * - word 2 [31:16]
     - ROWS_NOT_WRITTEN: entries among them whose row was not written
   * - SKIPPED
     - contributions skipped as out of range
   * - BAG, word 6 [16]
     - the entry u of the first error and ROW_BAG, set when that error was
       recorded for W(u) or a row write

Rows written are ENTRIES_OUT - ROWS_NOT_WRITTEN, a row whose write failed
included. STATUS follows the rules of a job, an entry that writes no row
counting as a poisoned bag. The first error of an ERROR job is the first
cause of the lowest entry that wrote no row, taken from G(u) before W(u) and
from either before its update buffer word, or else the first failed row
write.

Early end of an update
~~~~~~~~~~~~~~~~~~~~~~

An UPDATE ends early for the causes of `Early end of a job`_, a failed or
retired ROWS read or an uncorrectable ROWS word in the second pass counting
as a base read. It ends only on an entry boundary: when G(u) is open and
W(u) is not, W(u) is still output, poisoned with no row, so every entry that
reached the output has both bags. An entry has opened when G(u) opens and
closed when W(u) closes. With j the first entry that had not closed and k the
first that had not opened, entries 0 to j-1 are as in a full run and j to
k-1 write no row, with 0 <= j <= k <= U and k - j <= 9. The bounds of
`Early end of a job`_ hold with entries in place of bags and ROWS positions
in place of base positions. An abort counts only while an entry of the job
has not yet closed.

Rows already issued for the entries that write no row are still read, with
their records. The end walk runs once every row write issued before the
early end has been answered or retired, and the completion record follows
it. A queue reset in mid-UPDATE ends the job in the same way, and the reset
completes only after the job's end walk.

Where requests meet
~~~~~~~~~~~~~~~~~~~

* A row bag and another queue's lookup of the same sector can merge into one
  read in either direction. The other queue's lookup may then allocate the
  line with the old data, which the end walk clears.
* Two entries whose rows share a sector (STRIDE = 4D + 4) each read and
  write only their own row's bytes, so the order of their reads and writes
  is free.
* A forward job's miss to the gradient region that is filling when the
  start walk runs has its line cleared by the walk: the fill still answers
  its own waiters and leaves the line invalid, and the UPDATE's gradient
  lookups read memory again.
* A hint fill of the trained table that is outstanding when the end walk runs
  ends in an invalid line.
* Which of an UPDATE in one queue and a forward job in another reads a
  gradient or trained row first is free while both run.

Ordering
--------

* Jobs of one queue complete in ring order, and their outputs leave in job
  order and, within a job, in bag order. The order between queues is free.
* Every bag yields exactly one output (possibly poisoned), except bags of a
  job ended early that were not yet opened (see `Errors`_).
* Output bits never depend on memory timing: rows are pooled in index order
  whatever order the reads return in.
* The completion record of a job is written after its last stream beat has
  been accepted and every write response of its rows has arrived. A record is
  never written ahead of an earlier job's record of the same queue.
* An invalidate command waits until every earlier job of its queue has
  completed, then invalidates, then writes its completion record. Only then
  is the queue's next job dispatched. Jobs of other queues keep running, and
  whether their reads see data from before or after the host's update is
  free.
* Several requests for one sector may be merged into one read. Every one of
  them then receives the data of that read. The cache holds only data read
  from memory, never data the engine wrote, so the host must invalidate the
  cache after changing a table that has been read.
* A table descriptor commit affects jobs dispatched after it.
* An UPDATE waits until every earlier job of its queue has completed and no
  other UPDATE is in flight, and its queue's next job waits for its
  completion record. Its rows are written in entry order, its completion
  record follows its end walk, and every lookup made after that record sees
  the new rows (see `Walks and barriers`_).
* A PREFETCH's completion record is written in ring order with its queue's
  other records, at hand-off. Its lookups are ordered with no job's: a job
  dispatched after it may read rows before the command has looked them up.
* Read responses may return in any order, on either port.

Errors
------

Every error increments ERR_COUNT of its reason and writes one error record
into the log, except LATE_RESPONSE, which is counted only. A full log drops
the record (see below). Corrected single-bit errors increment ECC_SINGLE of
their RAM and write no record.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Event
     - Reason
     - Action
   * - single-bit error in any RAM
     - (none)
     - corrected; ECC_SINGLE counts it (see `Corrected errors`_)
   * - descriptor fetch SLVERR or DECERR
     - RING_READ
     - job REJECTED; the ring advances
   * - descriptor fetch timeout
     - RING_TIMEOUT
     - job REJECTED
   * - bad descriptor field
     - BAD_FIELD, NO_WEIGHTS
     - job REJECTED at dispatch
   * - table valid bit clear
     - TABLE_INVALID
     - job REJECTED at dispatch
   * - table marked bad by a failed row write of an UPDATE
     - TABLE_BAD
     - job, UPDATE or PREFETCH REJECTED at dispatch until the descriptor is
       committed again
   * - UPDATE row list not strictly increasing or out of range
     - ROWS_BAD
     - UPDATE REJECTED before any row is read
   * - uncorrectable descriptor RAM word
     - TABLE_ECC
     - job REJECTED, table valid bit cleared until the next commit
   * - malformed offsets
     - OFFSET_RANGE, OFFSET_ORDER, BAG_TOO_LONG
     - job REJECTED before any output; the next job runs
   * - offset, base, index or weight read SLVERR or DECERR
     - CSR_READ
     - job REJECTED (see `Early end of a job`_)
   * - offset, base, index or weight read retired by the watchdog
     - CSR_TIMEOUT
     - job REJECTED (see `Early end of a job`_)
   * - uncorrectable offset, base, index or weight buffer word
     - CSR_ECC
     - job REJECTED (see `Early end of a job`_)
   * - out-of-range index, SKIP clear
     - INDEX_OOR
     - bag poisoned
   * - out-of-range index, SKIP set
     - INDEX_SKIPPED
     - index skipped and counted
   * - row read SLVERR, DECERR or timeout
     - ROW_SLVERR, ROW_DECERR, ROW_TIMEOUT
     - every bag with a row in that sector is poisoned; one record per
       failed row
   * - hint read SLVERR, DECERR or timeout
     - ROW_SLVERR, ROW_DECERR, ROW_TIMEOUT
     - one record for the read, and the bags of demand rows merged into it
       as above (see `Prefetch hints`_)
   * - PREFETCH list read SLVERR, DECERR or timeout
     - CSR_READ, CSR_TIMEOUT
     - the command dropped, one record, no second completion
   * - uncorrectable gather buffer word
     - ROB_ECC
     - the row's bag poisoned, one record per row
   * - uncorrectable row metadata word
     - META_ECC
     - the bag of the row poisoned, one record per word; the job runs on
   * - uncorrectable accumulator word
     - ACC_ECC
     - that bag poisoned, one record per uncorrectable word; the job runs on
   * - uncorrectable cache tag or data word
     - CACHE_TAG_ECC, CACHE_DATA_ECC
     - line invalidated, sector read again; no output changes; one record
       per word (see `Corrected errors`_)
   * - uncorrectable LRU word
     - LRU_ECC
     - that set's ages reset; no output changes; one record per word
   * - output write SLVERR, DECERR
     - OUT_WRITE
     - job completes ERROR; an UPDATE also marks its table bad
   * - output write timeout
     - OUT_TIMEOUT
     - job completes ERROR; an UPDATE also marks its table bad
   * - completion write error or timeout
     - CPL_WRITE
     - the record counts as written
   * - abort
     - ABORTED
     - see `Pause, abort and queue reset`_
   * - response after its transaction was retired
     - LATE_RESPONSE
     - dropped and counted, no record

A row read error poisons a bag once however many of its rows failed, and the
record count is one per failed row (a row with several failed sectors gives
one record, with the reason of its lowest-addressed failed sector). Rows of a
bag that is already poisoned are still read, and each failed one gives its
record. Merging never changes the number of records. Weights are read only
under weighted sum, whatever HAS_WEIGHTS says. After an invalidate has
completed, every lookup in its range reads memory again.

The error log is a queue of 32 records, and ELOG_POP removes the oldest.
The order in which records arrive is free, between jobs that run at once and
between the records of one job, except for these groups, each of which
arrives in its own order:

* Rejections at dispatch (RING_READ, RING_TIMEOUT, BAD_FIELD, NO_WEIGHTS,
  TABLE_INVALID, TABLE_ECC, TABLE_BAD) arrive in dispatch order, so those of one queue
  are in ring order.
* The INDEX_OOR and INDEX_SKIPPED records of one bag arrive in index order.
* The ROW_SLVERR, ROW_DECERR, ROW_TIMEOUT and ROB_ECC records of one bag
  arrive in index order.

A record that arrives while the log holds 32, with no pop in that cycle, is
dropped and counted in ELOG_OVERFLOW. Its reason is still counted in
ERR_COUNT. While nothing is popped the log therefore keeps the records that
arrive until it is full and drops the rest. For example, when N records are
caused after the log was last empty and nothing is popped until all of them
have arrived, the log holds min(N, 32) of them and ELOG_OVERFLOW has grown by
the rest. Each held record matches one of the N, none is held more often than
it was caused, and of each group above (one queue's rejections at dispatch,
one bag's index records, one bag's row records) the log holds the first ones
in that group's order.

An uncorrectable cache word costs the lookup that finds it one memory read.
A tag word with a double error is found when the lookup is decided, and the
lookup then reads its sector as a bypass miss while the set is written back
with that way invalid. A data word with a double error is found two cycles
later, as the hit's data leaves the data RAM and is decoded.
Its read is then normally placed on a read port in the next cycle, when the
read of a miss decided with the lookup would be placed there, and the sector
takes the bank's next free MSHR in that cycle. When another lookup of the
bank takes that MSHR first, or no read port can take the read at once, the
read follows one or more cycles later. It does not go round the lookup
pipeline again, and the line
is invalidated by an operation that follows through the pipeline. In both cases the sector is
read as a bypass miss and is not kept, so the next lookup of it misses once
more and fills the line. Hits of the sector decided before the line is
invalidated read the same word, and each reads the sector again in the same
way, but only the first one is logged and counted.

Corrected errors
~~~~~~~~~~~~~~~~

A single-bit error is corrected on every read, and whether it is counted again
on later reads depends on whether the word is written back. The table gives,
for one flipped bit in one word of each RAM, how often ECC_SINGLE of that RAM
counts it and what rewrites the word.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - RAM
     - Count
     - Rewritten by
   * - 0 table descriptors
     - once per job dispatch that looks the table up, until the word is
       rewritten
     - the next commit of that table
   * - 1 error log
     - once, when the record is read ahead to be shown in the registers
     - a later record in that entry
   * - 2 offset, index and weight buffer
     - index, code, weight and base beats once, on the first index, code,
       weight or base a bag takes from the beat. A stream beat of short bags
       counts once however many bags take positions from it, and a failed
       stream beat never counts. Offset beats once per read
       of the beat, by the offset check or by the bag opening.
     - the next burst landing in that entry
   * - 3 cache tag
     - once. The first operation of the lookup pipeline that reads the set
       writes the corrected word back, and operations already reading the set
       use that result instead of the RAM word.
     - that write-back
   * - 4 cache LRU
     - once, as for the tag RAM
     - that write-back
   * - 5 cache data
     - once. The first hit that corrects the word returns the corrected data
       and drops the line, hits of that sector already in flight are not
       counted, and the next lookup reads the sector from memory again.
     - the fill of the new read
   * - 6 gather buffer
     - once. Each slot is read once before it is released.
     - the next fill of the slot
   * - 7 accumulator
     - once. A row's read-modify-write writes the corrected word back, and the
       word read by the check pass before output is not counted again by the
       output pass.
     - the next row's write-back, or the next bag in that window slot
   * - 8 row metadata
     - once. Each row's word is read once.
     - the next row in that entry
   * - 9 update buffer
     - once. Each beat is read once.
     - the next beat in that entry

A bank of the cache drops at most two lines at a time for corrected and
uncorrectable data words together, each for about ten cycles. A data word with
an error in a third line of the same bank found in that time is counted, and
logged if it is uncorrectable, on each read until one of its reads finds room,
which then drops the line. This takes words with errors in three lines of one
bank, so one injected error at a time always counts once. A word with errors
in several 64-bit granules counts once per corrected granule in the
accumulator and once per word elsewhere. The cache tag RAM keeps one word per set, with
the tags of its eight ways in granules of their own, so a set with a corrected
way and an uncorrectable way counts once in each counter.

The next table gives, for one word with a double error, how often ECC_DOUBLE
of its RAM counts it. Each count goes with the action and the record given in
`Errors`_. A word that is never read is not counted, and a word with double
errors in several granules counts once.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - RAM
     - ECC_DOUBLE count
   * - 0 table descriptors
     - once. The lookup that finds the word clears the table's valid bit, so
       later dispatches of the table are rejected with TABLE_INVALID without
       reading the word until the next commit of that table rewrites it.
   * - 1 error log
     - once, when the record is read ahead. The record is shown with
       ELOG_HEAD1.ECC set.
   * - 2 offset, index and weight buffer
     - once. The read that finds the word (the offset check or the bag
       opening for an offset beat, the first base, index, code or weight a
       bag takes from its beat) ends the job with CSR_ECC, and reads of the
       same beat already under way are not counted. A bad base word counts
       once however many bag openings read it, and a bad stream word once
       however many short bags take positions from it.
   * - 3 cache tag
     - once, with one record, however many lookups meet the word. The first
       operation of the lookup pipeline that reads the set writes it back with
       that way invalid, and operations already reading the set use that
       result instead of the RAM word.
   * - 4 cache LRU
     - once, with one record, as for the tag RAM (the set's ages reset)
   * - 5 cache data
     - once, with one record, however many hits meet the word, within the
       bound of two lines per bank given above. The first hit that finds the
       word drops the line, and hits of that sector already in flight read
       memory again with no record or count.
   * - 6 gather buffer
     - once. Each slot is read once before it is released.
   * - 7 accumulator
     - once if the word is read, and then with one ACC_ECC record. Only the
       bag's rows with data write the accumulator, one word per chunk, and a
       row whose read failed counts as one. Skipped, out-of-range and lost
       rows write nothing, and nothing is written before the bag's first row
       with data, which reads nothing. Each later such row reads the word of
       each chunk and writes a new one back. After the last row the check
       pass reads every word, unless the bag is already poisoned, and then
       the NaN row is output without reading. So an error in the bag's last
       write to a chunk is read, and counted, only when the bag is not
       poisoned at its close.
   * - 8 row metadata
     - once. Each row's word and each job's end word is read once.
   * - 9 update buffer
     - once. Each beat of an UPDATE entry's G(u) and W(u) is written once
       and read once. Every uncorrectable beat is counted, and each chunk
       with one gives one ACC_ECC record, of G(u) when the chunk's beats of
       both bags are uncorrectable.

The row metadata RAM holds the index, weight and poison state of each row the
engine issues, and of each marker it issues in place of a row (for an empty bag
or a poisoned one). Its word is written when the row is issued and read when
the row's data is pooled. An uncorrectable word loses the index and the weight,
so the row is left out of its bag and the bag is poisoned with META_ECC. The
job goes on and completes ERROR, unless another cause rejects or aborts it. The
first error of the job follows the rule of `Completion record`_, with the row
standing at its own place in the bag's index order. The record holds REASON
META_ECC, QUEUE, JOB_TAG, BAG (the row's bag) and TABLE, with INDEX zero. When
META_ECC is the job's first error, the completion record has INDEX zero and BAG
the bag. The row's sectors are still read, and a failed read of them writes its
row error record with INDEX zero as well. Each job also writes one word for its
end, which carries no row. An uncorrectable end word is counted in ECC_DOUBLE
and has no other effect.

An uncorrectable accumulator word poisons its bag with ACC_ECC, and the job
goes on as for META_ECC. The word holds the running result of every row of
the bag pooled so far, so no index names the error. The record holds REASON
ACC_ECC, QUEUE, JOB_TAG, BAG and TABLE, with INDEX zero, and when ACC_ECC is
the job's first error the completion record has INDEX zero and BAG the bag.

Early end of a job
~~~~~~~~~~~~~~~~~~

The engine reads a job's offsets twice. The first pass checks all of them, and
no bag of the job opens before it has finished. The second pass opens the bags
into a window, in bag order (a delta job reads each bag's base in this pass
too, and a bag opens only with its base), and the window prefetches each open bag's indices
and weights and issues its rows. A bag closes when its last row has been
issued, and bags close in bag order. The window holds at most 16 open bags, of
one job or of several.

A job that fails during the first pass (a failed or retired offsets read, an
uncorrectable offsets buffer word or malformed offsets) has opened no bag. It
is REJECTED and outputs nothing, so BAGS_OUT, BAGS_POISONED and SKIPPED are
zero. An abort during the first pass gives the same outcome with status
ABORTED.

A job that fails once its bags have started to open ends early. The causes
are:

* an index or weight read answered with SLVERR or DECERR (CSR_READ), or
  retired by the watchdog (CSR_TIMEOUT);
* an uncorrectable word read from the index or weight buffer (CSR_ECC);
* a failed or retired base read, or an uncorrectable base word, of a delta
  job;
* a failure of the second offsets pass: a failed or retired read, an
  uncorrectable offsets buffer word, or offsets that no longer pass the checks
  of `Offsets and indices`_ because memory changed between the passes (the
  reason is then the check's own);
* an abort (ABORTED), which counts only while a bag of the job has not yet
  closed.

At the early end, every bag of the job that has already closed is output as
usual, correct or poisoned by its own rows. Every bag of the job that is open
is output poisoned, and no later bag opens. So the outputs are bags 0 to k-1,
where bags 0 to j-1 are as in a full run and bags j to k-1 are poisoned. Here j
is the first bag that had not closed and k the first bag that had not opened,
with 0 <= j <= k <= B and k - j <= 16. Rows already issued for the poisoned
bags are still read, and their own errors (an out-of-range index, a failed row
read and so on) are recorded as usual. The completion record is written only
after every control read of the job has ended, with data, an error or
retirement. The other queues, and the next job of the same queue, run normally.

A job ends early once. A later failed control read or uncorrectable buffer
word of the same job writes no record and is not counted in ERR_COUNT.

Which bags were open depends on memory timing, but the error record narrows
it down. Its INDEX holds a position p in the job's arrays, where position k is
offset o[k], index or code k, the weight of position k, or base k. For a failed index or weight
refill of a long bag, the read was made for one bag F, and p is the position of the read's
first element that belongs to F. That is o[F] for the first read of the bag,
and the position of the first element of the read's first beat for a later
read (each read covers whole 32-byte beats). A stream read of short bags
follows the same rule, with F the bag that first takes a position from its
failed beats (see `Short bags`_). So o[F] <= p < o[F+1], and F is
found from p. The outputs allowed for each cause are:

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - Cause
     - INDEX of the record (p)
     - Outputs allowed
   * - index or weight read error or timeout
     - the first position of the read (of its failed beats for a stream
       read) in its bag F, as above
     - j <= F < k
   * - uncorrectable index or weight buffer word
     - the position of the first row of bag F that was read from the word
     - j <= F < k
   * - base read error or timeout
     - the first base position of the read (positions below 0 do not
       count)
     - k <= p
   * - uncorrectable base word
     - the first base position in the word
     - k <= p
   * - second offsets pass: failed or retired read
     - the position of the first offset of the read
     - k <= max(p - 1, 0)
   * - second offsets pass: uncorrectable offsets word
     - the position of the word's first offset in the array
     - k <= max(p - 1, 0)
   * - second offsets pass: malformed offsets
     - the offending position, as in `Offsets and indices`_
     - k <= max(p - 1, 0)
   * - abort
     - zero
     - j < B

Every outcome that meets these bounds is allowed, and no other. For example,
take 32-bit indices and bags of 10 indices each, so that bag 49 holds indices
490 to 499 and bag 50 holds 500 to 509. A lost read that starts at the beat of
indices 496 to 503 was either a later read of bag 49 (p = 496, F = 49) or the
first read of bag 50 (p = 500, F = 50). With p = 500 the job records
CSR_TIMEOUT, bags 0 to j-1 are correct for some j of at most 50, and the job
outputs k bags with 51 <= k <= j + 16, the ones from j on poisoned.

The completion record of a job ended early holds:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - STATUS
     - REJECTED, or ABORTED for an abort
   * - OPCODE, JOB_TAG
     - those of the descriptor
   * - REASON
     - the cause: CSR_READ, CSR_TIMEOUT, CSR_ECC (also for a base read or
       word), an offsets check reason, or ABORTED
   * - BAGS_OUT
     - k
   * - BAGS_POISONED
     - the poisoned bags among 0 to k-1, both those poisoned by their own rows
       and those poisoned by the early end
   * - SKIPPED
     - the indices skipped among the rows issued, at most the full job's count
   * - INDEX
     - p, as in the error record (zero for an abort)
   * - BAG
     - zero

The job's one error record for the cause holds REASON, QUEUE, JOB_TAG and
TABLE of the job, INDEX p (zero for an abort) and BAG zero. A rejection in the
first pass is recorded the same way, with p the position of the first offset
of the failed read, the first offset of the uncorrectable word, or the
offending position.

Offsets and bases are used one read at a time: no offset or base of a read is
checked or opens a bag before every beat of that read has arrived. A read that
fails therefore ends the job with its own error, and none of its offsets or
bases is used. For example, when the read of offsets 0 to 15 has malformed
offsets at position 3 and its second beat returns SLVERR, the job is rejected
with CSR_READ and p = 0. When malformed offsets of an earlier read and a
failed later read of the first pass meet, which of the two rejects the job is
free, because the check of the earlier read may still be under way when the
later read fails. With the bad offset at position 3 in a first read of offsets
0 to 127 and SLVERR on the read of offsets 128 on, the job is rejected either
with OFFSET_ORDER and p = 3 or with CSR_READ and p = 128.

Watchdogs and late responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each transaction on a master port has an age that starts when the engine
commits to it: a row read when its MSHR is allocated, a control read when it
takes a transaction slot, a write when its slot is taken. A transaction whose
age reaches its port's limit is retired as an error, whether or not it was
already presented on its address channel. An address already presented stays
presented, unchanged, until accepted, and its MSHR or slot is not given to
another transaction before that, whereas a transaction retired before its
address was presented is never presented, nor is the data of such a write
sent. A transaction is retired at an age of at least LIMIT and at most
LIMIT + 8 + the number of transactions of that port that expired before it. A
response that arrives while its transaction is younger than LIMIT is always
used, and a response that arrives in the cycle its transaction would be
retired wins.

Row reads are timed so that their retirement can be seen at the read ports.
The age of a row read starts again from zero in the first cycle its address is
on AR and again in the cycle after its AR handshake, and the read is retired
at an age of exactly LIMIT + 1, with LIMIT the limit of its port. Whether a
beat answers a read is decided in the cycle of its R handshake. Counting the
cycle of a handshake as the cycle in which valid and ready are both high,
this gives the following outcomes:

* A read whose address is first on AR in cycle P is retired unless AR accepts
  it in one of the cycles P to P + LIMIT. A read retired this way stays on AR
  until it is accepted, and the response to it is late.
* A read accepted by AR in cycle A takes the first beat with its ID on its own
  port whose R handshake is in one of the cycles A + 1 to A + LIMIT + 1. Its
  data or error goes to every waiter. If no such beat comes, the read is
  retired in cycle A + LIMIT + 2 (ROW_TIMEOUT), and a beat with its ID from
  then on is late.
* A read that waits behind a stalled AR and is never presented is retired at
  an age of LIMIT + 1 from its allocation and never appears on AR.

For example, with LIMIT 64 a read accepted in cycle 1,000 uses a beat
handshaked in cycle 1,065 and fails with ROW_TIMEOUT if its beat is
handshaked in cycle 1,066. A read port holds RREADY low only while two
beats wait in its input register, the first of them an answer behind a full
queue of two answers, or a late response while 255 late responses of the port
wait for the error port. The answer at the head of the queue leaves once it
has replayed its data or error to its waiters, one waiter a cycle (waiters
that join meanwhile included), and an OKAY answer has also passed its line to
the cache. An error answer or the record of a retired read takes no longer
than an OKAY answer, because its tag update (and a hint's error record) is
sent apart from the queue. So RREADY stays low no longer than the answers
ahead of the beat take to replay, plus two cycles, provided the ROB and the
cache take those writes. The read keeps ageing meanwhile, and only the cycle
of the handshake counts.

Retirement advances the generation of the transaction's ID (8 bits), except
for a control read retired before it was presented, which no response can
name. A response whose ID does not name a transaction waiting for it is
dropped and counted as LATE_RESPONSE, and the port keeps working. A late
control read counts once, on its last beat. On the read ports a response names
a read only on the port the read was issued on (see `Read ports and a blocked
AR channel`_). MSHRs and transaction slots are allocated in rotation, so an ID
is reused under the same generation only after 256 retirements of it, at least
256 x LIMIT cycles. A memory system must not return a response later than
that.

For the read ports the bound is 255 x (LIMIT + 1) cycles after the AR
handshake, with LIMIT the smaller of the two read-port limits while the
response is outstanding. Before its ID returns under the same generation, the
MSHR must be retired 255 more times, and each of those reads waits LIMIT + 1
cycles. This is a requirement on the memory system, which the engine does not
check and cannot detect when it is broken. A response that arrives later than
the bound, on the port of a row read waiting under the same ID and generation,
is taken as that read's response: its data or error goes to every waiter of
that read, and an OKAY response is written into the read's cache line. The
read's own response is then dropped as LATE_RESPONSE when it arrives. A late
response that finds no such read, or finds one issued on the other read port,
is dropped and counted as above.

A limit written below 64 is stored as 64.

Retired row reads take the error path of an error response (ROW_TIMEOUT).
Retired control reads reject their job (CSR_TIMEOUT or RING_TIMEOUT). A retired
output write completes its job with ERROR (OUT_TIMEOUT). A retired completion
write counts as written (CPL_WRITE).

Read ports and a blocked AR channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row read is given a read port when its MSHR is allocated and stays on that
port until it is answered or retired. Normally it goes to the port with fewer
row reads outstanding (MSHRs not free, counted one cycle late), ties to port
0, and two reads allocated in one cycle take one port each. No row read is
allocated while a port that can be given it has 16 or more reads waiting for
its AR (the presented read not counted, counted one cycle late), and lookups
that need one wait in the cache. With exactly one port marked blocked (below)
only the other port counts, otherwise both do. Because the count is a cycle
old and a lookup takes its MSHR a cycle after it is offered, a few more than
16 can wait. A port whose AR takes a read in every cycle has at most two
waiting behind the presented one.

An R beat answers a read only on the port the read was issued on. A beat on
the other port with the ID and generation of a waiting read is a late
response: it is dropped and counted as LATE_RESPONSE, and the read still takes
the answer of its own port. Only a memory that breaks the bound on late
responses (`Watchdogs and late responses`_) can send such a beat, and the rule
keeps the two ports from answering one read twice when their beats come in the
same cycle.

A port is marked blocked when its AR channel has held ARVALID high and ARREADY
low for 32 cycles in a row. Counting from the first such cycle S, the mark is
set from cycle S + 32 and clears in the cycle after the port's next AR
handshake. A read allocated while exactly one port is marked goes to the other
port, and so do both reads of a cycle that allocates two. While both ports are
marked, the normal rule applies. We use a fixed 32 cycles, half of the
smallest limit (64), so that a port is marked before any read waiting behind
its AR can be retired, whatever the limits are. Moving reads to the other port
during a long but healthy stall costs only balance, whereas every cycle of the
bound can give the stalled port two more reads that will fail, so the bound is
short and does not scale with LIMIT.

Reads already given to a port stay there when it is marked. Those its AR has
not accepted are retired (ROW_TIMEOUT) like any other row read: the one
presented on AR LIMIT + 1 cycles after it was first presented, and those
queued behind it at an age of LIMIT + 1 from their allocation. The presented
address stays presented. So every row read, accepted by AR or not, is
answered or retired, at the latest 3 x LIMIT + 4 cycles after the cycle of its
allocation (LIMIT + 1 cycles each waiting for AR, on AR and for R).
When the AR accepts again, the port is used as before, and the response to the
address that was presented during the block is a late response.

When the AR of one port stops accepting from cycle S on while the other port
works, the row reads that can end in ROW_TIMEOUT because of it are exactly the
reads given to that port before cycle S + 32 that its AR had not accepted:
those waiting for its AR at cycle S (the presented read included) and at most
64 more, two per cycle, allocated from S to S + 31. Which of them are given to
the stalled port depends on timing, so a test must accept any subset of them,
and no other failure. Every read allocated from S + 32 on goes to the working
port. Each failed read poisons the bags with a row in its sector and writes
one record per failed row, as in `Errors`_.

When both ports stop accepting, every row read allocated meanwhile is given to
one of them and retired at LIMIT + 1, so every job with a row read in that time
completes with ERROR and ROW_TIMEOUT records, and no job hangs. Reads allocated
after either AR accepts again follow the rules above.

Error injection
~~~~~~~~~~~~~~~

Writing ECC_INJECT with ARM set arms RAM number RAM, one of the ten in the
table below. The next write into that RAM stores its encoded word with bit BIT
flipped, and with DOUBLE also bit BIT + 1 (BIT must then be even). ARM then
clears. Arming again before the write replaces the earlier setting. The RAM
numbers also index ECC_SINGLE and ECC_DOUBLE.

BIT counts from bit 0 of the stored word, data bits first and check bits last.
The check bits are those of a Hsiao SECDED code, with no separate parity bit.
The words of RAMs 2, 5, 6, 7 and 9 are coded in 64-bit granules of 8 check
bits each, and their check bits follow the data in granule order. The cache
tag word holds one code per way, way w in bits 49w to 49w + 48 with its 42
data bits first, so a DOUBLE at BIT 48 gives a single error in way 0 and
another in way 1. Only the low bits of BIT that address the stored word are
used, so BIT is taken modulo the number in the last column of the table. A
flipped bit that then lies past the word is dropped, so in every RAM some
values of BIT flip nothing, and a DOUBLE at BIT 116 of RAM 0 flips bit 116
alone. A BIT below 28 is a data bit in every RAM.

.. list-table::
   :header-rows: 1
   :widths: 8 44 16 16 16

   * - RAM
     - Contents
     - Data bits
     - Check bits
     - BIT modulo
   * - 0
     - table descriptors
     - 109
     - 8
     - 128
   * - 1
     - error log
     - 111
     - 8
     - 128
   * - 2
     - offset, base, index and weight buffer
     - 256
     - 32
     - 512
   * - 3
     - cache tags, eight ways a word
     - 8 x 42
     - 8 x 7
     - 512
   * - 4
     - cache LRU
     - 28
     - 7
     - 64
   * - 5
     - cache data
     - 512
     - 64
     - 1,024
   * - 6
     - gather buffer
     - 512
     - 64
     - 1,024
   * - 7
     - accumulator
     - 1,024
     - 128
     - 2,048
   * - 8
     - row metadata
     - 70
     - 8
     - 128
   * - 9
     - update buffer
     - 1,024
     - 128
     - 2,048

Pause, abort and queue reset
----------------------------

PAUSE stops dispatch from the queue. Jobs already dispatched run on. QSTATUS
PAUSED reads 1 once PAUSE is set and none of the queue's jobs is in flight.

ABORT sets PAUSE and ends every job of the queue that has not yet issued all
its rows with status ABORTED (an early end, see `Early end of a job`_). That
is the job issuing rows, if any, and a job dispatched behind it whose offsets
are still being checked. The queue's jobs that had issued all their rows
complete with their own status. Each job gets its own record. Clearing PAUSE
resumes the queue from the next descriptor.

RESET aborts as above, waits until none of the queue's jobs is in flight
(QSTATUS RESETTING reads 1 meanwhile), then drops any descriptor fetched but
not dispatched and clears RING_HEAD, RING_TAIL, CPL_HEAD, CPL_TAIL, PAUSE and
IRQ_STATUS. Base, size, weight, ENABLE, IRQ_EN and CACHE_WAYS keep their
values, and so do the queue's CACHE_HIT and CACHE_MISS. Records of
jobs ended by the reset are written before the counts clear. Reads already
issued are never cancelled: they end with data, an error or a timeout, and
every resource they hold returns to free.

An UPDATE ended by ABORT or RESET ends on an entry boundary and runs its end
walk before its record (see `Early end of an update`_).

ABORT and RESET also drop the queue's PREFETCH commands at the prefetch unit,
pending and running (see `Drops`_); PAUSE does not. A PREFETCH completes at
hand-off, so none is ever ended with ABORTED.

None of these touches another queue. From the cycle after an ABORT or RESET
write, no job or command of the queue is dispatched until PAUSE reads 0 again
or the reset has completed. Dispatch takes one job at a time and a job taken
in the cycle of the write still goes ahead, so another queue waits on the
aborted queue for at most that one job. Its dispatch takes 4 cycles of work
(table lookup, its answer, the checks and the hand-over to the offset check),
plus every cycle in which the table lookup, the error log or the offset check
of an earlier job holds it up. With none of those holding it up, a job of
another queue that is ready, with fewer than four jobs in flight, is
dispatched at most 5 cycles after the write. Beyond that, the aborted queue's
jobs count among the four in flight until their completion records are
written, like any other job.

Performance
-----------

The targets are measured at the top level with the memory model of the
testbench and are reported by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Target
   * - INT8, D = 128, bags of 40, all hits, 200 bags, stream output
     - lanes busy at least 85% of the cycles from the first doorbell to the
       last completion (32 lanes per beat)
   * - the same with FP8 E4M3 rows, and with INT8 rows and 8-bit delta codes
     - the same as INT8
   * - FP32, D = 64, bags of 40, all misses, memory latency 200 cycles,
       control reads answered without added latency, FP32 output, 200 bags
     - at least 55% of 128 bytes per cycle of read data on the two ports,
       from the first doorbell to the last completion record
   * - a cache double error
     - adds at most one memory round trip to its bag
   * - the INT8 case above on queue 0 while queue 1's PREFETCH command of
       65,535 rows of another table is running
     - the same as INT8
   * - the FP32 case above on queue 0 while queue 1's PREFETCH command of
       65,535 rows of another table is running
     - the same as FP32
   * - FP32, D = 64, 2,000 bags of one index, all hits, control reads of
       200 cycles, FP32 output to memory
     - at least 75% of the output's 64 bytes per cycle from the doorbell to
       the completion record
   * - job B: FP32, D = 64, bags of 40, 512 distinct rows (128 KiB) of a
       table never read, memory latency 200 cycles, FP32 output, with and
       without a PREFETCH of its 512 rows on queue 1 run during the INT8
       case on queue 0; B is rung on queue 2 when the INT8 case has
       completed
     - reported: B's time from its doorbell to its completion record, with
       and without the command
   * - UPDATE of an FP32 table, D = 128, U = 4,096 entries of one
       contribution each, spread evenly over B = 256 gradient rows, trained
       rows not cached, read ports and control master answered after 200
       cycles, row write responses after 200 cycles
     - at least one row every 12 cycles from the doorbell to the completion
       record; the same shape at D = 4 and D = 512 is reported
   * - the INT8 case above on queue 0 while queue 1 runs the UPDATE above
     - reported

The output port carries 64 bytes per cycle, so with FP32 output and bags of L
rows the read side cannot exceed 64 x L bytes per cycle. Bags of one row cap
reads at 50%, which is why the bandwidth target uses bags of 40.
