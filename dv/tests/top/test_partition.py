"""Cache partitions by queue: victims within CACHE_WAYS, hits across partitions, and the hit and miss counters."""

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

from nh_model import VERSION, ErrorRecord, Fmt, JobDesc, Ram, Reason, sectors
from nhtb import regs
from nhtb.env import Env, ns_to_cycles
from nhtb.resources import check_idle_resources

# Byte addresses this far apart share a set (512 sets of 64-byte sectors)
SET_SPAN = 512 * 64
DIM = 16
ROW_BYTES = 4 * DIM
# Rows start half-way into a sector, so each touches two sets, one in each bank
ROW_SHIFT = 32
SETS = 512
# Allocates nothing, so its hits and misses show what the cache holds
PROBE = 7


def tag_counter(start=0x200):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def start(dut, seed, queues, rows=64, max_cycles=200_000):
    """Queues, a probe queue with CACHE_WAYS zero and table 0, whose rows all fall in sets 0 and 1."""
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in sorted(set(queues) | {PROBE}):
        await env.setup_queue(queue)
    await env.set_cache_ways(PROBE, 0)
    base = env.alloc(rows * SET_SPAN, SET_SPAN, ROW_SHIFT)
    table = env.new_table(rows, DIM, Fmt.FP32, stride=SET_SPAN, base=base)
    await env.write_table(0, table)
    await env.count_lookups()
    return env, table


def row_sectors(table, rows):
    return sorted(s for row in rows for s in sectors(table.row_address(row), ROW_BYTES))


async def run(env, queue, bags, tag, dest=1, table=0):
    """One job alone, checked against the model; returns the sectors it read from memory."""
    first = len(env.hbm.log)
    await env.submit(queue, env.make_job(table, bags, tag, dest=dest))
    await env.check()
    return sorted(read.address // 64 for read in env.hbm.log[first:])


async def probe(env, table, rows, tag):
    """Look rows up from the probe queue; returns the sectors that were not in the cache."""
    return await run(env, PROBE, [[row] for row in rows], tag)


async def expect_cached(env, table, rows, tags, what):
    missing = await probe(env, table, rows, next(tags))
    if missing:
        env.fail(f"{what}: sectors {[hex(s) for s in missing]} of rows {rows} were not cached")


async def expect_gone(env, table, rows, tags, what):
    missing = await probe(env, table, rows, next(tags))
    if missing != row_sectors(table, rows):
        env.fail(f"{what}: rows {rows} missed only in sectors {[hex(s) for s in missing]}")


def per_set(found):
    counts = [0, 0]
    for sector in found:
        counts[sector % SETS] += 1
    return counts


async def invalidate_all(env, queue, tags):
    env.model.forget_rows()
    await env.submit(queue, JobDesc(opcode=3, tag=next(tags)))
    await env.check()


# Isolation

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_partition_isolation(dut):
    """A hot set confined to ways 4 to 7 survives a stream through ways 0 to 3, and not with all ways shared."""
    hot_queue, stream_queue = 2, 5
    env, table = await start(dut, 401, (hot_queue, stream_queue), rows=48)
    env.hbm.set_latency(20, 120)
    tags = tag_counter()
    hot = [0, 1, 2, 3]
    stream = list(range(8, 48))
    hot_sectors = set(row_sectors(table, hot))

    figures = {}
    for name, hot_ways, stream_ways in (("partitioned", 0xF0, 0x0F), ("shared", 0xFF, 0xFF)):
        await invalidate_all(env, hot_queue, tags)
        await env.set_cache_ways(hot_queue, hot_ways)
        await env.set_cache_ways(stream_queue, stream_ways)
        await run(env, hot_queue, [hot, hot], next(tags))
        _, misses_before = await env.cache_counts(hot_queue)
        first = len(env.hbm.log)
        for _ in range(3):
            order = list(stream)
            env.rng.shuffle(order)
            await env.submit(stream_queue, env.make_job(0, [order[k:k + 8] for k in range(0, len(order), 8)],
                                                        next(tags), dest=1))
            await env.submit(hot_queue, env.make_job(0, [hot] * 4, next(tags), dest=0))
            await env.check()
        _, misses = await env.cache_counts(hot_queue)
        hot_reads = [read for read in env.hbm.log[first:] if read.address // 64 in hot_sectors]
        figures[name] = ((misses - misses_before) & 0xFFFF_FFFF, len(hot_reads))
        dut._log.info(f"{name} (hot queue {hot_ways:#04x}, stream queue {stream_ways:#04x}): after the warm-up "
                      f"the hot queue missed {figures[name][0]} of 96 lookups and read its rows "
                      f"{figures[name][1]} times, counters {[env.cache_seen[q] for q in (hot_queue, stream_queue)]}")
    await env.finish()
    if figures["partitioned"] != (0, 0):
        env.fail(f"with partitions the hot queue missed {figures['partitioned'][0]} times and read its rows "
                 f"{figures['partitioned'][1]} times after its warm-up")
    if figures["shared"][0] == 0:
        env.fail("with every way shared the stream never evicted the hot rows, so the test shows nothing")


# CACHE_WAYS zero

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_partition_mask_zero(dut):
    """A queue with CACHE_WAYS zero reads memory for every lookup, also of a row it read just before."""
    queue = 4
    env, table = await start(dut, 402, (queue,), rows=16)
    tags = tag_counter()
    await env.set_cache_ways(queue, 0)
    bags = [[5], [5, 5, 6], [5], [6, 5], [9]]
    lookups = row_sectors(table, [row for bag in bags for row in bag])
    for dest in (0, 1, 0):
        reads = await run(env, queue, bags, next(tags), dest=dest)
        if reads != lookups:
            env.fail(f"a job of {len(lookups)} sector lookups read {[hex(s) for s in reads]}, expected "
                     f"{[hex(s) for s in lookups]}")
    hit, miss = await env.cache_counts(queue)
    dut._log.info(f"CACHE_WAYS zero: CACHE_HIT {hit}, CACHE_MISS {miss} after three jobs of "
                  f"{len(lookups)} lookups")
    if (hit, miss) != (0, 3 * len(lookups)):
        env.fail(f"CACHE_HIT {hit} and CACHE_MISS {miss}, expected 0 and {3 * len(lookups)}")
    await env.finish()


# Mask changes

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_partition_mask_changes(dut):
    """A new CACHE_WAYS applies from the next job; a job running at the write keeps its snapshot."""
    hot_queue, queue = 1, 3
    env, table = await start(dut, 403, (hot_queue, queue), rows=64)
    tags = tag_counter()
    hot = [0, 1, 2, 3]
    await env.set_cache_ways(hot_queue, 0xF0)
    await env.set_cache_ways(queue, 0x0F)

    # Between jobs
    await run(env, hot_queue, [hot], next(tags))
    first_stream = list(range(8, 24))
    await run(env, queue, [first_stream[k:k + 4] for k in range(0, 16, 4)], next(tags))
    await expect_cached(env, table, hot, tags, "after a stream through ways 0 to 3")
    await env.set_cache_ways(queue, 0xF0)
    await run(env, queue, [list(range(24, 28)), list(range(28, 32))], next(tags))
    await expect_gone(env, table, hot, tags, "after the stream queue moved to ways 4 to 7")
    # Lines left in ways 0 to 3 stay where they are
    missing = await probe(env, table, first_stream, next(tags))
    if per_set(missing) != [12, 12]:
        env.fail(f"of the first stream's 16 rows, {per_set(missing)} sectors per set were gone, expected 12 "
                 f"(ways 0 to 3 keep four)")

    # During a job: the stream stalls on its output while the mask changes
    await invalidate_all(env, hot_queue, tags)
    await env.set_cache_ways(queue, 0x0F)
    await run(env, hot_queue, [hot], next(tags))
    long_rows = list(range(32, 64))
    bags = []
    for _ in range(16):
        order = list(long_rows)
        env.rng.shuffle(order)
        bags += [order[k:k + 8] for k in range(0, 32, 8)]
    env.axis.pause = True
    job = await env.submit(queue, env.make_job(0, bags, next(tags), dest=1))
    long_sectors = set(row_sectors(table, long_rows))
    count = 0
    for _ in range(100):
        await ClockCycles(dut.clk, 200)
        now = sum(1 for read in env.hbm.log if read.address // 64 in long_sectors)
        if now and now == count:
            break
        count = now
    else:
        env.fail("the long job's reads did not stop while its output was held")
    await env.set_cache_ways(queue, 0xF0)
    written = len(env.hbm.log)
    if job.record is not None:
        env.fail("the long job completed before the CACHE_WAYS write")
    env.axis.pause = False
    await env.check(max_cycles=200_000)
    after = sum(1 for read in env.hbm.log[written:] if read.address // 64 in long_sectors)
    dut._log.info(f"long job of {len(bags)} bags: {count} sector reads before the CACHE_WAYS write and {after} "
                  f"after it")
    if not after:
        env.fail("the long job read nothing after the CACHE_WAYS write, so the test shows nothing")
    await expect_cached(env, table, hot, tags, "after a job that ran through a CACHE_WAYS write to ways 4 to 7")
    await run(env, queue, [list(range(8, 16))], next(tags))
    await expect_gone(env, table, hot, tags, "after the next job, dispatched after the write")
    await env.finish()
    await check_idle_resources(env)


# Overlapping masks

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_partition_overlap(dut):
    """0xFF with 0x0F, then 0x3C with 0x0F: each miss takes the least recently used way of its own mask."""
    wide, narrow = 0, 1
    env, table = await start(dut, 404, (wide, narrow), rows=16)
    tags = tag_counter()

    # 0xFF and 0x0F
    await env.set_cache_ways(wide, 0xFF)
    await env.set_cache_ways(narrow, 0x0F)
    await run(env, wide, [[0, 1, 2, 3]], next(tags))
    await run(env, wide, [[4, 5, 6, 7]], next(tags))
    await run(env, narrow, [[8, 9, 10, 11]], next(tags))
    await expect_cached(env, table, [4, 5, 6, 7], tags, "0x0F after 0xFF filled the set")
    await expect_cached(env, table, [8, 9, 10, 11], tags, "0x0F after 0xFF filled the set")
    await expect_gone(env, table, [0, 1, 2, 3], tags, "0x0F after 0xFF filled the set")
    # Rows 4 to 7 were used before rows 8 to 11, so they are the oldest of all eight ways
    await run(env, wide, [[0, 1, 2, 3]], next(tags))
    await expect_cached(env, table, [8, 9, 10, 11], tags, "0xFF evicting the oldest of every way")
    await expect_cached(env, table, [0, 1, 2, 3], tags, "0xFF evicting the oldest of every way")
    await expect_gone(env, table, [4, 5, 6, 7], tags, "0xFF evicting the oldest of every way")

    # 0x3C and 0x0F share ways 2 and 3
    await invalidate_all(env, wide, tags)
    await env.set_cache_ways(wide, 0x3C)
    await run(env, narrow, [[8, 9, 10, 11]], next(tags))
    await run(env, wide, [[0, 1, 2, 3]], next(tags))
    lost = await probe(env, table, [8, 9, 10, 11], next(tags))
    if per_set(lost) != [2, 2]:
        env.fail(f"0x3C after 0x0F took {per_set(lost)} lines per set of 0x0F, expected 2 (ways 2 and 3)")
    await expect_cached(env, table, [0, 1, 2, 3], tags, "0x3C after 0x0F")
    # Ways 0 and 1 are now the oldest, and 0x3C must still leave them
    await run(env, wide, [[12, 13, 14, 15]], next(tags))
    again = await probe(env, table, [8, 9, 10, 11], next(tags))
    if again != lost:
        env.fail(f"0x3C evicted lines of ways 0 and 1: sectors {[hex(s) for s in again]} missed, "
                 f"{[hex(s) for s in lost]} before")
    await expect_cached(env, table, [12, 13, 14, 15], tags, "0x3C evicting its own lines")
    await expect_gone(env, table, [0, 1, 2, 3], tags, "0x3C evicting its own lines")
    await env.finish()


# Hits across partitions

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_partition_hits_across_queues(dut):
    """Queues with CACHE_WAYS zero or another mask hit lines a queue allocated, and merge into its reads."""
    owner, zero, narrow = 0, 6, 5
    env, table = await start(dut, 405, (owner, zero, narrow), rows=24)
    tags = tag_counter()
    await env.set_cache_ways(owner, 0xF0)
    await env.set_cache_ways(zero, 0)
    await env.set_cache_ways(narrow, 0x0F)

    await run(env, owner, [[0, 1, 2, 3]], next(tags))
    for queue, bags in ((zero, [[0, 1, 2, 3], [3, 2]]), (narrow, [[1, 0], [2, 3]])):
        hits_before, misses_before = await env.cache_counts(queue)
        reads = await run(env, queue, bags, next(tags))
        hits, misses = await env.cache_counts(queue)
        lookups = len(row_sectors(table, [row for bag in bags for row in bag]))
        if reads or (hits - hits_before, misses - misses_before) != (lookups, 0):
            env.fail(f"queue {queue}: {hits - hits_before} hits and {misses - misses_before} misses of "
                     f"{lookups} lookups on lines of queue {owner}, reads {[hex(s) for s in reads]}")

    # The zero queue meets lines still filling for the owner
    env.hbm.set_fixed_latency(400)
    rows = [16, 17, 18, 19]
    first = len(env.hbm.log)
    await env.submit(owner, env.make_job(0, [rows], next(tags), dest=1))
    for _ in range(100):
        await ClockCycles(dut.clk, 4)
        if len(env.hbm.log) - first == 8:
            break
    else:
        env.fail("the owner's eight reads were not all issued")
    hits_before, misses_before = await env.cache_counts(zero)
    await env.submit(zero, env.make_job(0, [rows, rows], next(tags), dest=0))
    await env.check()
    hits, misses = await env.cache_counts(zero)
    reads = sorted(read.address // 64 for read in env.hbm.log[first:])
    dut._log.info(f"CACHE_WAYS zero behind filling lines: {hits - hits_before} hits, {misses - misses_before} "
                  f"misses (merges) of 16 lookups")
    if reads != row_sectors(table, rows):
        env.fail(f"the zero queue read {[hex(s) for s in reads]} although every line was filling or filled")
    await env.finish()


# Invalidate

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_partition_invalidate(dut):
    """Invalidate range and invalidate all clear lines of every partition, and the next jobs see the update."""
    upper, lower = 0, 1
    env, table = await start(dut, 406, (upper, lower), rows=16)
    tags = tag_counter()
    await env.set_cache_ways(upper, 0xF0)
    await env.set_cache_ways(lower, 0x0F)
    upper_rows, lower_rows = [0, 1, 2, 3], [8, 9, 10, 11]

    async def update(rows):
        for row in rows:
            env.mem.write(table.row_address(row), env.random_row(Fmt.FP32, DIM))

    await run(env, upper, [upper_rows], next(tags))
    await run(env, lower, [lower_rows], next(tags))

    # Rows 2 to 9 are dropped, the other cached rows keep their old data
    await update(upper_rows + lower_rows)
    start_address, end_address = table.row_address(2), table.row_address(9) + ROW_BYTES
    env.model.invalidate_range(start_address, end_address)
    await env.submit(lower, JobDesc(opcode=2, tag=next(tags), inv_start=start_address, inv_end=end_address))
    reads = await run(env, upper, [upper_rows], next(tags))
    reads += await run(env, lower, [lower_rows], next(tags), dest=0)
    if sorted(reads) != row_sectors(table, [2, 3, 8, 9]):
        env.fail(f"after invalidating rows 2 to 9 the jobs read {[hex(s) for s in sorted(reads)]}")

    await update(upper_rows + lower_rows)
    await invalidate_all(env, upper, tags)
    reads = await run(env, upper, [upper_rows], next(tags))
    reads += await run(env, lower, [lower_rows], next(tags), dest=0)
    if sorted(reads) != row_sectors(table, upper_rows + lower_rows):
        env.fail(f"after invalidate all the jobs read {[hex(s) for s in sorted(reads)]}")
    await expect_cached(env, table, upper_rows + lower_rows, tags, "after the rows were read again")
    await env.finish()


# Cache double error

LATENCY = 200
ECC_BIT = 4


async def timed_job(env, queue, bags, tags):
    """Run one job alone; returns its cycles from the doorbell to its record and the sectors it read."""
    first = len(env.hbm.log)
    job = await env.submit(queue, env.make_job(1, bags, next(tags)))
    doorbell = get_sim_time("ns")
    await env.check()
    return ns_to_cycles(job.record_time - doorbell), [read.address // 64 for read in env.hbm.log[first:]]


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_partition_double_error(dut):
    """A double error in a tag or data word of a line in ways 4 to 7: same output, at most one round trip more."""
    queue = 3
    env, _ = await start(dut, 407, (queue,), rows=4, max_cycles=60_000)
    tags = tag_counter()
    await env.set_cache_ways(queue, 0xF0)
    table = env.new_table(64, DIM, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(1, table)
    env.hbm.set_fixed_latency(LATENCY)

    trips = []
    for row in range(3):
        miss, _ = await timed_job(env, queue, [[row]], tags)
        hit, reads = await timed_job(env, queue, [[row]], tags)
        if reads:
            env.fail(f"the all-hit bag of row {row} read {len(reads)} sectors")
        trips.append(miss - hit)
    round_trip = max(trips)

    failures = []
    for ram, reason, first_row in ((Ram.TAG, Reason.CACHE_TAG_ECC, 8), (Ram.DATA, Reason.CACHE_DATA_ECC, 24)):
        rows = list(range(first_row, first_row + 4))
        target = table.row_address(rows[0]) // 64
        await timed_job(env, queue, [rows], tags)
        clean = max([(await timed_job(env, queue, [rows], tags))[0] for _ in range(2)])

        # The line comes back into ways 4 to 7 with the error armed
        await env.submit(queue, JobDesc(opcode=2, tag=next(tags), inv_start=64 * target, inv_end=64 * target + 64))
        await env.check()
        await env.write(regs.ECC_INJECT, ram | (1 << 8) | (ECC_BIT << 16) | (1 << 31))
        _, reads = await timed_job(env, queue, [[rows[0]]], tags)
        if reads != [target] or await env.read(regs.ECC_INJECT) >> 31:
            env.fail(f"RAM {ram.name}: the line was not filled again with the error armed")

        env.expected_errors.append(ErrorRecord(reason, 0, 0, 0, 0, None))
        low, double, high = env.expected_ecc.get(ram, (0, 0, 0))
        env.expected_ecc[ram] = (low, double + 1, high + 1)
        faulty, refetched = await timed_job(env, queue, [rows], tags)
        indices = [record.index for record, _ in env.records if record.reason == reason]
        dut._log.info(f"RAM {ram.name} with CACHE_WAYS 0xf0: bag of four cached rows in {clean:.0f} cycles clean "
                      f"and {faulty:.0f} with the double error, {faulty - clean:.0f} more against a round trip of "
                      f"{round_trip:.0f}; sectors read again {[hex(s) for s in refetched]}")
        if faulty - clean > round_trip:
            failures.append(f"{ram.name}: {faulty - clean:.0f} cycles added, round trip {round_trip:.0f}")
        if refetched != [target]:
            failures.append(f"{ram.name}: sectors {[hex(s) for s in refetched]} read, expected {target:#x}")
        if indices != [target]:
            failures.append(f"{ram.name}: record INDEX {[hex(i) for i in indices]}, expected {target:#x}")
    await env.finish()
    if failures:
        env.fail(f"{len(failures)} problems: " + "; ".join(failures))


# Registers

WAYS_VALUES = [0x00, 0x01, 0x80, 0x5A, 0xA5, 0x0F, 0xF0, 0xFF]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_partition_registers(dut):
    """CACHE_WAYS and the counters: reset values, read back, reserved bits, clear on write, kept by a queue reset."""
    env = await Env.create(dut, seed=408, max_cycles=100_000)
    problems = []
    value = await env.read(regs.VERSION)
    await env.write(regs.VERSION, 0)
    if value != VERSION or await env.read(regs.VERSION) != VERSION:
        problems.append(f"VERSION reads {value:#010x}, expected {VERSION:#010x}")
    for queue in range(8):
        ways = await env.qread(queue, regs.CACHE_WAYS)
        counts = await env.cache_counts(queue)
        if ways != regs.CACHE_WAYS_ALL or counts != (0, 0):
            problems.append(f"queue {queue}: CACHE_WAYS {ways:#x}, counters {counts} after reset")
    for queue, ways in enumerate(WAYS_VALUES):
        await env.set_cache_ways(queue, 0xFFFF_FF00 | ways)
    for queue, ways in enumerate(WAYS_VALUES):
        got = await env.qread(queue, regs.CACHE_WAYS)
        if got != ways:
            problems.append(f"queue {queue}: CACHE_WAYS reads {got:#x} after writing {0xFFFF_FF00 | ways:#x}")
    if problems:
        env.fail(f"{len(problems)} problems, first: {problems[0]}")

    # Hits and misses in queue 3 (0x5A) and then queue 2 (0x80)
    for queue in (2, 3):
        await env.setup_queue(queue)
    await env.count_lookups()
    table = env.new_table(32, DIM, Fmt.FP32)
    await env.write_table(0, table)
    tags = tag_counter()
    for queue, bags in ((3, [[1, 2, 3]]), (3, [[1, 2], [3]]), (2, [[1, 2, 3, 7]])):
        await env.submit(queue, env.make_job(0, bags, next(tags)))
        await env.check()
    counts = {queue: await env.cache_counts(queue) for queue in range(8)}
    dut._log.info(f"counters after the jobs of queues 2 and 3: {counts[2]}, {counts[3]}")
    if not all(counts[2] + counts[3]):
        env.fail(f"queues 2 and 3 counted {counts[2]} and {counts[3]}, expected hits and misses in both")

    # A queue reset keeps CACHE_WAYS and both counters
    await env.qwrite(3, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
    for _ in range(100):
        if not await env.qread(3, regs.QSTATUS) & regs.QSTATUS_RESETTING:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 3 still RESETTING 800 cycles after its reset")
    env.scoreboard.drop_waiting(3)
    env.queues[3].update(tail=0, consumed=0)
    kept = (await env.qread(3, regs.CACHE_WAYS), await env.cache_counts(3))
    if kept != (WAYS_VALUES[3], counts[3]):
        env.fail(f"queue 3 after its reset: CACHE_WAYS {kept[0]:#x}, counters {kept[1]}, expected "
                 f"{WAYS_VALUES[3]:#x} and {counts[3]}")

    # A write of any value clears one counter and no other
    for queue, address in ((2, regs.cache_miss(2)), (3, regs.cache_hit(3)), (3, regs.cache_miss(3))):
        await env.write(address, env.rng.getrandbits(32))
        if await env.read(address):
            env.fail(f"counter {address:#06x} not cleared by a write")
    now = {queue: await env.cache_counts(queue) for queue in range(8)}
    expected = dict(counts)
    expected[2] = (counts[2][0], 0)
    expected[3] = (0, 0)
    if now != expected:
        env.fail(f"counters after three clears: {now}, expected {expected}")

    # The queue runs again from entry 0 and counts from zero
    await env.count_lookups()
    await env.submit(3, env.make_job(0, [[5, 6], [5]], next(tags)))
    await env.finish()

    # A global reset returns every CACHE_WAYS and counter to its reset value
    await env.reset()
    for queue in range(8):
        state = (await env.qread(queue, regs.CACHE_WAYS), await env.cache_counts(queue))
        if state != (regs.CACHE_WAYS_ALL, (0, 0)):
            env.fail(f"queue {queue} after a global reset: CACHE_WAYS {state[0]:#x}, counters {state[1]}")
