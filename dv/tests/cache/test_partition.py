"""Cache partitions: victim choice within a queue's ways, bypasses, merges across masks and the lookup counts."""

import cocotb

from cache_env import ERR_LRU_ECC, RAM_DATA, RAM_LRU, RAM_TAG, RD_OK, SETS, WAYS, CacheBench
from partition_env import PartitionMonitor
from partition_model import self_check


def same_set(base, count):
    return [base + SETS * k for k in range(count)]


async def start(dut, seed, track_sets=True, **kwargs):
    bench = CacheBench(dut, seed=seed, **kwargs)
    await bench.reset()
    return bench, PartitionMonitor(bench, track_sets=track_sets)


def ask(bench, monitor, sector, queue=0, ways=0xFF):
    monitor.note_request(queue)
    return bench.request(sector, queue=queue, ways=ways)


async def run(bench, monitor, sector, queue=0, ways=0xFF, times=1):
    """Request a sector alone, times over, waiting for each to finish."""
    for _ in range(times):
        ask(bench, monitor, sector, queue, ways)
        await bench.drain()


def reads(bench, sector):
    return len(bench.reads_of(sector))


def all_answered_ok(bench):
    return all(err == RD_OK for _, _, err, _ in bench.results)


@cocotb.test()
async def test_partition_model(dut):
    """The bench's age-order model and victim rule against hand-worked cases."""
    self_check()


@cocotb.test()
async def test_victim_within_mask(dut):
    """A full set in allocation order, two ways then used: misses under 0x0F, 0xF0 and
    0xFF take the least recent way of their own mask, and every other line stays."""
    bench, monitor = await start(dut, seed=71)
    lines = same_set(0x31, WAYS)
    for sector in lines:
        await run(bench, monitor, sector)
    # Ages now 1 2 3 5 6 7 4 0 from least to most recent
    await run(bench, monitor, lines[4], queue=2, ways=0x0F)
    await run(bench, monitor, lines[0], queue=3, ways=0x00)
    newcomers = same_set(0x31 + SETS * WAYS, 3)
    await run(bench, monitor, newcomers[0], queue=1, ways=0x0F)
    await run(bench, monitor, newcomers[1], queue=0, ways=0xF0)
    await run(bench, monitor, newcomers[2], queue=4, ways=0xFF)
    placed = [way for _, _, kind, _, way, _, _ in monitor.decisions if kind == "alloc"]
    assert placed == list(range(WAYS)) + [1, 5, 2], placed
    evicted = [lines[1], lines[5], lines[2]]
    kept = [sector for sector in lines if sector not in evicted]
    for sector in kept + newcomers:
        await run(bench, monitor, sector, queue=4)
    assert all(reads(bench, sector) == 1 for sector in kept + newcomers), "a line outside the victims was lost"
    for sector in evicted:
        await run(bench, monitor, sector, queue=4)
    assert all(reads(bench, sector) == 2 for sector in evicted), "a victim line was still held"
    assert all_answered_ok(bench)
    monitor.check_all_counted()
    assert monitor.stats["alloc_lru_masked"] >= 2, monitor.stats
    assert monitor.stats["alloc_invalid"] >= WAYS, monitor.stats
    assert monitor.hits(2) == 1 and monitor.hits(3) == 1 and monitor.misses(1) == 1


@cocotb.test()
async def test_partitions_keep_their_lines(dut):
    """Queue 0 with 0xF0 and queue 1 with 0x0F stream sectors through one set, missing
    back to back: each allocates in its own four ways, and the last four of each stay."""
    bench, monitor = await start(dut, seed=73)
    bench.latency = (30, 80)
    first = same_set(0x52, 12)
    second = same_set(0x52 + 12 * SETS, 12)
    # Pairs 100 cycles apart, so that each pair finds the earlier fills landed
    for a, b in zip(first, second):
        ask(bench, monitor, a, queue=0, ways=0xF0)
        ask(bench, monitor, b, queue=1, ways=0x0F)
        await bench.cycles(100)
    await bench.drain()
    placed = [(queue, way) for _, _, kind, _, way, _, queue in monitor.decisions if kind == "alloc"]
    assert all((queue == 0) == (way >= 4) for queue, way in placed), placed
    before = len(bench.ar_log)
    for sector in first[-4:] + second[-4:]:
        ask(bench, monitor, sector, queue=5, ways=0x00)
    await bench.drain()
    assert len(bench.ar_log) == before, "a queue evicted a line of the other queue's ways"
    monitor.check_all_counted()
    assert monitor.hits(5) == 8 and monitor.misses(0) == 12 and monitor.misses(1) == 12


@cocotb.test()
async def test_mask_zero(dut):
    """With mask zero every miss bypasses and a repeated sector is read from memory each
    time, back to back too, while lines that all-ones lookups allocated still hit."""
    bench, monitor = await start(dut, seed=79)
    kept = same_set(0x64, 3)
    for sector in kept:
        await run(bench, monitor, sector, queue=0, ways=0xFF)
    streamed = 0x64 + 9 * SETS
    empty_set = 0x1F3
    await run(bench, monitor, streamed, queue=1, ways=0x00, times=3)
    await run(bench, monitor, empty_set, queue=1, ways=0x00, times=2)
    for _ in range(3):
        ask(bench, monitor, streamed, queue=1, ways=0x00)
    await bench.drain()
    for sector in kept:
        await run(bench, monitor, sector, queue=1, ways=0x00)
    assert reads(bench, streamed) == 6, f"the streamed sector was read {reads(bench, streamed)} times"
    assert reads(bench, empty_set) == 2
    assert all(reads(bench, sector) == 1 for sector in kept), "a line was lost to a bypass"
    assert all_answered_ok(bench)
    monitor.check_all_counted()
    assert monitor.misses(0) == 3 and monitor.hits(0) == 0
    assert monitor.misses(1) == 8 and monitor.hits(1) == 3, monitor.counts
    assert monitor.stats["bypass_mask_zero"] == 8, monitor.stats
    assert monitor.stats["alloc"] == 3


@cocotb.test()
async def test_mask_zero_merges(dut):
    """A mask-zero miss that meets its sector filling for another queue merges."""
    bench, monitor = await start(dut, seed=83)
    bench.latency = (200, 200)
    sector = 0x7A5
    ask(bench, monitor, sector, queue=0, ways=0xFF)
    ask(bench, monitor, sector, queue=6, ways=0x00)
    ask(bench, monitor, sector, queue=6, ways=0x00)
    await bench.drain()
    assert reads(bench, sector) == 1
    monitor.check_all_counted()
    assert monitor.misses(0) == 1 and monitor.misses(6) == 2 and monitor.hits(6) == 0
    assert monitor.stats["merge_outside_mask"] == 2, monitor.stats
    await run(bench, monitor, sector, queue=6, ways=0x00)
    assert reads(bench, sector) == 1 and monitor.hits(6) == 1


@cocotb.test()
async def test_allowed_ways_filling_bypass(dut):
    """Every allowed way filling: the miss bypasses although other ways are free, and
    once the fills land the sector allocates in an allowed way."""
    bench, monitor = await start(dut, seed=89)
    bench.latency = (300, 300)
    base = 0x1C6
    c1, c2, c3 = same_set(base, 3)
    ask(bench, monitor, c1, queue=2, ways=0x0C)
    ask(bench, monitor, c2, queue=2, ways=0x0C)
    await bench.cycles(20)
    ask(bench, monitor, c3, queue=2, ways=0x0C)
    ask(bench, monitor, c3, queue=2, ways=0x0C)
    await bench.drain()
    assert reads(bench, c3) == 2, "a bypass was merged into or allocated"
    assert monitor.stats["bypass_no_allowed"] == 2, monitor.stats
    bench.latency = (20, 20)
    await run(bench, monitor, c3, queue=2, ways=0x0C)
    await run(bench, monitor, c3, queue=2, ways=0x0C)
    await run(bench, monitor, c2, queue=2, ways=0x0C)
    await run(bench, monitor, c1, queue=2, ways=0x0C)
    # c3 took c1's way, the least recent of ways 2 and 3, and c1 then took it back
    assert reads(bench, c3) == 3 and reads(bench, c2) == 1 and reads(bench, c1) == 2
    placed = [way for _, _, kind, _, way, _, _ in monitor.decisions if kind == "alloc"]
    assert placed == [2, 3, 2, 2], placed
    monitor.check_all_counted()
    assert monitor.misses(2) == 6 and monitor.hits(2) == 2


@cocotb.test()
async def test_merge_outside_mask(dut):
    """One sector from two queues with disjoint masks back to back: the second merges
    into the first one's way, outside its own mask, and counts a miss for its queue."""
    bench, monitor = await start(dut, seed=97)
    bench.latency = (150, 150)
    sector = 0x2D9
    ask(bench, monitor, sector, queue=0, ways=0xF0)
    ask(bench, monitor, sector, queue=1, ways=0x0F)
    await bench.drain()
    assert reads(bench, sector) == 1
    kinds = [(kind, way, queue) for _, _, kind, _, way, _, queue in monitor.decisions]
    assert kinds == [("alloc", 4, 0), ("merge", 4, 1)], kinds
    await run(bench, monitor, sector, queue=1, ways=0x0F)
    monitor.check_all_counted()
    assert (monitor.misses(0), monitor.misses(1), monitor.hits(1)) == (1, 1, 1), monitor.counts


@cocotb.test()
async def test_lru_double_error_reads_as_reset(dut):
    """An age word with a double error reads as the reset order, way 0 least recent,
    so the next miss takes the lowest allowed way, even one just used."""
    bench, monitor = await start(dut, seed=101)
    lines = same_set(0x4E, WAYS)
    for sector in lines:
        await run(bench, monitor, sector)
    # Use way 0, with its age word written bad: the true order would evict way 1
    bench.arm_injection(RAM_LRU, 5, True)
    await run(bench, monitor, lines[0])
    await bench.injected(RAM_LRU)
    newcomers = same_set(0x4E + SETS * WAYS, 2)
    await run(bench, monitor, newcomers[0])
    await run(bench, monitor, lines[1])
    await run(bench, monitor, lines[0])
    assert reads(bench, lines[1]) == 1, "way 1 was evicted: the bad age word was used"
    assert reads(bench, lines[0]) == 2, "way 0 was kept: the ages were not reset"
    # Ways now hold newcomer 0, lines 1, 0, 3 to 7, least recent first 3 4 5 6 7 0 1 2.
    # Same under mask 0x06: way 1 used with a bad age word, so the reset order
    # evicts it where the true order would evict way 2.
    bench.arm_injection(RAM_LRU, 11, True)
    await run(bench, monitor, lines[1])
    await bench.injected(RAM_LRU)
    await run(bench, monitor, newcomers[1], queue=3, ways=0x06)
    await run(bench, monitor, lines[0])
    await run(bench, monitor, lines[1])
    assert reads(bench, lines[0]) == 2 and reads(bench, lines[1]) == 2
    placed = [way for _, _, kind, _, way, _, _ in monitor.decisions if kind == "alloc"]
    assert placed[WAYS:] == [0, 2, 1, 0], placed
    assert [event[1] for event in bench.cache_events] == [ERR_LRU_ECC, ERR_LRU_ECC], bench.cache_events
    assert bench.ecc["lru_double"] == 2
    monitor.check_all_counted()


@cocotb.test()
async def test_counts_of_each_outcome(dut):
    """Each outcome of the counter table once per queue: hits on landed lines, merges,
    allocations, bypasses with mask zero, a tag word with a double error (a miss) and a
    hit whose data word has a double error (a hit, its second read not counted)."""
    bench, monitor = await start(dut, seed=103, track_sets=False)
    bench.latency = (100, 100)
    await run(bench, monitor, 0x500, queue=5)
    await run(bench, monitor, 0x500, queue=6, times=3)
    ask(bench, monitor, 0x600, queue=7)
    ask(bench, monitor, 0x600, queue=7)
    await bench.drain()
    await run(bench, monitor, 0x700, queue=4, ways=0x00, times=2)
    monitor.check_all_counted()
    assert (monitor.hits(5), monitor.misses(5)) == (0, 1)
    assert (monitor.hits(6), monitor.misses(6)) == (3, 0)
    assert (monitor.hits(7), monitor.misses(7)) == (0, 2)
    assert (monitor.hits(4), monitor.misses(4)) == (0, 2)

    # Data word with a double error: one hit for the lookup that found it
    bench.arm_injection(RAM_DATA, 4, True)
    await run(bench, monitor, 0x321, queue=2)
    await bench.injected(RAM_DATA)
    await run(bench, monitor, 0x321, queue=3)
    assert reads(bench, 0x321) == 2
    # Tag word with a double error: the lookup that finds it bypasses, a miss
    bench.arm_injection(RAM_TAG, 6, True)
    await run(bench, monitor, 0x654, queue=1)
    await bench.injected(RAM_TAG)
    await run(bench, monitor, 0x654, queue=0)
    assert all_answered_ok(bench)
    monitor.check_all_counted()
    assert (monitor.hits(2), monitor.misses(2)) == (0, 1)
    assert (monitor.hits(3), monitor.misses(3)) == (1, 0), monitor.counts
    assert (monitor.hits(1), monitor.misses(1)) == (0, 1)
    assert (monitor.hits(0), monitor.misses(0)) == (0, 1), monitor.counts
    assert monitor.stats["bypass_tag_double"] == 1, monitor.stats


@cocotb.test()
async def test_counts_with_replays(dut):
    """Lookups that go round again (16 waiters on one MSHR, a stalled ROB) are counted
    once, when they are decided for the last time, and keep their own mask."""
    bench, monitor = await start(dut, seed=107)
    bench.latency = (250, 250)
    masks = [0xFF, 0x0F, 0x00, 0xF0, 0x03]
    for k in range(24):
        ask(bench, monitor, 0x903, queue=k % 3, ways=masks[k % 3])
    await bench.drain()
    assert reads(bench, 0x903) == 1
    bench.latency = (10, 40)
    bench.rob_ready_prob = 0.3
    for k in range(200):
        queue = 3 + k % 2
        ask(bench, monitor, 0x903 + 2 * (k % 5) + SETS * (k % 3), queue=queue, ways=masks[queue])
    await bench.drain()
    monitor.check_all_counted()
    assert monitor.stats["replay"] > 0, monitor.stats
    assert sum(monitor.requests.values()) == 224


@cocotb.test()
async def test_victim_random(dut):
    """Random masks, queues, latencies and ROB stalls on a few sets, with back-to-back
    lookups of one set: every decision against the model and the shadow sets."""
    await random_run(dut, 109)


async def random_run(dut, seed):
    bench, monitor = await start(dut, seed=seed, max_cycles=400_000)
    rng = bench.rng
    bench.latency = (10, 250)
    bench.rob_ready_prob = 0.9
    masks = [0xFF, 0xF0, 0x0F, 0x00, 0x0C, 0x81, 0x01, 0x80]
    queue_masks = {queue: rng.choice(masks) for queue in range(8)}
    pools = [same_set(base, 14) for base in (0x3A, 0x3B, 0x13C, 0x1FD)]
    for round_index in range(8):
        for _ in range(300):
            if not bench.free_slots:
                await bench.cycles(4)
                continue
            pool = rng.choice(pools)
            sector = rng.choice(pool)
            queue = rng.randrange(8)
            ways = queue_masks[queue] if rng.random() < 0.7 else rng.randrange(256)
            ask(bench, monitor, sector, queue=queue, ways=ways)
            if rng.random() < 0.3:
                await bench.cycles(rng.randint(1, 6))
        if round_index % 3 == 2:
            await bench.drain(40_000)
            queue_masks = {queue: rng.choice(masks) for queue in range(8)}
    await bench.drain(40_000)
    assert all_answered_ok(bench)
    monitor.check_all_counted()
    dut._log.info(f"random: {monitor.victim_checks} victim checks, {monitor.shadow_checks} shadow checks, "
                  f"{monitor.skipped_cyclic} cycles with an unordered age word, untracked sets "
                  f"{sorted(monitor.untracked)}, {dict(monitor.stats)}")
    for name in ("alloc_invalid", "alloc_lru_masked", "bypass_no_allowed", "bypass_mask_zero",
                 "merge_outside_mask"):
        assert monitor.stats[name] > 0, (name, monitor.stats)
    assert monitor.shadow_checks > 1000


@cocotb.test()
async def test_counts_random_with_errors(dut):
    """Random masks and queues with SLVERR and DECERR reads, invalidates and ROB stalls:
    the victim and every decision against the model, and every lookup counted once."""
    bench, monitor = await start(dut, seed=113, track_sets=False, max_cycles=400_000)
    rng = bench.rng
    bench.latency = (10, 200)
    bench.rob_ready_prob = 0.8
    pool = [rng.randrange(1 << 16) for _ in range(60)] + same_set(0x45, 12) + same_set(0x46, 12)
    for round_index in range(6):
        for _ in range(300):
            if not bench.free_slots:
                await bench.cycles(4)
                continue
            sector = rng.choice(pool)
            roll = rng.random()
            if roll < 0.02:
                bench.set_fate(sector, "slverr")
            elif roll < 0.04:
                bench.set_fate(sector, "decerr")
            ask(bench, monitor, sector, queue=rng.randrange(8), ways=rng.choice([0xFF, 0x0F, 0xF0, 0x00, 0x3C,
                                                                                 rng.randrange(256)]))
            if rng.random() < 0.4:
                await bench.cycles(1)
        if round_index % 2 == 1:
            for sector in rng.sample(pool, 10):
                bench.host_write(sector)
            await bench.invalidate(everything=round_index == 3, start=0, limit=1 << 15)
    await bench.drain(40_000)
    monitor.check_all_counted()
    assert monitor.stats["tag_update"] > 0 and monitor.stats["alloc_lru_masked"] > 0, monitor.stats
