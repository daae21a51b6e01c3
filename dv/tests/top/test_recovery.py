"""Top-level tests of maintenance, late responses and the register paths of recovery."""

import bisect
import time
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
import numpy as np

from nh_model import (ADDR_LIMIT, CompletionRecord, EarlyEnd, ErrorRecord, Fmt, JobDesc, JobResult, Reason, Status,
                      TableDesc, invalidated_sectors, poison_row, row_read_retired)
from nhtb import regs
from nhtb.env import Env
from nhtb.resources import check_idle_resources

SECTOR = 64


# Helpers

def tag_counter(start=0x200):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


def one_row_bags(rows):
    return [[row] for row in rows]


class RunClock:
    """Wall time and cycles of one test, for the log."""

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.start = time.monotonic()

    def report(self):
        wall = time.monotonic() - self.start
        self.env.dut._log.info(f"RUN {self.name}: {self.env.cycle} cycles in {wall:.1f} s")


async def wait_until(env, predicate, max_cycles, what, poll=8):
    start = env.cycle
    while not predicate():
        if env.cycle - start > max_cycles:
            env.fail(f"{what} not seen within {max_cycles} cycles")
        await ClockCycles(env.dut.clk, poll)


def first_failed_read(env, start, end, after=0):
    """(address, beats) of the first control read from number after on that overlaps [start, end)."""
    for _, _, address, beats in env.ctrl_reads[after:]:
        if address < end and start < address + 32 * beats:
            return address, beats
    env.fail(f"no control read overlapped [{start:#x}, {end:#x})")


# Invalidate at the top of the address space

async def cache_all(env, queue, tables, tags):
    """Invalidate everything, then read every row once so the cache holds memory as it is now."""
    await env.submit(queue, JobDesc(opcode=3, tag=next(tags)))
    env.model.forget_rows()
    for number, rows in tables:
        await env.submit(queue, env.make_job(number, one_row_bags(rows), next(tags)))
    await env.check()


def change_rows(env, table, rows):
    for row in rows:
        env.mem.write(table.row_address(row), env.random_row(table.fmt, table.dim))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_invalidate_top_of_memory(dut):
    """Invalidate ranges that end in or at the last sector of the address space, and ranges that wrap past it."""
    env = await Env.create(dut, seed=41, max_cycles=200_000)
    clock = RunClock(env, "test_invalidate_top_of_memory")
    env.hbm.set_latency(10, 40)
    await env.setup_queue(0)

    # One 64-byte row per sector: table 0 in the last sectors of memory, table 1 in the first
    rows = 16
    top = env.new_table(rows, 16, Fmt.FP32, stride=SECTOR, base=ADDR_LIMIT - rows * SECTOR)
    bottom = env.new_table(rows, 16, Fmt.FP32, stride=SECTOR, base=0)
    await env.write_table(0, top)
    await env.write_table(1, bottom)
    everything = list(range(rows))
    tables = [(0, everything), (1, everything)]
    tags = tag_counter()
    last = rows - 1

    cases = [
        ("end inside the last sector", top.row_address(8) + 4, ADDR_LIMIT - 40),
        ("end at 2^48 - 1", top.row_address(2), ADDR_LIMIT - 1),
        ("end at the start of the last sector", top.row_address(5) + 60, top.row_address(last)),
        ("only the last sector", ADDR_LIMIT - SECTOR, ADDR_LIMIT - 1),
        ("wrap into the first sectors", top.row_address(13) + 8, bottom.row_address(1) + 16),
        ("wrap from the last byte to 0", ADDR_LIMIT - 1, 0),
        ("end equal to start", top.row_address(4), top.row_address(4)),
    ]
    for name, start, end in cases:
        await cache_all(env, 0, tables, tags)
        change_rows(env, top, everything)
        change_rows(env, bottom, everything)
        dropped = set(invalidated_sectors(start, end))
        env.model.invalidate_range(start, end)
        await env.submit(0, JobDesc(opcode=2, tag=next(tags), inv_start=start, inv_end=end))
        for number, rows_read in tables:
            await env.submit(0, env.make_job(number, one_row_bags(rows_read), next(tags)))
        fresh = [(number, row) for number, table in ((0, top), (1, bottom)) for row in everything
                 if table.row_address(row) // SECTOR in dropped]
        dut._log.info(f"{name}: [{start:#x}, {end:#x}) drops rows {fresh}")
        await env.check()
    await env.finish()
    clock.report()


# Registers and maintenance

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_completion_irq(dut):
    """IRQ_STATUS sets on a completion, o_irq follows it and IRQ_EN, a W1C write clears it."""
    env = await Env.create(dut, seed=42, max_cycles=100_000)
    clock = RunClock(env, "test_completion_irq")
    for queue in range(4):
        await env.setup_queue(queue)
    table = env.new_table(32, 16, Fmt.FP32)
    await env.write_table(0, table)
    tags = tag_counter()

    # Every change of o_irq, with its cycle
    changes = []

    async def watch():
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            value = int(dut.irq.value)
            if value != previous:
                changes.append((get_sim_time("ns"), value))
                previous = value
    cocotb.start_soon(watch())

    async def irq_now():
        await RisingEdge(dut.clk)
        await ReadOnly()
        value = int(dut.irq.value)
        await RisingEdge(dut.clk)
        return value

    async def expect_irq(value, what):
        got = await irq_now()
        summary = await env.read(regs.IRQ_SUMMARY)
        if got != value or summary != value:
            env.fail(f"{what}: o_irq {got:#04x}, IRQ_SUMMARY {summary:#04x}, expected {value:#04x}")

    async def status(queue):
        return await env.qread(queue, regs.IRQ_STATUS)

    # Queue 2 with IRQ_EN set: its bit rises after the record is written
    await env.qwrite(2, regs.IRQ_EN, 1)
    if await env.qread(2, regs.IRQ_EN) != 1:
        env.fail("IRQ_EN does not read back 1")
    await expect_irq(0, "IRQ_EN set with no completion")
    job = await env.submit(2, env.make_job(0, [[1, 2], [3]], next(tags)))
    await env.wait_jobs()
    await wait_until(env, lambda: any(value & 4 for _, value in changes), 500, "o_irq[2] after the completion")
    rise = next(time_ns for time_ns, value in changes if value & 4)
    if rise < job.record_time:
        env.fail(f"o_irq[2] rose at {rise} ns, before its completion record was written at {job.record_time} ns")
    if await status(2) != 1:
        env.fail("IRQ_STATUS of queue 2 is not set after its completion")
    await expect_irq(0b100, "after a completion on queue 2")

    # Writing 0 leaves it, writing 1 clears it
    await env.qwrite(2, regs.IRQ_STATUS, 0)
    await expect_irq(0b100, "after writing 0 to IRQ_STATUS")
    await env.qwrite(2, regs.IRQ_STATUS, 1)
    if await status(2) != 0:
        env.fail("IRQ_STATUS of queue 2 still set after writing 1")
    await expect_irq(0, "after clearing IRQ_STATUS of queue 2")

    # Queue 0 without IRQ_EN: the status sets, the line stays low until IRQ_EN is set
    await env.submit(0, env.make_job(0, [[4]], next(tags), dest=1))
    await env.wait_jobs()
    for _ in range(100):
        if await status(0):
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("IRQ_STATUS of queue 0 not set after its completion")
    await expect_irq(0, "completion on queue 0 with IRQ_EN clear")
    await env.qwrite(0, regs.IRQ_EN, 1)
    await expect_irq(0b1, "IRQ_EN set on queue 0 with its status set")
    await env.qwrite(0, regs.IRQ_EN, 0)
    await expect_irq(0, "IRQ_EN cleared on queue 0")
    await env.qwrite(0, regs.IRQ_STATUS, 1)
    await env.qwrite(0, regs.IRQ_EN, 1)
    await expect_irq(0, "IRQ_EN set on queue 0 after its status was cleared")

    # Two queues at once, cleared one at a time
    await env.submit(0, env.make_job(0, [[5]], next(tags)))
    await env.submit(2, env.make_job(0, [[6]], next(tags)))
    await env.submit(1, env.make_job(0, [[7]], next(tags)))
    await env.wait_jobs()
    await ClockCycles(dut.clk, 50)
    await expect_irq(0b101, "completions on queues 0, 1 and 2 with IRQ_EN on 0 and 2")
    await env.qwrite(0, regs.IRQ_STATUS, 1)
    await expect_irq(0b100, "queue 0 cleared")
    await env.qwrite(2, regs.IRQ_STATUS, 1)
    await expect_irq(0, "queue 2 cleared")
    if await status(1) != 1:
        env.fail("IRQ_STATUS of queue 1 not set after its completion")

    enabled_windows = [(time_ns, value) for time_ns, value in changes if value & ~0b101]
    if enabled_windows:
        env.fail(f"o_irq bits of queues without IRQ_EN rose: {enabled_windows[:4]}")
    await env.finish()
    clock.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_error_log_overflow(dut):
    """More than 32 records: the oldest 32 are kept in order, the rest counted, popping makes room."""
    env = await Env.create(dut, seed=43, max_cycles=200_000)
    clock = RunClock(env, "test_error_log_overflow")
    await env.setup_queue(0, log2_entries=7)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tags = tag_counter()

    # Jobs on a table never written are rejected at dispatch, one record each, in ring order
    async def rejected_jobs(count):
        jobs = []
        for _ in range(count):
            desc = env.make_job(0, [[1]], next(tags), dest=1)
            desc.table = 9
            jobs.append(await env.submit(0, desc))
        await env.wait_jobs()
        await ClockCycles(dut.clk, 100)
        return [ErrorRecord(Reason.TABLE_INVALID, 0, job.desc.tag, 0, 9, 0) for job in jobs]

    async def expect_log(count, overflow, what):
        got = (await env.read(regs.ELOG_COUNT), await env.read(regs.ELOG_OVERFLOW))
        if got != (count, overflow):
            env.fail(f"{what}: ELOG_COUNT, ELOG_OVERFLOW read {got}, expected {(count, overflow)}")

    popped = []

    async def pop(expected):
        for want in expected:
            head = [await env.read(address) for address in (regs.ELOG_HEAD0, regs.ELOG_HEAD1, regs.ELOG_HEAD2,
                                                             regs.ELOG_HEAD3)]
            record, ecc, valid = ErrorRecord.from_head(*head)
            if not valid or ecc or record != want:
                env.fail(f"record {len(popped)} of the log is {record} (VALID {valid}, ECC {ecc}), expected {want}")
            popped.append((record, ecc))
            await env.write(regs.ELOG_POP, 0)

    first = await rejected_jobs(40)
    await expect_log(32, 8, "after 40 records")
    if (await env.read_counters())[Reason.TABLE_INVALID] != 40:
        env.fail("ERR_COUNT[TABLE_INVALID] does not count the 40 events, logged or dropped")
    await pop(first[:4])
    await expect_log(28, 8, "after four pops")

    # Room for four more, the next two are dropped
    second = await rejected_jobs(6)
    await expect_log(32, 10, "after six more records")
    await pop(first[4:32] + second[:4])
    await expect_log(0, 10, "after draining the log")
    if (await env.read(regs.ELOG_HEAD1)) >> 31:
        env.fail("ELOG_HEAD1.VALID is set with the log empty")
    await env.write(regs.ELOG_POP, 0)
    await expect_log(0, 10, "after a pop of the empty log")

    # The bench compares what was popped with every job of the run and clears ELOG_OVERFLOW
    await env.check(records=popped)
    await expect_log(0, 0, "after ELOG_OVERFLOW was written")
    third = await rejected_jobs(1)
    await expect_log(1, 0, "after a record into the emptied log")
    await pop(third)
    await env.finish(records=popped[-1:])
    clock.report()


def reads_of(env, desc, after_ns):
    """Control reads of a job's offsets issued after a time."""
    start, end = desc.offsets, desc.offsets + 4 * (desc.bags + 1)
    return [read for read in env.ctrl_reads
            if read[0] > after_ns and read[2] < end and start < read[2] + 32 * read[3]]


def ring_reads(env, queue, after_ns):
    state = env.queues[queue]
    start, end = state["ring"], state["ring"] + (64 << state["log2"])
    return [read for read in env.ctrl_reads if read[0] > after_ns and start <= read[2] < end]


async def wait_paused(env, queue, max_cycles=20_000):
    start = env.cycle
    while True:
        status = await env.qread(queue, regs.QSTATUS)
        if status & regs.QSTATUS_PAUSED:
            if (status >> 4) & 7:
                env.fail(f"queue {queue} reads PAUSED with {(status >> 4) & 7} jobs in flight")
            return
        if env.cycle - start > max_cycles:
            env.fail(f"queue {queue} not PAUSED within {max_cycles} cycles")
        await ClockCycles(env.dut.clk, 8)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_pause_with_jobs_waiting(dut):
    """PAUSE with jobs in the ring: none is fetched or dispatched while paused, all run in order after."""
    env = await Env.create(dut, seed=44, max_cycles=300_000)
    clock = RunClock(env, "test_pause_with_jobs_waiting")
    env.hbm.set_latency(100, 300)
    for queue in range(3):
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(128, 16, Fmt.FP32))
    tags = tag_counter()

    def bags(count):
        return [[env.rng.randrange(128) for _ in range(4)] for _ in range(count)]

    # Paused before the doorbell
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_PAUSE)
    await wait_paused(env, 0)
    now = get_sim_time("ns")
    waiting = [await env.submit(0, env.make_job(0, bags(3), next(tags), dest=k % 2), ring=False) for k in range(4)]
    await env.qwrite(0, regs.RING_TAIL, 4)
    others = [await env.submit(queue, env.make_job(0, bags(5), next(tags))) for queue in (1, 2) for _ in range(2)]
    await wait_until(env, lambda: all(job.record is not None for job in others), 50_000, "the other queues' records")
    await ClockCycles(dut.clk, 2000)
    await env.consume_records()
    if any(job.record is not None for job in waiting) or any(job.packets or job.writes for job in waiting):
        env.fail("a job of the paused queue completed or output a row")
    if ring_reads(env, 0, now) or any(reads_of(env, job.desc, now) for job in waiting):
        env.fail("a descriptor or offsets of the paused queue was read")
    head = await env.qread(0, regs.RING_HEAD)
    if head != 0:
        env.fail(f"RING_HEAD of the paused queue moved to {head}")
    if any(job.record.status != Status.OK for job in others):
        env.fail("a job of another queue was disturbed by the pause")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.check()

    # Paused while jobs run with more behind them
    running = [await env.submit(0, env.make_job(0, bags(20), next(tags), dest=k % 2)) for k in range(6)]
    await wait_until(env, lambda: running[0].record is not None, 50_000, "the first record")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_PAUSE)
    await wait_paused(env, 0)
    await env.consume_records()
    done = sum(job.record is not None for job in running)
    dut._log.info(f"queue 0 paused after {done} of its 6 jobs completed")
    now = get_sim_time("ns")
    others = [await env.submit(1, env.make_job(0, bags(5), next(tags))) for _ in range(2)]
    await wait_until(env, lambda: all(job.record is not None for job in others), 50_000, "queue 1's records")
    await ClockCycles(dut.clk, 2000)
    await env.consume_records()
    if sum(job.record is not None for job in running) != done:
        env.fail("a job of the paused queue completed while it was PAUSED")
    if any(reads_of(env, job.desc, now) for job in running[done:]):
        env.fail("the offsets of a job of the paused queue were read while it was PAUSED")
    if done == len(running):
        env.fail("every job completed before the pause, so no job was waiting")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.finish()
    clock.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_doorbell_after_queue_reset(dut):
    """A doorbell written right after QSTATUS shows the queue reset has ended: the job runs normally."""
    env = await Env.create(dut, seed=45, max_cycles=200_000)
    clock = RunClock(env, "test_doorbell_after_queue_reset")
    for queue in range(2):
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(128, 16, Fmt.FP32))
    tags = tag_counter()
    status_address = regs.queue_reg(0, regs.QSTATUS)
    tail_address = regs.queue_reg(0, regs.RING_TAIL)

    for round_number, dest in enumerate((0, 1)):
        # Slow reads keep the queue RESETTING for a while
        env.hbm.set_latency(600, 900)
        for _ in range(2):
            bags = [[env.rng.randrange(128) for _ in range(4)] for _ in range(6)]
            await env.submit(0, env.make_job(0, bags, next(tags), dest=dest),
                             early=(Status.ABORTED, Reason.ABORTED))
        other = await env.submit(1, env.make_job(0, [[1, 2, 3]] * 4, next(tags)))
        reads = len(env.hbm.log)
        await wait_until(env, lambda: len(env.hbm.log) > reads, 5_000, "a row read")
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
        env.hbm.set_latency(10, 40)

        # Poll QSTATUS every cycle the slave takes a read. The cycle a read returns
        # RESETTING clear, present the doorbell of the job at ring entry 0.
        responses = env.axil.read_if.r_channel
        dut.s_axil_araddr.value = status_address
        dut.s_axil_arvalid.value = 1
        answers = []
        for _ in range(20_000):
            await RisingEdge(dut.clk)
            if not responses.empty():
                answers.append((env.cycle, int(responses.recv_nowait().rdata)))
                if not answers[-1][1] & regs.QSTATUS_RESETTING:
                    break
        else:
            env.fail("queue 0 still RESETTING after 20,000 cycles")
        dut.s_axil_arvalid.value = 0
        env.scoreboard.drop_waiting(0)
        env.queues[0].update(tail=0, consumed=0)
        job = await env.submit(0, env.make_job(0, [[5, 6], [7]], next(tags), dest=dest), ring=False)
        dut.s_axil_awaddr.value = tail_address
        dut.s_axil_wdata.value = 1
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        seen_reset = sum(1 for _, value in answers if value & regs.QSTATUS_RESETTING)
        taken = {}
        for _ in range(100):
            await RisingEdge(dut.clk)
            for name in ("aw", "w"):
                if name not in taken and int(getattr(dut, f"s_axil_{name}valid").value) and \
                        int(getattr(dut, f"s_axil_{name}ready").value):
                    taken[name] = env.cycle
                    getattr(dut, f"s_axil_{name}valid").value = 0
            if len(taken) == 2:
                break
        else:
            env.fail("the doorbell write was not taken within 100 cycles")
        doorbell_at = max(taken.values())
        response = await env.axil.write_if.b_channel.recv()
        if int(response.bresp):
            env.fail(f"the doorbell write after the queue reset answered BRESP {int(response.bresp)}")
        # The answers of polls still in flight
        await ClockCycles(dut.clk, 20)
        while not responses.empty():
            responses.recv_nowait()
        dut._log.info(f"round {round_number}: {seen_reset} polls read RESETTING, clear at cycle {answers[-1][0]}, "
                      f"doorbell taken at cycle {doorbell_at}")
        if not seen_reset:
            env.fail("no poll read RESETTING, so the reset was over before the first poll")

        await env.check()
        values = (await env.qread(0, regs.RING_HEAD), await env.qread(0, regs.RING_TAIL),
                  await env.qread(0, regs.CPL_TAIL))
        if values != (1, 1, 1):
            env.fail(f"RING_HEAD, RING_TAIL, CPL_TAIL read {values} after the job, expected (1, 1, 1)")
        if job.record.status != Status.OK or other.record.status != Status.OK:
            env.fail("the job after the reset, or the other queue's job, did not complete OK")
    await env.finish()
    await check_idle_resources(env)
    clock.report()


# Late responses across a generation wrap

WATCHDOG_FLOOR = 64
GENERATIONS = 256


class LateReads:
    """Answers the reads of chosen sectors after the watchdog has retired them, with their data inverted.

    A sector is made late before its job is submitted: its bytes are inverted
    in memory until every late response has been taken, and its next read is
    answered LATE_MIN to LATE_MAX cycles late, so always after the read was
    retired. The test checks that each came within the bound of 256
    retirements that the specification puts on a memory system. The cycle
    each response is taken is noted from the R handshakes of both ports.
    """

    LATE_MIN = 100
    LATE_MAX = 2_000

    def __init__(self, env):
        self.env = env
        self.sectors = {}
        self.late = []
        self.per_index = Counter()
        self.taken = {}
        self.flying = [{}, {}]
        self._seen = 0
        cocotb.start_soon(self._run())

    def make_late(self, address):
        env = self.env
        sector = address // SECTOR
        data = env.mem.read(sector * SECTOR, SECTOR)
        self.sectors[sector] = data
        env.mem.write(sector * SECTOR, bytes(byte ^ 0xFF for byte in data))
        env.hbm.delays[sector] = env.rng.randint(self.LATE_MIN, self.LATE_MAX)

    def restore(self):
        for sector, data in self.sectors.items():
            self.env.mem.write(sector * SECTOR, data)

    async def _run(self):
        env = self.env
        dut = env.dut
        ports = [(dut.m_rd0_rvalid, dut.m_rd0_rready, dut.m_rd0_rid),
                 (dut.m_rd1_rvalid, dut.m_rd1_rready, dut.m_rd1_rid)]
        while True:
            await RisingEdge(dut.clk)
            log = env.hbm.log
            while self._seen < len(log):
                read = log[self._seen]
                self._seen += 1
                self.flying[read.port][read.rid] = read
                if read.address // SECTOR in self.sectors:
                    self.late.append(read)
                    self.per_index[read.rid & 0xFF] += 1
            for number, (valid, ready, rid) in enumerate(ports):
                if int(valid.value) and int(ready.value):
                    read = self.flying[number].pop(int(rid.value), None)
                    if read is not None:
                        self.taken[id(read)] = env.cycle


def wrapped_responses(late, taken):
    """Late responses taken after the generation of their MSHR index wrapped past theirs.

    Generations of one index only grow between wraps, so the newest read of
    the index issued before the response was taken tells whether it wrapped.
    """
    by_index = {}
    for read in late:
        by_index.setdefault(read.rid & 0xFF, []).append(read)
    count = 0
    for reads in by_index.values():
        accepted = [read.accepted for read in reads]
        for read in reads:
            newest = reads[bisect.bisect_left(accepted, taken[id(read)]) - 1]
            if (newest.rid >> 8) < (read.rid >> 8):
                count += 1
    return count


def random_fp32_rows(rng, rows, dim):
    """Rows of FP32 values of mixed exponents, made in one go."""
    generator = np.random.default_rng(rng.getrandbits(32))
    sign = generator.integers(0, 2, size=(rows, dim), dtype=np.uint32) << 31
    exponent = generator.integers(110, 141, size=(rows, dim), dtype=np.uint32) << 23
    fraction = generator.integers(0, 1 << 23, size=(rows, dim), dtype=np.uint32)
    return (sign | exponent | fraction).astype("<u4").tobytes()


def rows_output_poisoned(env, jobs, table):
    """Rows of one-row bags written to memory as the poisoned row."""
    poison = poison_row(0, table.dim)
    rows = set()
    for job in jobs:
        desc = job.desc
        offsets = env.model.read_offsets(desc)
        for bag in range(desc.bags):
            if env.mem.read(desc.out_base + bag * desc.out_stride, 4 * table.dim) == poison:
                rows.add(int.from_bytes(env.mem.read(desc.indices + 4 * offsets[bag], 4), "little"))
    return rows


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_generation_wrap(dut):
    """Late responses on both read ports while MSHR IDs are retired past a generation wrap.

    ARREADY stays high, so every read is accepted in the cycle its address is
    first shown. A read accepted in cycle A takes a beat handshaked in cycles
    A + 1 to A + LIMIT + 1 and is retired otherwise, so the handshake cycles
    alone tell which rows fail.
    """
    env = await Env.create(dut, seed=46, max_cycles=4_000_000)
    clock = RunClock(env, "test_generation_wrap")
    await env.setup_queue(0, log2_entries=7)
    for address in (regs.WDOG_RD0, regs.WDOG_RD1):
        await env.write(address, 1)
        if await env.read(address) != WATCHDOG_FLOOR:
            env.fail(f"watchdog limit {address:#x} does not read {WATCHDOG_FLOOR} after writing 1")
    # Reads answered on time come back well inside the limit, most others late
    env.hbm.set_latency(4, 12)
    stalled = LateReads(env)
    late_share = 0.85

    # One row per sector and per bag, each looked up once
    job_rows = 2048
    most_jobs = 80
    rows = job_rows * most_jobs
    table = TableDesc(base=env.alloc(rows * SECTOR, SECTOR), last_row=rows - 1, stride=SECTOR, dim=16, fmt=Fmt.FP32)
    env.mem.write(table.base, random_fp32_rows(env.rng, rows, 16))
    await env.write_table(0, table)
    order = list(range(rows))
    env.rng.shuffle(order)
    tags = tag_counter()
    jobs = []
    target = GENERATIONS + 16
    logged = None
    while True:
        most = max(stalled.per_index.values(), default=0)
        if most >= target:
            break
        if len(jobs) % 8 == 0 and len(jobs) != logged:
            logged = len(jobs)
            dut._log.info(f"{len(jobs)} jobs, {len(env.hbm.log)} reads, {len(stalled.late)} late, "
                          f"most retirements of one MSHR index {most}")
        if len(jobs) == most_jobs:
            env.fail(f"{most_jobs} jobs retired no MSHR index {target} times (most {most})")
        waiting = sum(job.record is None for job in jobs)
        if waiting < 3:
            chunk = order[len(jobs) * job_rows:(len(jobs) + 1) * job_rows]
            for row in chunk:
                if env.rng.random() < late_share:
                    stalled.make_late(table.row_address(row))
            # The expectation is worked out once the run has shown which reads failed
            desc = env.make_job(0, one_row_bags(chunk), next(tags))
            placeholder = JobResult(desc=desc, queue=0, completion=CompletionRecord(), out_row_bytes=4 * table.dim,
                                    table=table)
            jobs.append(await env.submit(0, desc, results=[placeholder]))
        else:
            await ClockCycles(dut.clk, 256)
            await env.consume_records()
    await env.wait_jobs(max_cycles=1_000_000)

    # Every late response is taken, then memory holds the rows again
    await wait_until(env, lambda: len(stalled.taken) == len(env.hbm.log), 2 * LateReads.LATE_MAX,
                     "the last late response", 64)
    await ClockCycles(dut.clk, 100)
    stalled.restore()
    late = list(stalled.late)
    oldest = max(stalled.taken[id(read)] - read.accepted for read in late)
    if oldest >= GENERATIONS * WATCHDOG_FLOOR:
        env.fail(f"a late response came {oldest} cycles after its read, past the bound the memory must keep")
    across = wrapped_responses(late, stalled.taken)
    busiest, most = stalled.per_index.most_common(1)[0]
    dut._log.info(f"{len(jobs)} jobs, {len(env.hbm.log)} reads, {len(late)} late; MSHR index "
                  f"{busiest:#x} retired {most} times; {across} late responses came after their "
                  f"index's generation wrapped; oldest response {oldest} cycles")
    if not across:
        env.fail("no late response arrived after its MSHR index's generation wrapped")

    # A row fails exactly when its beat was handshaked LIMIT + 2 or more cycles after its AR handshake.
    # ARREADY stays high, so every address is accepted in the cycle it is first shown.
    unanswered = [read for read in env.hbm.log if not hasattr(read, "answered")]
    if unanswered:
        env.fail(f"{len(unanswered)} row reads have no R handshake, first at {unanswered[0].address:#x}")
    spans = {read.address // SECTOR - table.base // SECTOR: read.answered - read.accepted for read in env.hbm.log}
    failed = {read.address // SECTOR - table.base // SECTOR for read in env.hbm.log
              if row_read_retired(1, read.accepted, read.accepted, read.answered)}
    edge = Counter(span for span in spans.values() if WATCHDOG_FLOOR <= span <= WATCHDOG_FLOOR + 3)
    poisoned = rows_output_poisoned(env, jobs, table)
    dut._log.info(f"{len(failed)} rows taken {WATCHDOG_FLOOR + 2} or more cycles after their address, "
                  f"{len(poisoned)} output poisoned; answers by cycles after the AR handshake near the limit "
                  f"{dict(sorted(edge.items()))}")
    if poisoned != failed:
        env.fail(f"{len(poisoned - failed)} rows poisoned with their beat in time, first "
                 f"{sorted(poisoned - failed)[:1]}, and {len(failed - poisoned)} pooled with a late beat, first "
                 f"{sorted(failed - poisoned)[:1]}")

    # The model fails those rows, each with one record and one late response
    env.model.row_faults = {table.row_address(row) // SECTOR: Reason.ROW_TIMEOUT for row in failed}
    for job in jobs:
        job.results = [env.expect_result(0, job.desc)]
    env.expected_late = (len(failed), len(failed))
    await env.check(max_cycles=200_000)
    env.model.row_faults = {}
    if env.counters[Reason.ROW_TIMEOUT] != len(failed):
        env.fail(f"ERR_COUNT[ROW_TIMEOUT] is {env.counters[Reason.ROW_TIMEOUT]}, {len(failed)} rows failed")

    # The inverted data of a late response was never cached: the failed rows read memory again
    again = sorted(failed)[:3000]
    await env.submit(0, env.make_job(0, one_row_bags(again), next(tags), dest=1))
    await env.finish(max_cycles=200_000)
    await check_idle_resources(env)
    clock.report()


# Second offsets pass

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_offsets_second_pass(dut):
    """A failed read and a changed offset in the second offsets pass end the job early, before the bad position."""
    env = await Env.create(dut, seed=47, max_cycles=300_000)
    clock = RunClock(env, "test_offsets_second_pass")
    await env.setup_queue(0)
    await env.write_table(0, env.new_table(32, 8, Fmt.FP32))
    tags = tag_counter()
    position = 400

    for kind in ("order", "slverr"):
        bags = [[env.rng.randrange(32) for _ in range(4)] for _ in range(600)]
        desc = env.make_job(0, bags, next(tags), dest=1)
        reason = Reason.CSR_READ if kind == "slverr" else Reason.OFFSET_ORDER
        early = EarlyEnd(Status.REJECTED, reason, "offsets")
        job = await env.submit(0, desc, early=early)
        await env.submit(0, env.make_job(0, [[1, 2], [3]], next(tags), dest=1))

        # Once the first pass has read the position, fail its next read or change it in memory
        start = desc.offsets + 4 * position
        for _ in range(20_000):
            await RisingEdge(dut.clk)
            if any(address <= start < address + 32 * beats for _, _, address, beats in env.ctrl_reads):
                break
        else:
            env.fail(f"offset {position} was never read")
        # The memory model reads its data as it sends the beats, so let the first read finish
        await ClockCycles(dut.clk, 64)
        reads_before = len(env.ctrl_reads)
        if kind == "slverr":
            env.ctrl_faults.append((start, start + 4, "slverr"))
        else:
            previous = int.from_bytes(env.mem.read(start - 4, 4), "little")
            env.mem.write(start, (previous - 1).to_bytes(4, "little"))
        await env.wait_jobs()
        earlier = [read for read in env.ctrl_reads[:reads_before] if read[2] <= start < read[2] + 32 * read[3]]
        if len(earlier) != 1:
            env.fail(f"offset {position} was read {len(earlier)} times before the fault was set, so the second "
                     f"pass had already passed it")
        address, _ = first_failed_read(env, start, start + 4, reads_before)
        early.first_position = (address - desc.offsets) // 4 if kind == "slverr" else position
        dut._log.info(f"{kind}: second read of offset {position} from position {(address - desc.offsets) // 4}; "
                      f"record {job.record.status}, REASON {job.record.reason}, INDEX {job.record.index}, "
                      f"{job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
        await env.check()
    await env.finish()
    clock.report()
