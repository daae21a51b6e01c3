"""nh_cache with nh_mshr: directed cases, the model checker's counterexamples and random traffic."""

from collections import OrderedDict

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from cache_env import (ERR_CACHE_DATA_ECC, ERR_CACHE_TAG_ECC, ERR_LRU_ECC, RAM_DATA, RAM_LRU, RAM_TAG,
                       OKAY, RD_DECERR, RD_OK, RD_SLVERR, RD_TIMEOUT, SECTOR_SPACE, SETS, SLVERR, WAYS, CacheBench,
                       sector_data, set_of)


def same_set(base, count):
    """Sectors that share base's set."""
    return [base + SETS * k for k in range(count)]


async def start(dut, seed=1, **kwargs):
    bench = CacheBench(dut, seed=seed, **kwargs)
    await bench.reset()
    return bench


def errors_of(bench, slots):
    wanted = set(slots)
    return {req.slot: err for req, _, err, _ in bench.results if req.slot in wanted}


@cocotb.test()
async def test_reset_walk_and_first_access(dut):
    """Lookups wait for the 256-cycle reset walk, the read ports accept meanwhile."""
    bench = CacheBench(dut)
    await bench.reset(wait_init=False)
    start_cycle = bench.cycle
    bench.request(0x123)
    saw_rready = False
    while True:
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if int(dut.init_done.value):
            break
        if int(dut.req_ready.value):
            bench.fail("a request was taken during the reset walk")
        saw_rready |= int(dut.rready.value) == 3
    walk = bench.cycle - start_cycle
    assert 250 <= walk <= 262, f"reset walk took {walk} cycles"
    assert saw_rready, "R channels not ready during the reset walk"
    await bench.drain()
    assert len(bench.ar_log) == 1
    assert not bench.cache_events, f"error events after reset: {bench.cache_events}"
    assert bench.ecc["tag_double"] == 0 and bench.ecc["lru_double"] == 0


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with misses, merges and responses in flight; a request presented in
    the first cycle after reset waits for the walk and then completes."""
    bench = await start(dut, seed=41)
    bench.latency = (100, 300)
    for _ in range(3):
        for k in range(200):
            bench.request(0x9000 + (k % 150))
        await bench.cycles(150)
        dut.i_rst_n.value = 0
        await bench.cycles(4)
        await bench.reset(cycles=4, wait_init=False)
        reset_end = bench.cycle
        slot = bench.request(0x9001)
        await bench.drain()
        taken = [req for req, _, _, _ in bench.results if req.slot == slot][-1]
        assert taken.issued - reset_end >= 250, "a lookup ran during the reset walk"
    assert int(dut.mshr_busy.value) == 0


@cocotb.test()
async def test_back_to_back_same_set_misses(dut):
    """Eight misses to one empty set back to back take eight different ways."""
    bench = await start(dut)
    sectors = same_set(0x40, WAYS)
    await bench.run_requests(sectors)
    assert len(bench.ar_log) == WAYS
    await bench.run_requests(sectors)
    assert len(bench.ar_log) == WAYS, "a sector of the set was lost: the misses shared a way"
    # Other bank, same thing with the requests interleaved across both banks
    mixed = same_set(0x41, WAYS) + same_set(0x80, WAYS)
    await bench.run_requests(mixed)
    reads = len(bench.ar_log)
    await bench.run_requests(mixed)
    assert len(bench.ar_log) == reads


@cocotb.test()
async def test_same_set_spacing(dut):
    """Two lookups of one set 1 to 8 cycles apart: the younger sees the older's
    allocation and LRU update whatever the distance between them."""
    bench = await start(dut, seed=37)
    bench.latency = (100, 100)
    for gap in range(1, 9):
        base = 0x20 + 2 * gap
        first, second = same_set(base, 2)
        bench.request(first)
        await bench.cycles(gap)
        bench.request(second)
        await bench.cycles(gap)
        bench.request(first)
        await bench.drain()
        reads = len(bench.ar_log)
        await bench.run_requests([first, second])
        assert len(bench.ar_log) == reads, f"gap {gap}: a line was lost"
        assert len(bench.reads_of(first)) == 1, f"gap {gap}: one sector allocated twice"
    # LRU chain: fill a set, touch two ways a few cycles apart, then two misses
    bench.latency = (20, 20)
    for gap in range(1, 7):
        group = same_set(0x100 + 2 * gap, WAYS)
        await bench.run_requests(group)
        bench.request(group[0])
        await bench.cycles(gap)
        bench.request(group[1])
        await bench.drain()
        newcomers = same_set(0x100 + 2 * gap + SETS * WAYS, 2)
        await bench.run_requests(newcomers)
        reads = len(bench.ar_log)
        await bench.run_requests(group[:2])
        assert len(bench.ar_log) == reads, f"gap {gap}: a just-used way was evicted"


@cocotb.test()
async def test_same_sector_twice(dut):
    """One sector twice in a row is read once (the second merges or hits)."""
    bench = await start(dut)
    await bench.run_requests([0x777, 0x777])
    assert len(bench.reads_of(0x777)) == 1
    await bench.run_requests([0x777])
    assert len(bench.reads_of(0x777)) == 1
    # Three sectors of one set, each twice in a row, with a slow memory
    bench.latency = (150, 150)
    sectors = same_set(0x10, 3)
    await bench.run_requests([s for s in sectors for _ in range(2)])
    for sector in sectors:
        assert len(bench.reads_of(sector)) == 1, f"sector {sector:#x} read twice"


@cocotb.test()
async def test_hot_sector_64(dut):
    """One sector 64 times while its miss is outstanding: one read, 64 correct answers."""
    bench = await start(dut)
    bench.latency = (300, 300)
    slots = await bench.run_requests([0x2468] * 64)
    assert len(bench.reads_of(0x2468)) == 1
    assert all(err == RD_OK for err in errors_of(bench, slots).values())
    # Same with the ROB stalling
    bench.rob_ready_prob = 0.5
    await bench.run_requests([0x3579] * 64)
    assert len(bench.reads_of(0x3579)) == 1


@cocotb.test()
async def test_all_ways_filling_bypass(dut):
    """A miss to a set whose ways are all filling bypasses: its own MSHR, no line."""
    bench = await start(dut)
    bench.latency = (400, 400)
    sectors = same_set(0x155, WAYS)
    for sector in sectors:
        bench.request(sector)
    await bench.cycles(40)
    bypass = 0x155 + SETS * WAYS
    bench.request(bypass)
    bench.request(bypass)
    await bench.drain()
    assert len(bench.reads_of(bypass)) == 2, "a bypass miss was merged into"
    bench.latency = (20, 20)
    await bench.run_requests(sectors)
    assert len(bench.ar_log) == WAYS + 2, "a filling way was given away"
    await bench.run_requests([bypass])
    assert len(bench.reads_of(bypass)) == 3, "the bypass miss wrote a line"


@cocotb.test()
async def test_lru_order(dut):
    """Hits and misses in one set follow a true-LRU model of eight ways."""
    bench = await start(dut, seed=7)
    pool = same_set(0x2A, 12)
    model = OrderedDict()
    for step in range(160):
        sector = bench.rng.choice(pool)
        expect_miss = sector not in model
        if expect_miss:
            if len(model) == WAYS:
                model.popitem(last=False)
            model[sector] = True
        else:
            model.move_to_end(sector)
        before = len(bench.ar_log)
        await bench.run_requests([sector])
        missed = len(bench.ar_log) > before
        assert missed == expect_miss, f"step {step}: sector {sector:#x} missed={missed}, model says {expect_miss}"


@cocotb.test()
async def test_invalidate_during_misses(dut):
    """Invalidate while misses are in flight: later requests see the host's update."""
    bench = await start(dut, seed=3)
    bench.latency = (300, 300)
    sectors = [0x1000 + 7 * k for k in range(24)]
    for sector in sectors:
        bench.request(sector)
    await bench.cycles(60)
    for sector in sectors[:12]:
        bench.host_write(sector)
    await bench.invalidate(start=sectors[0], limit=sectors[11] + 1)
    # New requests after the walk must get version 1 of the rewritten sectors
    for sector in sectors:
        bench.request(sector)
    await bench.drain()
    reads = len(bench.ar_log)
    # Lines filled by misses issued before the walk stay invalid
    await bench.run_requests(sectors[:12])
    assert len(bench.ar_log) <= reads + 12

    # The filling way of an invalidated line is not given away (the message
    # model's counterexample): start a miss in every way of a set, invalidate
    # while they are in flight, then miss again. The walk takes 256 cycles, so
    # the reads must take longer.
    bench.latency = (900, 900)
    group = same_set(0x3333 & (SETS - 1), WAYS)
    for sector in group:
        bench.request(sector)
    await bench.cycles(30)
    for sector in group:
        bench.host_write(sector)
    await bench.invalidate(everything=True)
    others = same_set((0x3333 & (SETS - 1)) + SETS * WAYS, WAYS)
    for sector in others + group:
        bench.request(sector)
    await bench.drain()
    before = len(bench.ar_log)
    await bench.run_requests(group + others)
    # The new misses bypassed while the old fills were in flight, and the old
    # fills landed in invalid lines, so all sixteen miss again
    assert len(bench.ar_log) == before + 2 * WAYS


@cocotb.test()
async def test_invalidate_top_of_space(dut):
    """Ranges that end in the last sector of the 48-bit space, at 2^48 - 1, or wrap
    past it drop exactly the sectors they overlap."""
    bench = await start(dut, seed=47)
    top = SECTOR_SPACE - 1
    space = 1 << 48
    watch = [top - 3, top - 2, top - 1, top, 0, 1, 2, 3]
    cases = [
        ((top - 1) * 64 + 5, space - 10, {top - 1, top}),
        (top * 64, space - 1, {top}),
        ((top - 3) * 64, space - 1, {top - 3, top - 2, top - 1, top}),
        ((top - 2) * 64, space - 64, {top - 2, top - 1}),
        ((top - 1) * 64 + 8, 0x50, {top - 1, top, 0, 1}),
        (top * 64, 0x40, {top, 0}),
        (0, space - 1, set(watch)),
        (0x1050, 0x1040, set(watch)),
        (0x80, 0x80, set()),
    ]
    for start_byte, end_byte, expected in cases:
        await bench.run_requests(watch)
        reads = {sector: len(bench.reads_of(sector)) for sector in watch}
        for sector in watch:
            bench.host_write(sector)
        await bench.invalidate_bytes(start_byte, end_byte)
        await bench.run_requests(watch)
        refetched = {sector for sector in watch if len(bench.reads_of(sector)) > reads[sector]}
        assert refetched == expected, (f"[{start_byte:#x}, {end_byte:#x}): refetched "
                                       f"{sorted(refetched)}, expected {sorted(expected)}")


@cocotb.test()
async def test_dropped_then_lookup_and_late_on_reused_id(dut):
    """A dropped read times out, the sector is looked up again, and a late
    response on the reused ID is dropped."""
    bench = await start(dut, seed=5)
    bench.set_watchdog(64)
    victim = 0x4F1
    bench.set_fate(victim, "drop")
    slots = await bench.run_requests([victim, victim])
    assert set(errors_of(bench, slots).values()) == {RD_TIMEOUT}
    old = bench.reads_of(victim)[0]
    await bench.run_requests([victim])
    assert bench.results[-1][2] == RD_OK, "the sector was not read again after the timeout"

    # Walk the allocation pointer round until the dropped read's MSHR is used again
    bench.set_watchdog(4096)
    bench.latency = (150, 150)
    index = old.rid & 0xFF
    sector = 0x8000
    reused = None
    while reused is None:
        bench.request(sector)
        sector += 1
        await bench.cycles(1)
        for read in bench.ar_log[-4:]:
            if read.rid & 0xFF == index and read is not old and read.sector != victim:
                reused = read
        if sector > 0x8000 + 600:
            bench.fail(f"MSHR {index} was not allocated again")
    assert reused.rid >> 8 == ((old.rid >> 8) + 1) & 0xFF, "generation did not advance by one"
    late = bench.late_events
    bench.send_response(reused.port, old.rid, victim)
    await bench.drain()
    assert bench.late_events == late + 1, "the late response was not dropped and counted"


@cocotb.test()
async def test_blocked_ar(dut):
    """Port 0's AR blocked: its reads time out, whether presented or queued, and
    the presented read's response after the block is dropped as late."""
    bench = await start(dut, seed=11)
    bench.set_watchdog(100)
    bench.ports[0].blocked = True
    sectors = [0x6000 + k for k in range(20)]
    for sector in sectors:
        bench.error_sectors.setdefault(sector, set()).add(RD_TIMEOUT)
    slots = [bench.request(sector) for sector in sectors]
    await bench.wait_for(lambda: not bench.outstanding, 3000, "every request answered")
    outcomes = list(errors_of(bench, slots).values())
    assert outcomes.count(RD_TIMEOUT) >= 2 and outcomes.count(RD_OK) >= 5, outcomes
    assert int(dut.arvalid.value) & 1, "the presented read was withdrawn"
    late = bench.late_events
    bench.ports[0].blocked = False
    await bench.drain()
    assert bench.late_events == late + 1
    # Both ports work afterwards
    more = [0x7000 + k for k in range(20)]
    slots = await bench.run_requests(more)
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    assert {read.port for read in bench.ar_log if read.sector in more} == {0, 1}


@cocotb.test()
async def test_steer_from_blocked_port(dut):
    """New reads leave a port whose AR is stuck 32 cycles after the stall began and
    come back once it accepts; with both ports stuck every read retires, then
    traffic resumes. The bench checks the mark and every allocation each cycle."""
    bench = await start(dut, seed=43)
    bench.set_watchdog(200)
    bench.latency = (20, 40)

    async def trickle(sectors, gap=2):
        slots = []
        for sector in sectors:
            slots.append(bench.request(sector))
            await bench.cycles(gap)
        return slots

    # Port 0 stalls: only reads waiting for its AR when the stall began, or
    # given to it in the 32 cycles after, may fail
    port = bench.ports[0]
    port.blocked = True
    first = len(bench.allocs)
    slots = await trickle([0x20000 + k for k in range(400)])
    await bench.wait_for(lambda: not bench.outstanding, 3000, "every request answered")
    allocs = bench.allocs[first:]
    stall = port.stall_start
    late_to_port0 = [cycle for cycle, number in allocs if number == 0 and cycle >= stall + 32]
    assert not late_to_port0, f"reads given to the stuck port after the mark: {late_to_port0[:4]}"
    before_mark = [cycle for cycle, number in allocs if number == 0 and cycle >= stall]
    outcomes = list(errors_of(bench, slots).values())
    failed = outcomes.count(RD_TIMEOUT)
    waiting = sum(1 for cycle, number in allocs if number == 0 and cycle < stall) - len(
        [read for read in bench.ar_log if read.port == 0 and read.sector >= 0x20000])
    dut._log.info(f"steering: stall at {stall}, {len(before_mark)} reads to port 0 before the mark, "
                  f"{failed} timed out, {outcomes.count(RD_OK)} answered")
    assert 1 <= failed <= waiting + len(before_mark), (failed, waiting, len(before_mark))
    assert len(before_mark) <= 64
    assert outcomes.count(RD_OK) + failed == len(slots)
    assert int(dut.port_blocked.value) == 1, "the mark did not hold while AR stayed stuck"

    # Release: the presented read goes out and its response is late, and the
    # port takes new reads again
    late = bench.late_events
    port.blocked = False
    await bench.drain()
    assert bench.late_events == late + 1
    reads = len(bench.ar_log)
    slots = await bench.run_requests([0x21000 + k for k in range(200)])
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    assert {read.port for read in bench.ar_log[reads:]} == {0, 1}, "the released port got no reads"

    # Both ports stall: every read retires, nothing hangs, then both work again
    for each in bench.ports:
        each.blocked = True
    slots = await trickle([0x22000 + k for k in range(120)])
    await bench.wait_for(lambda: not bench.outstanding, 3000, "every request retired")
    assert set(errors_of(bench, slots).values()) == {RD_TIMEOUT}
    assert int(dut.port_blocked.value) == 3
    late = bench.late_events
    for each in bench.ports:
        each.blocked = False
    await bench.drain()
    assert bench.late_events == late + 2
    reads = len(bench.ar_log)
    slots = await bench.run_requests([0x23000 + k for k in range(200)])
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    assert {read.port for read in bench.ar_log[reads:]} == {0, 1}


@cocotb.test()
async def test_error_responses(dut):
    """SLVERR and DECERR reach every waiter, and the line is not kept."""
    bench = await start(dut, seed=13)
    bench.latency = (120, 120)
    bench.set_fate(0x901, "slverr")
    bench.set_fate(0x902, "decerr")
    slots = await bench.run_requests([0x901] * 12 + [0x902] * 12)
    errors = errors_of(bench, slots)
    assert sorted(errors.values()) == [RD_SLVERR] * 12 + [RD_DECERR] * 12
    # Beyond 16 waiters the rest go round again: they join the error fill if
    # they get in before its tag update, else they miss and read again
    bench.set_fate(0x903, "slverr")
    slots = await bench.run_requests([0x903] * 24)
    outcomes = list(errors_of(bench, slots).values())
    assert outcomes.count(RD_SLVERR) >= 16, outcomes
    assert outcomes.count(RD_SLVERR) + outcomes.count(RD_OK) == 24, outcomes
    assert len(bench.reads_of(0x903)) == (1 if RD_OK not in outcomes else 2)
    slots = await bench.run_requests([0x901, 0x902])
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    assert len(bench.reads_of(0x901)) == 2 and len(bench.reads_of(0x902)) == 2


@cocotb.test()
async def test_slow_read_among_fast(dut):
    """One slow read among many fast ones on reused MSHRs is neither retired early nor in the way."""
    bench = await start(dut, seed=17)
    bench.set_watchdog(400)
    bench.set_fate(0x5151, ("delay", 350))
    slow = bench.request(0x5151)
    await bench.run_requests([0xA000 + k for k in range(700)])
    assert len(bench.reads_of(0x5151)) == 1
    assert errors_of(bench, [slow]) == {slow: RD_OK}


@cocotb.test()
async def test_failed_reads_keep_r_flowing(dut):
    """Reads that fail or come back late cost their port no more than good ones:
    every beat offered in time is taken within a few cycles and used, and only
    the failed and late sectors fail."""
    bench = await start(dut, seed=59)
    limit = 100
    bench.set_watchdog(limit)
    bench.latency = (10, 10)
    sectors = [0x70000 + k for k in range(1600)]
    # Faults crowd into the first few hundred reads, so that any cost they put
    # on R adds up and the reads behind them expire in turn
    faulty = bench.rng.sample(sectors[:400], 90)
    expected = {sector: RD_OK for sector in sectors}
    for k, sector in enumerate(faulty):
        if k < 30:
            bench.set_fate(sector, ("delay", limit + bench.rng.randint(50, 150)))
            expected[sector] = RD_TIMEOUT
        else:
            fate = bench.rng.choice(["slverr", "decerr"])
            bench.set_fate(sector, fate)
            expected[sector] = RD_SLVERR if fate == "slverr" else RD_DECERR
    slots = await bench.run_requests(sectors, limit=40_000)

    # The memory model answers due reads one a cycle in random order, so a
    # good read can still be offered too late, and then it rightly fails
    def offered_late(sector):
        return all(read.offered > read.accepted + limit for read in bench.reads_of(sector))

    mine = set(slots)
    wrong = []
    offered_too_late = 0
    for req, _, err, _ in bench.results:
        if req.slot not in mine or err == expected[req.sector]:
            continue
        if err == RD_TIMEOUT and offered_late(req.sector):
            offered_too_late += 1
        else:
            wrong.append((req.sector, err))
    assert not wrong, f"{len(wrong)} requests ended wrongly, first {wrong[:8]}"
    dut._log.info(f"longest RREADY stall under a beat: {bench.longest_r_stall} cycles")
    assert bench.longest_r_stall <= 4, f"RREADY held low for {bench.longest_r_stall} cycles"
    assert bench.late_events == 30 + offered_too_late


@cocotb.test()
async def test_watchdog_window(dut):
    """A response well inside LIMIT is used; one at LIMIT + 3 after AR is late."""
    bench = await start(dut, seed=19)
    limit = 200
    bench.set_watchdog(limit)
    bench.set_fate(0x111, ("delay", limit - 8))
    bench.set_fate(0x222, ("delay", limit + 3))
    slots = await bench.run_requests([0x111, 0x222])
    assert errors_of(bench, slots) == {slots[0]: RD_OK, slots[1]: RD_TIMEOUT}
    assert bench.late_events == 1


@cocotb.test()
async def test_answer_on_other_port(dut):
    """A response carrying a waiting read's ID on the other read port is late,
    whether it comes in the same cycle as the read's own answer or before it:
    it is dropped and counted, and the read takes only the answer of its port."""
    bench = await start(dut, seed=47)
    bench.latency = (300, 300)
    cases = [
        # sector, fate of the real read, response on the other port, cycles ahead of the real one
        (0x3301, "ok", OKAY, 0),
        (0x3302, "slverr", OKAY, 0),
        (0x3303, "ok", SLVERR, 0),
        (0x3304, "ok", OKAY, 120),
    ]
    for sector, fate, other_resp, lead in cases:
        bench.set_fate(sector, fate)
        late = bench.late_events
        slot = bench.request(sector)
        await bench.wait_for(lambda sector=sector: bench.reads_of(sector), 200, f"the read of {sector:#x}")
        read = bench.reads_of(sector)[0]
        # Data the bench never wrote, so the row check fails if it is taken
        bench.send_response(1 - read.port, read.rid, sector, data=sector_data(sector, 7), resp=other_resp,
                            due=read.due - lead)
        await bench.drain()
        assert bench.late_events == late + 1, f"{sector:#x}: the other port's response was not counted late"
        expect = RD_SLVERR if fate == "slverr" else RD_OK
        assert errors_of(bench, [slot]) == {slot: expect}, f"{sector:#x}: {errors_of(bench, [slot])}"
        answered = [cycle for req, _, _, cycle in bench.results if req.slot == slot][-1]
        assert answered >= read.due, f"{sector:#x}: replayed at {answered}, before its own answer at {read.due}"
        assert len(bench.reads_of(sector)) == 1


@cocotb.test()
async def test_ecc_recovery(dut):
    """Double errors in tag, data and LRU words are recovered without wrong data."""
    bench = await start(dut, seed=23)

    # Data: corrupt the fill of a line, then hit it
    bench.arm_injection(RAM_DATA, 4, True)
    await bench.run_requests([0x321])
    await bench.injected(RAM_DATA)
    await bench.run_requests([0x321])
    assert len(bench.reads_of(0x321)) == 2
    assert any(event[1] == ERR_CACHE_DATA_ECC and event[2] == 0x321 for event in bench.cache_events)
    assert bench.ecc["data_double"] == 1

    # Tag: corrupt the next tag write, an allocation, then look the set up
    bench.arm_injection(RAM_TAG, 6, True)
    await bench.run_requests([0x654])
    await bench.injected(RAM_TAG)
    await bench.run_requests([0x654, 0x654])
    assert any(event[1] == ERR_CACHE_TAG_ECC for event in bench.cache_events)
    await bench.run_requests([0x654])

    # LRU: corrupt the next LRU write, then use the set
    bench.arm_injection(RAM_LRU, 2, True)
    await bench.run_requests([0x987])
    await bench.injected(RAM_LRU)
    await bench.run_requests([0x987])
    assert any(event[1] == ERR_LRU_ECC for event in bench.cache_events)

    # Single errors are corrected and counted
    single_before = bench.ecc["data_single"]
    bench.arm_injection(RAM_DATA, 9, False)
    await bench.run_requests([0x246])
    await bench.injected(RAM_DATA)
    await bench.run_requests([0x246])
    assert bench.ecc["data_single"] == single_before + 1
    assert len(bench.reads_of(0x246)) == 1


@cocotb.test()
async def test_ecc_single_counted_once(dut):
    """One flipped bit in a cached data, tag or LRU word is corrected and counted
    once however often the line is hit, back to back or spaced out."""
    bench = await start(dut, seed=53)

    async def hammer(sector):
        slots = await bench.run_requests([sector] * 40)
        for _ in range(12):
            slots += await bench.run_requests([sector])
        assert set(errors_of(bench, slots).values()) == {RD_OK}

    # Data: the line is dropped and read again once, and the data is right throughout
    bench.arm_injection(RAM_DATA, 9, False)
    await bench.run_requests([0x4242])
    await bench.injected(RAM_DATA)
    await hammer(0x4242)
    assert bench.ecc["data_single"] == 1, bench.ecc
    assert len(bench.reads_of(0x4242)) == 2
    await bench.run_requests([0x4242])
    assert len(bench.reads_of(0x4242)) == 2, "the refetched line was not kept"

    # Tag: the corrected set is written back by the first lookup that reads it
    bench.arm_injection(RAM_TAG, 6, False)
    await bench.run_requests([0x5353])
    await bench.injected(RAM_TAG)
    await hammer(0x5353)
    assert bench.ecc["tag_single"] == 1, bench.ecc
    assert len(bench.reads_of(0x5353)) == 1

    # LRU: likewise
    bench.arm_injection(RAM_LRU, 3, False)
    await bench.run_requests([0x6464])
    await bench.injected(RAM_LRU)
    await hammer(0x6464)
    assert bench.ecc["lru_single"] == 1, bench.ecc
    assert len(bench.reads_of(0x6464)) == 1

    # Two lines of one bank with a flipped bit each, hit alternately: two counts
    for sector, bit in ((0x7070, 12), (0x7270, 40)):
        bench.arm_injection(RAM_DATA, bit, False)
        await bench.run_requests([sector])
        await bench.injected(RAM_DATA)
    await bench.run_requests([0x7070, 0x7270] * 20)
    assert bench.ecc["data_single"] == 3, bench.ecc
    assert bench.ecc["data_double"] == 0 and bench.ecc["tag_double"] == 0 and bench.ecc["lru_double"] == 0


@cocotb.test()
async def test_ecc_double_counted_once(dut):
    """A double error in a cached data, tag or LRU word, hit 52 times back to back
    and spaced out, gives one event and one count with every answer right. A tag
    or LRU word found by the invalidate walk reports the set's lowest sector."""
    bench = await start(dut, seed=61)

    async def hammer(sector):
        slots = await bench.run_requests([sector] * 40)
        for _ in range(12):
            slots += await bench.run_requests([sector])
        assert set(errors_of(bench, slots).values()) == {RD_OK}

    for ram, reason, name, sector, bit in ((RAM_DATA, ERR_CACHE_DATA_ECC, "data", 0x4343, 4),
                                           (RAM_TAG, ERR_CACHE_TAG_ECC, "tag", 0x5454, 6),
                                           (RAM_LRU, ERR_LRU_ECC, "lru", 0x6565, 2)):
        events_before = len(bench.cache_events)
        bench.arm_injection(ram, bit, True)
        await bench.run_requests([sector])
        await bench.injected(ram)
        await hammer(sector)
        events = bench.cache_events[events_before:]
        assert [(reason, sector)] == [event[1:] for event in events], (name, events)
        assert bench.ecc[f"{name}_double"] == 1, (name, bench.ecc)

    # The walk meets the word before any lookup does
    for ram, reason, name, sector in ((RAM_TAG, ERR_CACHE_TAG_ECC, "tag", 0x2F7A3),
                                      (RAM_LRU, ERR_LRU_ECC, "lru", 0x3E6B1)):
        events_before = len(bench.cache_events)
        bench.arm_injection(ram, 6, True)
        await bench.run_requests([sector])
        await bench.injected(ram)
        await bench.invalidate(everything=True)
        events = bench.cache_events[events_before:]
        assert [(reason, sector % SETS)] == [event[1:] for event in events], (name, events)
        assert bench.ecc[f"{name}_double"] == 2, (name, bench.ecc)
    assert bench.ecc["data_single"] == 0 and bench.ecc["tag_single"] == 0 and bench.ecc["lru_single"] == 0


@cocotb.test()
async def test_three_bad_lines_in_a_bank(dut):
    """Double errors in three data lines of one bank, hit in turn: every answer is
    right, and each line is counted and logged at least once and at most once per
    lookup, since a bank drops only two lines at a time."""
    bench = await start(dut, seed=67)
    lines = [0x1100, 0x1202, 0x1304]
    for sector in lines:
        bench.arm_injection(RAM_DATA, 4, True)
        await bench.run_requests([sector])
        await bench.injected(RAM_DATA)
    slots = await bench.run_requests(lines * 10)
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    events = [index for _, reason, index in bench.cache_events if reason == ERR_CACHE_DATA_ECC]
    dut._log.info(f"events per line: {[events.count(sector) for sector in lines]}")
    assert sorted(set(events)) == lines, events
    assert all(1 <= events.count(sector) <= 10 for sector in lines), events
    assert bench.ecc["data_double"] == len(events)


@cocotb.test()
async def test_data_events_with_error_port_held(dut):
    """The cache's error port is held back while two data double errors wait and
    lookups of another corrupted line keep coming: new requests wait for room in
    the event FIFO, and each corrupted line reports once however many lookups
    meet it."""
    bench = await start(dut, seed=59)
    first, second = 0x1A0, 0x2C4
    for sector in (first, second):
        bench.arm_injection(RAM_DATA, 4, True)
        await bench.run_requests([sector])
        await bench.injected(RAM_DATA)
    bench.err_ready = 2
    bench.request(first)
    bench.request(first)
    await bench.cycles(40)
    slots = [bench.request(second) for _ in range(8)]
    await bench.cycles(300)
    assert bench.queues[0], "requests were taken with no room left for their error events"
    bench.err_ready = 3
    await bench.drain()
    assert set(errors_of(bench, slots).values()) == {RD_OK}
    events = [index for _, reason, index in bench.cache_events if reason == ERR_CACHE_DATA_ECC]
    assert events == [first, second], events
    assert bench.ecc["data_double"] == 2


@cocotb.test()
async def test_random_mixed(dut):
    """Random hits, misses, errors, drops, invalidates and ROB stalls; all returns to free."""
    bench = await start(dut, seed=29)
    rng = bench.rng
    bench.set_watchdog(300)
    bench.latency = (10, 200)
    bench.rob_ready_prob = 0.8
    bench.ports[0].arready_prob = 0.7
    pool = [rng.randrange(1 << 20) for _ in range(200)] + same_set(0x77, 14)
    for round_index in range(6):
        for _ in range(400):
            sector = rng.choice(pool)
            roll = rng.random()
            if roll < 0.01:
                bench.set_fate(sector, "slverr")
            elif roll < 0.02:
                bench.set_fate(sector, "decerr")
            elif roll < 0.03:
                bench.set_fate(sector, "drop")
            elif roll < 0.04:
                bench.set_fate(sector, ("delay", 400))
            bench.request(sector)
            if rng.random() < 0.5:
                await bench.cycles(1)
        if round_index % 2 == 1:
            for sector in rng.sample(pool, 20):
                bench.host_write(sector)
            await bench.invalidate(everything=round_index == 3, start=0, limit=1 << 19)
    await bench.drain(40_000)
    assert len(bench.results) == 2400


@cocotb.test()
async def test_throughput(dut):
    """Sustained requests per cycle on all-hit and all-miss traffic."""
    bench = await start(dut, seed=31)
    hot = list(range(0x10000, 0x10000 + 1024))
    await bench.run_requests(hot, limit=40_000)

    # All hits: both banks always have a request waiting
    first = len(bench.accepted)
    even = [s for s in hot if s % 2 == 0]
    odd = [s for s in hot if s % 2 == 1]
    reads = len(bench.ar_log)
    stream = []
    for _ in range(1000):
        stream += [bench.rng.choice(even), bench.rng.choice(odd)]
    await bench.feed(stream)
    await bench.drain(40_000)
    assert len(bench.ar_log) == reads, "an all-hit run missed"
    taken = bench.accepted[first:]
    hit_rate = len(taken) / (taken[-1] - taken[0] + 1)

    # All misses, memory latency fixed at 200 cycles
    bench.latency = (200, 200)
    first = len(bench.accepted)
    first_read = len(bench.ar_log)
    await bench.feed([0x40000 + k for k in range(1500)])
    await bench.drain(40_000)
    taken = bench.accepted[first:]
    miss_rate = len(taken) / (taken[-1] - taken[0] + 1)
    reads = bench.ar_log[first_read:]
    # Steady state: leave out the first 256 reads, which fill the MSHRs
    steady = reads[256:]
    read_rate = len(steady) / (steady[-1].accepted - steady[0].accepted + 1)
    dut._log.info(f"throughput: all hits {hit_rate:.3f} requests/cycle, all misses {miss_rate:.3f} "
                  f"requests/cycle ({read_rate:.3f} reads/cycle after the MSHRs filled)")
    assert hit_rate > 1.5, f"all-hit rate {hit_rate:.3f} requests/cycle"
    assert read_rate > 1.0, f"all-miss rate {read_rate:.3f} reads/cycle"
