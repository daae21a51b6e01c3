"""Hint lookups in nh_cache with nh_mshr: outcomes, the MSHR reserve, merges, failed hint reads and random traffic."""

import cocotb
from cocotb.triggers import RisingEdge

from cache_env import (ERR_CACHE_TAG_ECC, ERR_LRU_ECC, ERR_ROW_DECERR, ERR_ROW_SLVERR, ERR_ROW_TIMEOUT, RAM_LRU,
                       RAM_TAG, RD_DECERR, RD_OK, RD_SLVERR, RD_TIMEOUT, SETS, WAYS, CacheBench, set_of)
from hint_env import NUM_MSHRS, PF_RESERVE, HintMonitor

HOLD_CYCLES = 1500


def same_set(base, count):
    return [base + SETS * k for k in range(count)]


async def start(dut, seed=1, **kwargs):
    bench = CacheBench(dut, seed=seed, **kwargs)
    await bench.reset()
    return bench, HintMonitor(bench)


def errors_of(bench, slots):
    wanted = set(slots)
    return {req.slot: err for req, _, err, _ in bench.results if req.slot in wanted}


async def decided(bench, monitor, count, limit=400):
    """Wait until count hints in all have an outcome, and return the outcomes."""
    await bench.wait_for(lambda: sum(1 for hint in monitor.hints if hint.outcome) >= count, limit,
                         f"{count} hint outcomes")
    return monitor.outcomes()


async def hint_and_wait(bench, monitor, sector, ways=0xFF):
    number = len(monitor.hints) + sum(len(queue) for queue in bench.hint_queues)
    bench.hint(sector, ways=ways)
    await decided(bench, monitor, number + 1)
    return monitor.hints[number].outcome


async def finish(bench, monitor, limit=20_000):
    await bench.drain(limit)
    await bench.cycles(4)
    monitor.check_done()


async def hold_mshrs(bench, first, count):
    """Demand misses on count new sets whose reads memory holds back; returns their slots."""
    sectors = [first + k for k in range(count)]
    for sector in sectors:
        bench.set_fate(sector, ("delay", HOLD_CYCLES))
    slots = await bench.feed(sectors)
    return slots


async def busy_reaches(bench, count):
    await bench.wait_for(lambda: int(bench.dut.mshr_busy.value) == count, 3000, f"{count} MSHRs busy")


@cocotb.test()
async def test_hint_hit(dut):
    """A hint of a landed line is present, reads nothing and ages the line as a hit."""
    bench, monitor = await start(dut, seed=101)
    lines = same_set(0x123, WAYS + 1)
    for sector in lines[:WAYS]:
        await bench.run_requests([sector])

    assert await hint_and_wait(bench, monitor, lines[0]) == "present"
    await bench.cycles(20)
    assert len(bench.reads_of(lines[0])) == 1

    # The hint made the oldest line the newest, so the next miss evicts the second
    await bench.run_requests([lines[WAYS]])
    await bench.run_requests([lines[0]])
    assert len(bench.reads_of(lines[0])) == 1, "the line the hint touched was evicted"
    await bench.run_requests([lines[1]])
    assert len(bench.reads_of(lines[1])) == 2, "the second oldest line was not the victim"
    await finish(bench, monitor)


@cocotb.test()
async def test_hint_victim(dut):
    """A hint miss takes the lowest invalid allowed way, else the oldest allowed way."""
    bench, monitor = await start(dut, seed=114)
    lines = same_set(0x1A5, WAYS + 3)
    for sector in lines[:4]:
        await bench.run_requests([sector])
    assert await hint_and_wait(bench, monitor, lines[4], ways=0xC0) == "fetched"
    await finish(bench, monitor)
    assert monitor.hints[-1].alloc[2] == 6, "the hint did not take the lowest invalid allowed way"
    for sector in (lines[5], lines[6]):
        await bench.run_requests([sector])

    # Full set, ages from oldest: ways 0 to 3, then 6, 4, 5, 7
    await bench.run_requests([lines[7]])
    assert await hint_and_wait(bench, monitor, lines[8], ways=0xF0) == "fetched"
    await finish(bench, monitor)
    assert monitor.hints[-1].alloc[2] == 6, "the hint did not take the oldest allowed way"
    assert await hint_and_wait(bench, monitor, lines[9], ways=0x0F) == "fetched"
    await finish(bench, monitor)
    assert monitor.hints[-1].alloc[2] == 0
    await bench.run_requests([lines[k] for k in (1, 2, 3, 5, 6, 7)])
    for k in (1, 2, 3, 5, 6, 7):
        assert len(bench.reads_of(lines[k])) == 1, f"line {k} was evicted"
    await bench.run_requests([lines[0], lines[4]])
    assert len(bench.reads_of(lines[0])) == 2 and len(bench.reads_of(lines[4])) == 2
    await finish(bench, monitor)


@cocotb.test()
async def test_hint_on_filling_line(dut):
    """A hint of a line whose read is still out is present and joins no read."""
    bench, monitor = await start(dut, seed=102)
    bench.latency = (300, 300)
    sector = 0x2A4
    slot = bench.request(sector)
    await bench.wait_for(lambda: bench.reads_of(sector), 200, "the demand read on AR")
    assert await hint_and_wait(bench, monitor, sector) == "present"
    await finish(bench, monitor)
    assert len(bench.reads_of(sector)) == 1
    assert errors_of(bench, [slot]) == {slot: RD_OK}


@cocotb.test()
async def test_hint_miss_allocates(dut):
    """A hint of a missing sector allocates, reads it once, answers nobody, and a
    later demand lookup hits the line."""
    bench, monitor = await start(dut, seed=103)
    sectors = [0x3000, 0x3001, 0x3000 + SETS, 0x3001 + SETS]
    for sector in sectors:
        bench.hint(sector)
    assert await decided(bench, monitor, len(sectors)) == ["fetched"] * len(sectors)
    await finish(bench, monitor)
    assert monitor.ends_seen == len(sectors)
    assert not bench.results, "a hint wrote the ROB"
    for sector in sectors:
        assert len(bench.reads_of(sector)) == 1
    await bench.run_requests(sectors)
    for sector in sectors:
        assert len(bench.reads_of(sector)) == 1, f"sector {sector:#x} was read again after its hint"
    await finish(bench, monitor)


@cocotb.test()
async def test_hint_drop_under_reserve(dut):
    """With 64 MSHRs free hints are dropped, with no tag or age change, and demand
    still takes the last 64. With 65 free one hint allocates and the next is dropped."""
    bench, monitor = await start(dut, seed=104)
    bench.set_watchdog(8000)

    # A full set whose lines age in order, for the age check
    aged = same_set(0x1F0, WAYS + 2)
    for sector in aged[:WAYS]:
        await bench.run_requests([sector])

    held = NUM_MSHRS - PF_RESERVE
    await hold_mshrs(bench, 0x20000, held)
    await busy_reaches(bench, held)
    assert await hint_and_wait(bench, monitor, 0x30102) == "dropped"
    assert await hint_and_wait(bench, monitor, aged[WAYS]) == "dropped"

    # Demand may use the last 64
    await hold_mshrs(bench, 0x20000 + held, PF_RESERVE)
    await busy_reaches(bench, NUM_MSHRS)
    for sector in (0x30104, 0x30106):
        assert await hint_and_wait(bench, monitor, sector) == "dropped"
    await finish(bench, monitor, limit=HOLD_CYCLES + 4000)
    for sector in (0x30102, 0x30104, 0x30106, aged[WAYS]):
        assert not bench.reads_of(sector), f"dropped hint of sector {sector:#x} was read"

    # The dropped hint of the full set left its ages: the next miss evicts the oldest
    await bench.run_requests([aged[WAYS + 1]])
    await bench.run_requests(aged[1:WAYS])
    for sector in aged[1:WAYS]:
        assert len(bench.reads_of(sector)) == 1, f"sector {sector:#x} was evicted instead of the oldest"
    await bench.run_requests([aged[0]])
    assert len(bench.reads_of(aged[0])) == 2

    # The boundary: 65 free allow one hint, which leaves 64
    held = NUM_MSHRS - PF_RESERVE - 1
    await hold_mshrs(bench, 0x24000, held)
    await busy_reaches(bench, held)
    bench.set_fate(0x30100, ("delay", HOLD_CYCLES))
    assert await hint_and_wait(bench, monitor, 0x30100) == "fetched"
    await busy_reaches(bench, held + 1)
    assert await hint_and_wait(bench, monitor, 0x30108) == "dropped"
    await finish(bench, monitor, limit=HOLD_CYCLES + 4000)


@cocotb.test()
async def test_hint_drop_no_way(dut):
    """A hint with no allowed way (mask zero, or every allowed way filling) is dropped."""
    bench, monitor = await start(dut, seed=105)
    assert await hint_and_wait(bench, monitor, 0x4000, ways=0) == "dropped"

    # All eight ways filling
    bench.latency = (400, 400)
    full = same_set(0x411, WAYS + 1)
    await bench.feed(full[:WAYS])
    await bench.wait_for(lambda: all(bench.reads_of(sector) for sector in full[:WAYS]), 300, "eight reads")
    assert await hint_and_wait(bench, monitor, full[WAYS]) == "dropped"

    # Ways 0 to 3 filling: a hint limited to them is dropped, one allowed ways 4 to 7 is not
    half = same_set(0x522, 6)
    for sector in half[:4]:
        bench.request(sector, ways=0x0F)
    await bench.wait_for(lambda: all(bench.reads_of(sector) for sector in half[:4]), 300, "four reads")
    assert await hint_and_wait(bench, monitor, half[4], ways=0x0F) == "dropped"
    assert await hint_and_wait(bench, monitor, half[5], ways=0xF0) == "fetched"
    await finish(bench, monitor)
    assert not bench.reads_of(0x4000) and not bench.reads_of(full[WAYS]) and not bench.reads_of(half[4])
    assert len(bench.reads_of(half[5])) == 1


@cocotb.test()
async def test_hint_merge_before_fill(dut):
    """Demand lookups well before a hint's data lands merge into its read and get its data."""
    bench, monitor = await start(dut, seed=106)
    bench.latency = (250, 250)
    sector = 0x5A5
    assert await hint_and_wait(bench, monitor, sector) == "fetched"
    await bench.cycles(30)
    slots = [bench.request(sector) for _ in range(3)]
    await finish(bench, monitor)
    assert errors_of(bench, slots) == {slot: RD_OK for slot in slots}
    assert len(bench.reads_of(sector)) == 1


@cocotb.test()
async def test_hint_merge_racing_fill(dut):
    """A demand lookup of a hint's sector around the cycle its data lands gets the data,
    and the sector is read once, whichever way the merge goes."""
    bench, monitor = await start(dut, seed=107)
    latency = 120
    bench.latency = (latency, latency)

    fills = {}
    merges = []

    def note_fill_and_merge(_taken):
        fill_write = int(dut.fill_write.value)
        fill_mshr = int(dut.fill_mshr.value)
        for port in range(2):
            if (fill_write >> port) & 1:
                fills.setdefault((fill_mshr >> (8 * port)) & 0xFF, bench.cycle)
        offer = int(dut.merge_offer.value)
        accept = int(dut.merge_accept.value)
        for bank in range(2):
            if (offer >> bank) & 1:
                merges.append((bench.cycle, (int(dut.merge_mshr.value) >> (8 * bank)) & 0xFF, (accept >> bank) & 1))

    bench.watchers.append(note_fill_and_merge)

    # How long a lone hint read takes from its R beat to its fill write, and from a
    # request to its lookup's allocation
    probe = 0x6000
    assert await hint_and_wait(bench, monitor, probe) == "fetched"
    await finish(bench, monitor)
    read = bench.reads_of(probe)[0]
    r_cycle = next(cycle for cycle, sent in bench.r_sent if sent is read)
    to_fill = fills[read.rid & 0xFF] - r_cycle

    kinds = {}
    for offset in range(-8, 6):
        sector = 0x6100 + 2 * (offset + 8)
        bench.hint(sector)
        await bench.wait_for(lambda: bench.reads_of(sector), 100, "the hint read on AR")
        read = bench.reads_of(sector)[0]
        target = read.accepted + latency + to_fill + offset
        while bench.cycle < target - 1:
            await RisingEdge(dut.i_clk)
        slot = bench.request(sector)
        first_merge = len(merges)
        await finish(bench, monitor)
        offers = [accepted for _, mshr, accepted in merges[first_merge:] if mshr == read.rid & 0xFF]
        kinds[offset] = "joined" if any(offers) else "refused" if offers else "hit"
        assert errors_of(bench, [slot]) == {slot: RD_OK}, f"offset {offset}"
        assert len(bench.reads_of(sector)) == 1, f"offset {offset}: sector read {len(bench.reads_of(sector))} times"
    dut._log.info(f"demand lookups by offset from the fill write: {kinds}")
    assert monitor.stats["fetched"] == 15
    assert "joined" in kinds.values() and "hit" in kinds.values(), "the offsets did not straddle the fill"


@cocotb.test()
async def test_hint_invalidate_while_filling(dut):
    """An invalidate of a sector whose hint read is out clears the line, the read that
    lands afterwards does not make it valid, and the next hint reads the host's new data."""
    bench, monitor = await start(dut, seed=113)
    bench.latency = (300, 300)
    for everything in (False, True):
        sector = 0x6800 + int(everything)
        assert await hint_and_wait(bench, monitor, sector) == "fetched"
        await bench.wait_for(lambda s=sector: bench.reads_of(s), 100, "the hint read on AR")
        bench.host_write(sector)
        await monitor.invalidate(sector, sector + 1, everything)
        assert len(bench.reads_of(sector)) == 1
        await finish(bench, monitor)

        assert await hint_and_wait(bench, monitor, sector) == "fetched"
        await finish(bench, monitor)
        assert len(bench.reads_of(sector)) == 2
        slot = bench.request(sector)
        await finish(bench, monitor)
        assert len(bench.reads_of(sector)) == 2 and errors_of(bench, [slot]) == {slot: RD_OK}


@cocotb.test()
async def test_hint_error_fill(dut):
    """SLVERR and DECERR on a hint read write one record each, with and without demand
    waiters, the waiters get the error, and the line is not kept."""
    bench, monitor = await start(dut, seed=108)
    bench.latency = (200, 200)
    cases = [("slverr", ERR_ROW_SLVERR, RD_SLVERR, 0), ("decerr", ERR_ROW_DECERR, RD_DECERR, 0),
             ("slverr", ERR_ROW_SLVERR, RD_SLVERR, 3), ("decerr", ERR_ROW_DECERR, RD_DECERR, 2)]
    for number, (fate, reason, answer, waiters) in enumerate(cases):
        sector = 0x7000 + 4 * number
        bench.set_fate(sector, fate)
        records = len(bench.mshr_records)
        assert await hint_and_wait(bench, monitor, sector) == "fetched"
        await bench.cycles(20)
        slots = [bench.request(sector) for _ in range(waiters)]
        await finish(bench, monitor)
        new = bench.mshr_records[records:]
        assert [(record[1], record[6]) for record in new] == [(reason, sector << 6)], (fate, waiters, new)
        assert errors_of(bench, slots) == {slot: answer for slot in slots}

        # Not kept: the next lookup reads memory again
        slot = bench.request(sector)
        await finish(bench, monitor)
        assert len(bench.reads_of(sector)) == 2
        assert errors_of(bench, [slot]) == {slot: RD_OK}


@cocotb.test()
async def test_hint_watchdog_and_late(dut):
    """A hint read retired by the watchdog writes one ROW_TIMEOUT record, with and
    without a waiter, and its response after that is one late response."""
    bench, monitor = await start(dut, seed=109)
    bench.set_watchdog(200)
    for number, waiters in enumerate((0, 2)):
        sector = 0x7800 + 2 * number
        bench.set_fate(sector, "drop")
        records = len(bench.mshr_records)
        assert await hint_and_wait(bench, monitor, sector) == "fetched"
        await bench.cycles(20)
        slots = [bench.request(sector) for _ in range(waiters)]
        await finish(bench, monitor)
        new = bench.mshr_records[records:]
        assert [(record[1], record[6]) for record in new] == [(ERR_ROW_TIMEOUT, sector << 6)], new
        assert errors_of(bench, slots) == {slot: RD_TIMEOUT for slot in slots}

        late = bench.late_events
        old = bench.reads_of(sector)[0]
        bench.send_response(old.port, old.rid, sector)
        await finish(bench, monitor)
        assert bench.late_events == late + 1, "the late response to the hint read was not counted once"
        assert len(bench.mshr_records) == records + 1


@cocotb.test()
async def test_hint_error_records_both_ports(dut):
    """Failed hint reads on both read ports whose records wait together at a held error
    port give exactly one record each once the port is released."""
    bench, monitor = await start(dut, seed=117)
    latency = 150
    bench.latency = (latency, latency)
    cases = {}
    for number in range(8):
        sector = 0x7400 + number
        fate, reason = ("slverr", ERR_ROW_SLVERR) if number % 4 < 2 else ("decerr", ERR_ROW_DECERR)
        bench.set_fate(sector, fate)
        cases[sector] = reason

    # Hold the error port of nh_mshr, keep the cache's open
    bench.err_ready = 1
    offered = []
    bench.watchers.append(lambda _taken: offered.append((bench.cycle, (int(dut.err_valid.value) >> 1) & 1)))
    records = len(bench.mshr_records)
    for sector in cases:
        bench.hint(sector)
    assert await decided(bench, monitor, len(cases)) == ["fetched"] * len(cases)
    await bench.wait_for(lambda: all(bench.reads_of(sector) for sector in cases), 100, "the hint reads on AR")
    reads = [bench.reads_of(sector)[0] for sector in cases]
    for port in range(2):
        assert sum(1 for read in reads if read.port == port) >= 2, f"fewer than two hint reads on port {port}"

    await bench.wait_for(lambda: all(any(sent is read for _, sent in bench.r_sent) for read in reads), 400,
                         "the error responses")
    failed = {id(read) for read in reads}
    beats = {port: [cycle for cycle, sent in bench.r_sent if sent.port == port and id(sent) in failed]
             for port in range(2)}
    assert min(abs(first - second) for first in beats[0] for second in beats[1]) <= 1, beats
    await bench.cycles(24)
    held_from = max(max(cycles) for cycles in beats.values()) + 4
    assert len(bench.mshr_records) == records
    assert all(valid for cycle, valid in offered if cycle >= held_from), "no record offered while the port was held"

    bench.err_ready = 3
    await finish(bench, monitor)
    new = bench.mshr_records[records:]
    dut._log.info(f"error beats by port: {beats}, records: {[(record[0], record[1], record[6]) for record in new]}")
    assert sorted((record[1], record[6]) for record in new) == sorted(
        (reason, sector << 6) for sector, reason in cases.items()), new


@cocotb.test()
async def test_hint_tag_double_error(dut):
    """A hint that meets a tag word with a double error records it, and the line then
    counts as missing, so the hint fetches the sector again."""
    bench, monitor = await start(dut, seed=110)
    sector = 0x5454
    bench.arm_injection(RAM_TAG, 6, True)
    await bench.run_requests([sector])
    await bench.injected(RAM_TAG)
    events = len(bench.cache_events)
    monitor.forget_set(set_of(sector))
    assert await hint_and_wait(bench, monitor, sector) == "fetched"
    await finish(bench, monitor)
    assert [event[1:] for event in bench.cache_events[events:]] == [(ERR_CACHE_TAG_ECC, sector)]
    assert bench.ecc["tag_double"] == 1
    assert len(bench.reads_of(sector)) == 2
    slot = bench.request(sector)
    await finish(bench, monitor)
    assert len(bench.reads_of(sector)) == 2 and errors_of(bench, [slot]) == {slot: RD_OK}


def after(bench, condition, gap, action):
    """Run action in the cycle gap - 1 after the one in which condition first holds, so
    that what it queues is presented gap cycles after that one."""
    state = {"seen": None}

    def watcher(_taken):
        if state["seen"] is None and condition():
            state["seen"] = bench.cycle
        if state["seen"] is not None and bench.cycle == state["seen"] + gap - 1:
            action()
            bench.watchers.remove(watcher)

    bench.watchers.append(watcher)


@cocotb.test()
async def test_hint_lru_double_error(dut):
    """A hint that meets an LRU word with a double error records it once and is still
    decided on the tags: present for a line that is there."""
    bench, monitor = await start(dut, seed=115)
    sector = 0x6565
    bench.arm_injection(RAM_LRU, 2, True)
    await bench.run_requests([sector])
    await bench.injected(RAM_LRU)
    events = len(bench.cache_events)
    assert await hint_and_wait(bench, monitor, sector) == "present"
    await finish(bench, monitor)
    assert [event[1:] for event in bench.cache_events[events:]] == [(ERR_LRU_ECC, sector)]
    assert bench.ecc["lru_double"] == 1
    assert len(bench.reads_of(sector)) == 1


@cocotb.test()
async def test_hint_and_demand_back_to_back(dut):
    """A demand lookup and a hint of one sector one to four cycles apart, in both
    orders: the sector is read once, the hint is present after the demand and
    fetched before it, and the demand gets the data."""
    bench, monitor = await start(dut, seed=111)
    bench.latency = (60, 60)
    sector = 0x8000
    for gap in range(1, 5):
        # Demand first
        sector += 2
        number = len(monitor.hints)
        slot = bench.request(sector)
        after(bench, lambda s=sector: s in bench.issue_log, gap, lambda s=sector: bench.hint(s))
        await decided(bench, monitor, number + 1)
        hint = monitor.hints[number]
        assert hint.outcome == "present", f"demand first, gap {gap}: {hint.outcome}"
        assert hint.taken - bench.issue_log[sector][0] >= gap
        await finish(bench, monitor)
        assert len(bench.reads_of(sector)) == 1 and errors_of(bench, [slot]) == {slot: RD_OK}

        # Hint first
        sector += 2
        number = len(monitor.hints)
        slots = []
        bench.hint(sector)
        after(bench, lambda n=number: len(bench.hint_log) > n, gap,
              lambda s=sector: slots.append(bench.request(s)))
        await decided(bench, monitor, number + 1)
        await finish(bench, monitor)
        hint = monitor.hints[number]
        assert hint.outcome == "fetched", f"hint first, gap {gap}: {hint.outcome}"
        assert bench.issue_log[sector][0] - hint.taken >= gap
        assert len(bench.reads_of(sector)) == 1 and errors_of(bench, slots) == {slots[0]: RD_OK}


@cocotb.test()
async def test_hint_random_mix(dut):
    """Hints and demand lookups over a few hundred sectors with mixed masks, error
    fates, invalidates and stalls, every outcome checked by the monitor."""
    bench, monitor = await start(dut, seed=112)
    bench.latency = (20, 120)
    bench.set_watchdog(600)
    rng = bench.rng
    pool = [0xA000 + rng.randrange(1200) for _ in range(300)]
    masks = [0xFF, 0xFF, 0xF0, 0x0F, 0x3C, 0x00]
    for round_number in range(10):
        bench.rob_ready_prob = 0.8 if round_number % 2 else 1.0
        for port in bench.ports:
            port.arready_prob = 0.7 if round_number % 3 == 1 else 1.0
        for _ in range(800):
            sector = rng.choice(pool)
            roll = rng.random()
            if roll < 0.01:
                bench.set_fate(sector, "slverr")
            elif roll < 0.02:
                bench.set_fate(sector, "decerr")
            elif roll < 0.025:
                bench.set_fate(sector, "drop")
            if rng.random() < 0.45:
                bench.hint(sector, ways=rng.choice(masks))
            else:
                while not bench.free_slots:
                    await RisingEdge(dut.i_clk)
                bench.request(sector, ways=rng.choice(masks))
            if rng.random() < 0.3:
                await RisingEdge(dut.i_clk)
        if round_number == 2:
            for sector in pool[:40]:
                bench.host_write(sector)
            await monitor.invalidate(0xA000, 0xA000 + 1200)
        await finish(bench, monitor, limit=40_000)
    for port in bench.ports:
        port.arready_prob = 1.0
    bench.rob_ready_prob = 1.0
    await monitor.invalidate(everything=True)
    await finish(bench, monitor)
    stats = monitor.stats
    dut._log.info(f"hint outcomes: {dict(stats)}")
    assert stats["present"] and stats["fetched"] and stats["dropped"]



@cocotb.test()
async def test_hint_random_near_reserve(dut):
    """Hints beside a stream of demand misses to a slow memory that keeps the free
    MSHRs around the reserve, so that hints are fetched and dropped by the count."""
    bench, monitor = await start(dut, seed=116)
    bench.latency = (500, 700)
    rng = bench.rng
    next_sector = 0xC000
    for _ in range(2400):
        if rng.random() < 0.6:
            while not bench.free_slots:
                await RisingEdge(dut.i_clk)
            bench.request(next_sector)
        else:
            bench.hint(next_sector, ways=rng.choice([0xFF, 0xF0, 0x0F]))
        next_sector += 1
        if rng.random() < 0.4:
            await RisingEdge(dut.i_clk)
    await finish(bench, monitor, limit=40_000)
    stats = monitor.stats
    dut._log.info(f"hint outcomes: {dict(stats)}")
    assert stats["fetched"] and stats["dropped"]
