"""nh_regs bench: every kind of 32-bit counter across its top, and a clear in the cycle of an increment."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from nh_structs import Record
from test_regs import PF_COUNT, REG_PF_COUNT, RESP_OKAY, SEED, start

TOP = (1 << 32) - 1
NUM_SOURCES = 10
NUM_RAMS = 10
RAM_CSRBUF = 2
CACHE_BANKS = 2
ERR_LATE_RESPONSE = 27
LOG_DEPTH = 32

REG_ELOG_COUNT = 0x0080
REG_ELOG_OVERFLOW = 0x0084
REG_ERR_COUNT = 0x0100
REG_ECC_COUNT = 0x0180
REG_CACHE_COUNT = 0x0200

ERR_EVENT = Record("err_event_t", [("reason", 5), ("queue", 3), ("job_tag", 16), ("bag", 16), ("table_id", 6),
                                   ("index", 64), ("row_bag", 1)])
ECC_COUNT = Record("ecc_count_t", [("single", 2), ("double", 2)])
LOOKUP_COUNT = Record("lookup_count_t", [("hit", 1), ("miss", 1), ("queue", 3)])


def expected_count(start, steps, clears):
    """The specification's counter: 32 bits that wrap, and a clear that leaves zero in the cycle of an increment."""
    value = start
    for cycle in sorted(set(steps) | set(clears)):
        value = 0 if cycle in clears else (value + steps.get(cycle, 0)) & TOP
    return value


class Counter:
    """One counter: its register address, the largest increment of one cycle, and how the ports give it one."""

    def __init__(self, bench, name, address, limit):
        self.bench = bench
        self.dut = bench.dut
        self.name = name
        self.address = address
        self.limit = limit

    def drive(self, step):
        """Drive the inputs for an increment of step at the next rising edge."""
        raise NotImplementedError

    def taken(self):
        """The increment that the ports show at this rising edge."""
        raise NotImplementedError

    def register(self):
        """The register handle and the counter's place in it, or None where the ports reach the top."""
        return None

    async def load(self, value):
        """Put the counter at value, through the ports where they can, else by loading its register."""
        handle, index = self.register()
        # The unit's own step checks would take the load for a wrong step, so they are off around it
        self.dut.i_checks_off.value = 1
        await FallingEdge(self.dut.i_clk)
        word = handle.value.to_unsigned()
        word &= ~(TOP << (32 * index))
        handle.value = word | value << (32 * index)
        await ClockCycles(self.dut.i_clk, 2)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_checks_off.value = 0
        await FallingEdge(self.dut.i_clk)
        return value

    async def read(self):
        value, resp = await self.bench.read(self.address)
        assert resp == RESP_OKAY, f"{self.name}: read answered {resp}"
        return value


class ErrorCount(Counter):
    """ERR_COUNT of one reason, fed by one error source."""

    def __init__(self, bench, reason, source):
        super().__init__(bench, f"ERR_COUNT[{reason}]", REG_ERR_COUNT + 4 * reason, 1)
        self.reason = reason
        self.source = source

    def drive(self, step):
        dut = self.dut
        event = ERR_EVENT.pack(reason=self.reason, queue=self.source % 8, job_tag=self.source)
        dut.i_err_event.value = event << (ERR_EVENT.width * self.source)
        dut.i_err_valid.value = step << self.source

    def taken(self):
        valid = self.dut.i_err_valid.value.to_unsigned() & self.dut.o_err_ready.value.to_unsigned()
        return valid >> self.source & 1

    def register(self):
        return self.dut.u_regs.u_elog.err_count_r, self.reason


class OverflowCount(ErrorCount):
    """ELOG_OVERFLOW, which counts the events that find the log full."""

    def __init__(self, bench, reason, source):
        super().__init__(bench, reason, source)
        self.name = "ELOG_OVERFLOW"
        self.address = REG_ELOG_OVERFLOW

    def register(self):
        return self.dut.u_regs.u_elog.overflow_r, 0


class EccCount(Counter):
    """ECC_SINGLE or ECC_DOUBLE of one RAM outside nh_regs."""

    def __init__(self, bench, ram, double):
        kind = "double" if double else "single"
        super().__init__(bench, f"ECC_{kind.upper()}[{ram}]", REG_ECC_COUNT + 8 * ram + 4 * double, 3)
        self.ram = ram
        self.kind = kind

    def drive(self, step):
        self.dut.i_ecc_count.value = ECC_COUNT.pack(**{self.kind: step}) << (ECC_COUNT.width * self.ram)

    def taken(self):
        counts = self.dut.i_ecc_count.value.to_unsigned() >> (ECC_COUNT.width * self.ram)
        return ECC_COUNT.unpack(counts & ((1 << ECC_COUNT.width) - 1))[self.kind]

    def register(self):
        elog = self.dut.u_regs.u_elog
        return (elog.ecc_double_r if self.kind == "double" else elog.ecc_single_r), self.ram


class CacheCount(Counter):
    """CACHE_HIT or CACHE_MISS of one queue, one outcome a bank."""

    def __init__(self, bench, queue, miss):
        kind = "miss" if miss else "hit"
        super().__init__(bench, f"CACHE_{kind.upper()}[{queue}]", REG_CACHE_COUNT + 8 * queue + 4 * miss,
                         CACHE_BANKS)
        self.queue = queue
        self.kind = kind
        self.rng = random.Random(SEED + 20 + queue)

    def drive(self, step):
        # The banks without an outcome of ours report one of another queue or the other kind
        word = 0
        for bank in range(CACHE_BANKS):
            if bank < step:
                outcome = LOOKUP_COUNT.pack(queue=self.queue, **{self.kind: 1})
            else:
                other = self.rng.choice([queue for queue in range(8) if queue != self.queue])
                outcome = LOOKUP_COUNT.pack(queue=other, hit=1) if self.rng.random() < 0.5 else \
                    LOOKUP_COUNT.pack(queue=self.queue, **{"hit" if self.kind == "miss" else "miss": 1})
            word |= outcome << (LOOKUP_COUNT.width * bank)
        self.dut.i_lookup_count.value = word

    def taken(self):
        counts = self.dut.i_lookup_count.value.to_unsigned()
        total = 0
        for bank in range(CACHE_BANKS):
            outcome = LOOKUP_COUNT.unpack(counts >> (LOOKUP_COUNT.width * bank) & ((1 << LOOKUP_COUNT.width) - 1))
            total += outcome["queue"] == self.queue and outcome[self.kind]
        return total

    def register(self):
        cache = self.dut.u_regs.u_cache_count
        return (cache.miss_r if self.kind == "miss" else cache.hit_r), self.queue


class PrefetchRowsDropped(Counter):
    """PF_ROWS_DROPPED, whose increments of up to 2^17 - 1 reach the top through the ports in 32,769 cycles."""

    def __init__(self, bench):
        super().__init__(bench, "PF_ROWS_DROPPED", REG_PF_COUNT + 8, (1 << 17) - 1)

    def drive(self, step):
        self.dut.i_pf_count.value = PF_COUNT.pack(rows_dropped=step)

    def taken(self):
        return PF_COUNT.unpack(self.dut.i_pf_count.value.to_unsigned())["rows_dropped"]

    async def load(self, value):
        # Clear, then whole steps of the largest increment and one step for the rest
        assert await self.bench.write(self.address, 0) == RESP_OKAY
        await FallingEdge(self.dut.i_clk)
        cycles, rest = divmod(value, self.limit)
        self.drive(self.limit)
        await ClockCycles(self.dut.i_clk, cycles)
        await FallingEdge(self.dut.i_clk)
        self.drive(rest)
        await FallingEdge(self.dut.i_clk)
        self.drive(0)
        await FallingEdge(self.dut.i_clk)
        return value


class Run:
    """Increments taken at each rising edge after a load, and the cycles in which a write clears the counter."""

    def __init__(self, counter, start_value):
        self.counter = counter
        self.start_value = start_value
        self.steps = {}
        self.clears = {}
        self.active = True

    async def watch(self):
        bench = self.counter.bench
        while self.active:
            await RisingEdge(bench.dut.i_clk)
            step = self.counter.taken()
            # The bench's cycle count moves on this same edge, so it is read once the edge is over
            await FallingEdge(bench.dut.i_clk)
            if step:
                self.steps[bench.cycle] = step

    def expected(self):
        return expected_count(self.start_value, self.steps, self.clears)


async def check_counter(counter, rng):
    dut = counter.dut
    bench = counter.bench
    counter.drive(0)

    # Up to the top and over it, one increment at a time
    value = await counter.load(TOP - 2)
    got = await counter.read()
    assert got == value, f"{counter.name}: load of {value:#x} reads {got:#x}"
    for want in (TOP - 1, TOP, 0, 1):
        counter.drive(1)
        await FallingEdge(dut.i_clk)
        counter.drive(0)
        await FallingEdge(dut.i_clk)
        got = await counter.read()
        assert got == want, f"{counter.name}: {got:#x} after one increment, expected {want:#x}"

    # Random increments across the top
    run = Run(counter, await counter.load(TOP - rng.randrange(1, 4 * counter.limit)))
    watcher = cocotb.start_soon(run.watch())
    for _ in range(12):
        counter.drive(rng.randint(max(1, counter.limit // 2), counter.limit))
        await FallingEdge(dut.i_clk)
    counter.drive(0)
    await FallingEdge(dut.i_clk)
    run.active = False
    await watcher
    got = await counter.read()
    assert got == run.expected(), f"{counter.name}: {got:#x} after {run.steps}, expected {run.expected():#x}"
    assert sum(run.steps.values()) > TOP - run.start_value, f"{counter.name}: the increments did not reach the top"

    # A clear in the cycle of an increment that takes the counter over the top. An increment of one from the top
    # would read zero whether the clear won or not, so such a counter waits one below it.
    top = TOP if counter.limit > 1 else TOP - 1
    run = Run(counter, await counter.load(top))
    watcher = cocotb.start_soon(run.watch())
    state = {"writes": len(bench.w_cycles), "after": 0}

    async def drive():
        while state["after"] < 6:
            if len(bench.w_cycles) > state["writes"]:
                counter.drive(counter.limit if state["after"] == 0 else rng.randint(1, counter.limit))
                state["after"] += 1
            else:
                counter.drive(0)
            await FallingEdge(dut.i_clk)
        counter.drive(0)

    driver = cocotb.start_soon(drive())
    assert await bench.write(counter.address, rng.randrange(1 << 32)) == RESP_OKAY
    clear_cycle = bench.w_cycles[-1] + 1
    run.clears[clear_cycle] = True
    await driver
    await FallingEdge(dut.i_clk)
    run.active = False
    await watcher
    assert run.steps.get(clear_cycle, 0) == counter.limit, \
        f"{counter.name}: increments {run.steps} do not meet the clear in cycle {clear_cycle}"
    assert min(run.steps) == clear_cycle, f"{counter.name}: increments {run.steps} before the clear"
    got = await counter.read()
    assert got == run.expected(), \
        f"{counter.name}: {got:#x} after a clear in cycle {clear_cycle} and increments {run.steps}, " \
        f"expected {run.expected():#x}"


@cocotb.test()
async def error_counters_wrap(dut):
    """ERR_COUNT of two reasons, one of them the late response that the log leaves out, across the top."""
    bench = await start(dut)
    rng = random.Random(SEED + 30)
    ERR_EVENT.check_port(dut.i_err_event, NUM_SOURCES)
    for reason in (rng.randrange(1, ERR_LATE_RESPONSE), ERR_LATE_RESPONSE):
        await check_counter(ErrorCount(bench, reason, rng.randrange(NUM_SOURCES)), rng)


@cocotb.test()
async def overflow_counter_wraps(dut):
    """ELOG_OVERFLOW across the top, once the log holds its 32 records."""
    bench = await start(dut)
    rng = random.Random(SEED + 31)
    counter = OverflowCount(bench, rng.randrange(1, ERR_LATE_RESPONSE), rng.randrange(NUM_SOURCES))
    counter.drive(1)
    await ClockCycles(dut.i_clk, LOG_DEPTH)
    await FallingEdge(dut.i_clk)
    counter.drive(0)
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    count, _ = await bench.read(REG_ELOG_COUNT)
    assert count == LOG_DEPTH, f"ELOG_COUNT {count} after {LOG_DEPTH} events"
    await check_counter(counter, rng)


@cocotb.test()
async def ecc_counters_wrap(dut):
    """ECC_SINGLE and ECC_DOUBLE of a RAM outside nh_regs across the top, with up to three words a cycle."""
    bench = await start(dut)
    rng = random.Random(SEED + 32)
    ECC_COUNT.check_port(dut.i_ecc_count, NUM_RAMS)
    for double in (0, 1):
        await check_counter(EccCount(bench, rng.randrange(RAM_CSRBUF, NUM_RAMS), double), rng)


@cocotb.test()
async def cache_counters_wrap(dut):
    """CACHE_HIT and CACHE_MISS of a queue across the top, with an outcome from each bank in one cycle."""
    bench = await start(dut)
    rng = random.Random(SEED + 33)
    LOOKUP_COUNT.check_port(dut.i_lookup_count, CACHE_BANKS)
    for miss in (0, 1):
        await check_counter(CacheCount(bench, rng.randrange(8), miss), rng)


@cocotb.test()
async def prefetch_counter_clear_at_top(dut):
    """PF_ROWS_DROPPED brought to the top through its port, across it, and cleared in the cycle of an increment."""
    bench = await start(dut)
    await check_counter(PrefetchRowsDropped(bench), random.Random(SEED + 34))
