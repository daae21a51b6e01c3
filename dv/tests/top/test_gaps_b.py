"""Top-level tests of resources after recovery, answers on the wrong port, ring wraps, registers and long stalls."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nh_model import ErrorRecord, Fmt, JobDesc, Ram, Reason, Status
from nhtb import regs
from nhtb.env import Env
from nhtb.resources import ROB_SLOTS, check_idle_resources, read_probes

SECTOR = 64
MSHRS = 256


def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def wait_until(env, predicate, max_cycles, what, poll=8):
    start = env.cycle
    while not predicate():
        if env.cycle - start > max_cycles:
            env.fail(f"{what} not seen within {max_cycles} cycles")
        await ClockCycles(env.dut.clk, poll)


def sector_table(env, rows):
    """An FP32 table of dimension 16 with one row per sector, so every row is one read of its own."""
    return env.new_table(rows, 16, Fmt.FP32, stride=SECTOR, base=env.alloc(rows * SECTOR, SECTOR))


# Resources after abort and timeout

class PeakProbes:
    """Least free gather-buffer slots and most busy MSHRs, sampled every cycle while running."""

    def __init__(self, env):
        self.env = env
        self.least_rob_free = ROB_SLOTS
        self.most_mshr_busy = 0
        self.running = True
        read_probes(env)
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        rob_free = dut.probe_rob_free
        mshr_busy = dut.probe_mshr_busy
        while self.running:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.least_rob_free = min(self.least_rob_free, int(rob_free.value))
            self.most_mshr_busy = max(self.most_mshr_busy, int(mshr_busy.value))

    def stop(self):
        self.running = False


async def full_job(env, table_number, first_row, tags, what):
    """One job of 32 rows of 32 sectors each, every row looked up twice in a row, behind a slow memory.

    A bag takes rows a, a, b, b. Two lookups of a sector take two
    gather-buffer slots and at most one MSHR, so the first eight rows fill
    all 512 slots while their 256 sectors hold every MSHR. The probes must
    show both at their limit, and the outputs must equal the model.
    """
    env.hbm.set_fixed_latency(2_000)
    rows = list(range(first_row, first_row + 32))
    bags = [[row for row in rows[start:start + 2] for _ in range(2)] for start in range(0, 32, 2)]
    peak = PeakProbes(env)
    await env.submit(0, env.make_job(table_number, bags, next(tags), dest=1))
    await env.check(max_cycles=60_000)
    peak.stop()
    env.dut._log.info(f"{what}: least free gather-buffer slots {peak.least_rob_free}, most busy MSHRs "
                      f"{peak.most_mshr_busy}")
    if peak.least_rob_free != 0 or peak.most_mshr_busy != MSHRS:
        env.fail(f"{what}: the job did not use every resource at once (least free gather-buffer slots "
                 f"{peak.least_rob_free}, most busy MSHRs {peak.most_mshr_busy})")
    await check_idle_resources(env)
    env.hbm.set_latency(20, 60)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_resources_after_abort(dut):
    """After an abort and after a row read timeout, every resource is free and one job can use them all."""
    env = await Env.create(dut, seed=61, max_cycles=60_000)
    for queue in range(2):
        await env.setup_queue(queue)
    await env.write(regs.WDOG_RD0, 8_000)
    await env.write(regs.WDOG_RD1, 8_000)
    table = sector_table(env, 4096)
    await env.write_table(0, table)
    wide = env.new_table(64, 512, Fmt.FP32, base=env.alloc(64 * 2048, SECTOR))
    await env.write_table(1, wide)
    tags = tag_counter(0x700)

    # Abort with two jobs of queue 0 in flight and reads outstanding
    env.hbm.set_latency(300, 500)
    for _ in range(3):
        bags = [[env.rng.randrange(2048, 4000) for _ in range(8)] for _ in range(30)]
        await env.submit(0, env.make_job(0, bags, next(tags), dest=1), early=(Status.ABORTED, Reason.ABORTED))
    await env.submit(1, env.make_job(0, [[env.rng.randrange(2048, 4000) for _ in range(4)]] * 8, next(tags)))
    for _ in range(500):
        if (await env.qread(0, regs.QSTATUS) >> 4) & 7 >= 2:
            break
        await ClockCycles(dut.clk, 4)
    else:
        env.fail("two jobs of queue 0 were never in flight together")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
    for _ in range(2_000):
        if await env.qread(0, regs.QSTATUS) & regs.QSTATUS_PAUSED:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 0 never read PAUSED after the abort")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.check()
    await check_idle_resources(env)
    await full_job(env, 1, 0, tags, "after the abort")

    # A row read that is never answered, retired at a 300-cycle limit
    await env.write(regs.WDOG_RD0, 300)
    await env.write(regs.WDOG_RD1, 300)
    sector = table.base // SECTOR + 4000
    env.hbm.drops[sector] = 1
    env.model.row_faults[sector] = Reason.ROW_TIMEOUT
    await env.submit(0, env.make_job(0, [[4000, 4001], [4002]], next(tags)))
    await env.check()
    env.model.row_faults.clear()
    await check_idle_resources(env)
    await env.write(regs.WDOG_RD0, 8_000)
    await env.write(regs.WDOG_RD1, 8_000)
    await full_job(env, 1, 32, tags, "after the timeout")
    await env.finish()


# Answers on the wrong read port

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_answer_on_wrong_port(dut):
    """An answer with a waiting read's ID on the other port is late: dropped, counted, and the read's own answer used."""
    env = await Env.create(dut, seed=62, max_cycles=40_000)
    await env.setup_queue(0)
    env.hbm.set_latency(20, 40)
    table = sector_table(env, 64)
    await env.write_table(0, table)
    tags = tag_counter(0x800)

    # The stray answer is taken 600, 2 and 1 cycles before the read's own, with it and
    # one cycle after it, with data and with an error
    cases = [(offset, resp) for offset in (-600, -3, -2, -1, 0) for resp in (0, 2)]
    for number, (offset, resp) in enumerate(cases):
        row = 10 + number
        sector = table.row_address(row) // SECTOR
        env.hbm.delays[sector] = 800
        job = await env.submit(0, env.make_job(0, [[row, 1], [2]], next(tags)))
        await wait_until(env, lambda: any(read.address // SECTOR == sector for read in env.hbm.log), 5_000,
                         f"the read of row {row}")
        read = next(read for read in env.hbm.log if read.address // SECTOR == sector)
        while env.cycle < read.due + offset - 1:
            await RisingEdge(dut.clk)
        wrong = bytes(byte ^ 0xFF for byte in env.mem.read(sector * SECTOR, SECTOR))
        stray = await env.hbm.send_stray(1 - read.port, read.rid, int.from_bytes(wrong, "little"), resp)
        await wait_until(env, lambda: hasattr(stray, "answered"), 200, "the stray answer taken", poll=1)
        if job.record is not None and read.due > env.cycle:
            env.fail(f"case {number}: the job completed on the stray answer, before its own")
        env.expected_late = (number + 1, number + 1)
        await env.check()
        dut._log.info(f"case {number}: read on port {read.port} ID {read.rid:#06x} due at {read.due}, stray "
                      f"RRESP {resp} taken at {stray.answered}, own answer taken at "
                      f"{getattr(read, 'answered', None)}")
    await check_idle_resources(env)
    await env.finish()


# Ring wraps and a full completion ring

def ring_entries_read(env, queue):
    """Ring entries of a queue in the order the engine read them."""
    state = env.queues[queue]
    start, end = state["ring"], state["ring"] + (64 << state["log2"])
    entries = []
    for _, _, address, beats in env.ctrl_reads:
        if start <= address < end:
            if (address - start) % 64 or beats % 2:
                env.fail(f"queue {queue}: ring read of {beats} beats at {address:#x} is not whole descriptors")
            entries += [(address - start) // 64 + k for k in range(beats // 2)]
    return entries


async def setup_rings(env, queue, ring_log2, cpl_log2):
    """A queue with rings of its own sizes; the bench's completion ring follows CPL_SIZE."""
    await env.setup_queue(queue, log2_entries=ring_log2, enable=False)
    state = env.queues[queue]
    state["cpl"] = env.alloc(32 << cpl_log2, 32)
    env.scoreboard.set_cpl_ring(queue, state["cpl"], cpl_log2)
    await env.qwrite(queue, regs.CPL_BASE_LO, state["cpl"] & 0xFFFFFFFF)
    await env.qwrite(queue, regs.CPL_BASE_HI, state["cpl"] >> 32)
    await env.qwrite(queue, regs.CPL_SIZE, cpl_log2)
    await env.qwrite(queue, regs.QCTRL, regs.QCTRL_ENABLE)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ring_wraps(dut):
    """Every queue's descriptor and completion rings wrap several times with small rings of different sizes."""
    env = await Env.create(dut, seed=63, max_cycles=30_000)
    env.hbm.set_latency(10, 40)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter(0x900)
    sizes = {queue: (1 + queue % 3, 1 + (queue + 1) % 3) for queue in range(8)}
    for queue, (ring_log2, cpl_log2) in sizes.items():
        await setup_rings(env, queue, ring_log2, cpl_log2)
    counts = {queue: 3 * (1 << max(sizes[queue])) + 1 for queue in range(8)}

    # Software keeps at most a ring's worth of descriptors ahead of RING_HEAD
    heads = {queue: 0 for queue in range(8)}
    while any(env.queues[queue]["tail"] < counts[queue] for queue in range(8)):
        for queue in range(8):
            state = env.queues[queue]
            if state["tail"] >= counts[queue]:
                continue
            heads[queue] = await env.qread(queue, regs.RING_HEAD)
            if state["tail"] - heads[queue] < 1 << state["log2"]:
                bags = [[env.rng.randrange(64) for _ in range(env.rng.randint(1, 3))]
                        for _ in range(env.rng.randint(1, 3))]
                await env.submit(queue, env.make_job(0, bags, next(tags), dest=env.rng.getrandbits(1)))
        await env.consume_records()
        await ClockCycles(dut.clk, 16)
    await env.check()
    for queue in range(8):
        ring_log2, cpl_log2 = sizes[queue]
        values = (await env.qread(queue, regs.RING_HEAD), await env.qread(queue, regs.RING_TAIL),
                  await env.qread(queue, regs.CPL_TAIL), await env.qread(queue, regs.CPL_HEAD))
        if values != (counts[queue],) * 4:
            env.fail(f"queue {queue}: RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD read {values}, expected "
                     f"{counts[queue]} each")
        want = [k % (1 << ring_log2) for k in range(counts[queue])]
        got = ring_entries_read(env, queue)
        if got != want:
            env.fail(f"queue {queue}: ring entries read in the order {got}, expected {want}")
    await check_idle_resources(env)
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_full_completion_ring(dut):
    """A completion ring of two entries that software does not consume holds back descriptor fetches."""
    env = await Env.create(dut, seed=64, max_cycles=30_000)
    env.hbm.set_latency(10, 40)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter(0xA00)
    await setup_rings(env, 0, 4, 1)
    await setup_rings(env, 1, 4, 4)
    jobs = [await env.submit(0, env.make_job(0, [[k, k + 1], [k + 2]], next(tags), dest=k % 2)) for k in range(7)]
    others = [await env.submit(1, env.make_job(0, [[k]], next(tags))) for k in range(4)]

    async def expect_counts(head, tail, what):
        await ClockCycles(dut.clk, 2_000)
        got = (await env.qread(0, regs.RING_HEAD), await env.qread(0, regs.CPL_TAIL))
        entries = ring_entries_read(env, 0)
        if got != (head, tail) or entries != list(range(head)):
            env.fail(f"{what}: RING_HEAD, CPL_TAIL read {got} and entries {entries} were read, expected "
                     f"({head}, {tail}) and entries 0 to {head - 1}")
        done = sum(job.record is not None for job in jobs)
        if done != tail:
            env.fail(f"{what}: {done} records written, CPL_TAIL reads {tail}")

    # Two entries promised, none consumed: the third descriptor waits
    await expect_counts(2, 2, "nothing consumed")
    await env.qwrite(0, regs.CPL_HEAD, 1)
    await expect_counts(3, 3, "one record consumed")
    await env.qwrite(0, regs.CPL_HEAD, 3)
    await expect_counts(5, 5, "three records consumed")
    if any(job.record is None for job in others):
        env.fail("queue 1 was held back by the full completion ring of queue 0")
    await env.qwrite(1, regs.CPL_HEAD, 4)
    env.queues[1]["consumed"] = 4

    # The ring runs on once software consumes
    await env.check()
    if await env.qread(0, regs.RING_HEAD) != 7:
        env.fail("RING_HEAD of queue 0 is not 7 once every record was consumed")
    await env.finish()
    await check_idle_resources(env)


# Interrupts of every queue at once

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_interrupts(dut):
    """All eight completion interrupts raised at once, then cleared, by IRQ_STATUS and by IRQ_EN."""
    env = await Env.create(dut, seed=65, max_cycles=20_000)
    await env.write_table(0, env.new_table(32, 16, Fmt.FP32))
    tags = tag_counter(0xB00)
    for queue in range(8):
        await env.setup_queue(queue)
        await env.qwrite(queue, regs.IRQ_EN, 1)

    async def expect_irq(value, what):
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        line = int(dut.irq.value)
        await RisingEdge(dut.clk)
        summary = await env.read(regs.IRQ_SUMMARY)
        statuses = [await env.qread(queue, regs.IRQ_STATUS) for queue in range(8)]
        if line != value or summary != value:
            env.fail(f"{what}: o_irq {line:#04x}, IRQ_SUMMARY {summary:#04x}, expected {value:#04x}")
        return statuses

    for round_number in range(2):
        for queue in range(8):
            await env.submit(queue, env.make_job(0, [[queue, 1], [2]], next(tags), dest=queue % 2))
        await env.check()
        statuses = await expect_irq(0xFF, "a completion on every queue")
        if statuses != [1] * 8:
            env.fail(f"IRQ_STATUS of the queues read {statuses} with every interrupt raised")
        remaining = 0xFF
        for queue in range(8):
            # The first round clears the status, the second masks the line and then clears
            if round_number == 0:
                await env.qwrite(queue, regs.IRQ_STATUS, 1)
            else:
                await env.qwrite(queue, regs.IRQ_EN, 0)
            remaining &= ~(1 << queue)
            statuses = await expect_irq(remaining, f"queue {queue} {'cleared' if round_number == 0 else 'masked'}")
        if round_number == 1:
            if statuses != [1] * 8:
                env.fail(f"IRQ_STATUS read {statuses} after IRQ_EN was cleared, expected every status kept")
            for queue in range(8):
                await env.qwrite(queue, regs.IRQ_STATUS, 1)
                await env.qwrite(queue, regs.IRQ_EN, 1)
            await expect_irq(0, "every status cleared and IRQ_EN set again")
    await env.finish()
    await check_idle_resources(env)


# Register writes with partial WSTRB, and counters cleared by a write

async def raw_write(env, address, data, strobe):
    """One AXI4-Lite write with a strobe of our choice; returns BRESP."""
    dut = env.dut
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = strobe
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    waiting = {"aw", "w"}
    for _ in range(2_000):
        await ReadOnly()
        taken = {name for name in waiting if int(getattr(dut, f"s_axil_{name}ready").value)}
        await RisingEdge(dut.clk)
        for name in taken:
            getattr(dut, f"s_axil_{name}valid").value = 0
        waiting -= taken
        if not waiting:
            break
    else:
        env.fail(f"register write {address:#06x} with WSTRB {strobe:#x} not taken within 2,000 cycles")
    for _ in range(2_000):
        channel = env.axil.write_if.b_channel
        if not channel.empty():
            return int(channel.recv_nowait().bresp)
        await RisingEdge(dut.clk)
    env.fail(f"register write {address:#06x} with WSTRB {strobe:#x} not answered within 2,000 cycles")


STROBES = [0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0x5, 0x6]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_register_strobes_and_counter_clear(dut):
    """A write with WSTRB not all ones answers SLVERR and has no effect on any register; counters clear on a write."""
    env = await Env.create(dut, seed=66, max_cycles=20_000)
    await env.setup_queue(0)
    await env.setup_queue(1)
    table = env.new_table(32, 16, Fmt.FP32)
    await env.write_table(0, table)
    tags = tag_counter(0xC00)

    # Something in every counter and in the log: 33 rejections fill the log and drop one,
    # a single flip in a descriptor word counts in ECC_SINGLE and a double flip rejects a job
    for _ in range(33):
        desc = env.make_job(0, [[1]], next(tags), dest=1)
        desc.table = 9
        await env.submit(0, desc)
    await env.write(regs.ECC_INJECT, Ram.DESC | (2 << 16) | (1 << 31))
    await env.write_table(1, table, check=False)
    await env.submit(1, env.make_job(1, [[3, 4]], next(tags)))
    await env.wait_jobs()
    await env.write(regs.ECC_INJECT, Ram.DESC | (1 << 8) | (4 << 16) | (1 << 31))
    await env.write_table(2, table, check=False)
    desc = env.make_job(2, [[5]], next(tags))
    await env.submit(1, desc, results=[env.model.run(desc, 1, None, Reason.TABLE_ECC)])
    await env.wait_jobs()
    await ClockCycles(dut.clk, 100)
    problems = env.scoreboard.check(False)
    if problems:
        env.fail(f"{len(problems)} problems in the jobs of the setup, first: {problems[0]}")
    # Queue 0's 33 rejections come first and in ring order, so the log keeps the first 32
    # and drops the last one and the TABLE_ECC record
    kept = [ErrorRecord(Reason.TABLE_INVALID, 0, job.desc.tag, 0, 9, 0) for job in env.scoreboard.jobs[0][:32]]

    # Every register once, and every queue register of queue 1, before and after a partial write
    addresses = [address for address in (
        regs.ID, regs.VERSION, regs.STATUS, regs.WDOG_CTRL, regs.WDOG_RD0, regs.WDOG_RD1, regs.WDOG_OUT,
        regs.ECC_INJECT, regs.IRQ_SUMMARY, regs.TD_BASE_LO, regs.TD_BASE_HI, regs.TD_LAST_ROW, regs.TD_CFG,
        regs.TD_COMMIT, regs.TD_VALID_LO, regs.TD_VALID_HI, regs.ELOG_COUNT, regs.ELOG_OVERFLOW, regs.ELOG_POP,
        regs.ELOG_HEAD0, regs.ELOG_HEAD1, regs.ELOG_HEAD2, regs.ELOG_HEAD3)]
    addresses += [regs.err_count(reason) for reason in range(32)]
    addresses += [regs.ecc_single(ram) for ram in range(9)] + [regs.ecc_double(ram) for ram in range(9)]
    addresses += [regs.queue_reg(1, offset) for offset in range(0, 0x3C, 4)]
    await env.qwrite(1, regs.IRQ_EN, 1)
    readable = [address for address in addresses if address != regs.ELOG_POP]

    async def snapshot():
        return {address: await env.read(address) for address in readable}

    before = await snapshot()
    if before[regs.ELOG_COUNT] != 32 or before[regs.ELOG_OVERFLOW] != 2 or \
            before[regs.err_count(Reason.TABLE_INVALID)] != 33 or before[regs.ecc_single(Ram.DESC)] < 1 or \
            before[regs.ecc_double(Ram.DESC)] < 1 or before[regs.queue_reg(1, regs.IRQ_STATUS)] != 1:
        env.fail("the setup did not fill the log, the counters and IRQ_STATUS of queue 1: "
                 + ", ".join(f"{address:#06x}={before[address]:#x}" for address in (
                     regs.ELOG_COUNT, regs.ELOG_OVERFLOW, regs.err_count(Reason.TABLE_INVALID),
                     regs.ecc_single(Ram.DESC), regs.ecc_double(Ram.DESC), regs.queue_reg(1, regs.IRQ_STATUS))))
    # Values that would change the register if the write were taken
    special = {regs.queue_reg(1, regs.QCTRL): regs.QCTRL_PAUSE | regs.QCTRL_ABORT | regs.QCTRL_RESET,
               regs.queue_reg(1, regs.IRQ_EN): 0, regs.queue_reg(1, regs.IRQ_STATUS): 1}
    reads_before = len(env.ctrl_reads)
    for number, address in enumerate(addresses):
        strobe = STROBES[number % len(STROBES)]
        value = special.get(address, env.rng.getrandbits(32) | 0xF)
        response = await raw_write(env, address, value, strobe)
        if response != 2:
            env.fail(f"write of {value:#x} to {address:#06x} with WSTRB {strobe:#x} answered {response}, not SLVERR")
    await ClockCycles(dut.clk, 200)
    after = await snapshot()
    changed = [f"{address:#06x}: {before[address]:#x} -> {after[address]:#x}" for address in readable
               if after[address] != before[address]]
    if changed:
        env.fail(f"writes with partial WSTRB changed {len(changed)} registers: {', '.join(changed[:8])}")
    if len(env.ctrl_reads) != reads_before:
        env.fail("a partial write to RING_TAIL or QCTRL started a descriptor fetch")

    # Every counter clears on a write of any value, and only that counter
    counters = [regs.err_count(reason) for reason in range(32)]
    counters += [regs.ecc_single(ram) for ram in range(9)] + [regs.ecc_double(ram) for ram in range(9)]
    nonzero = [address for address in counters if before[address]]
    for address in nonzero:
        await env.write(address, env.rng.getrandbits(32))
        if await env.read(address):
            env.fail(f"counter {address:#06x} not cleared by a write")
        others = [other for other in nonzero if other > address]
        for other in others:
            if await env.read(other) != before[other]:
                env.fail(f"a write to counter {address:#06x} changed counter {other:#06x}")

    # The log still holds its records; the bench counts from zero again
    await env.qwrite(1, regs.IRQ_STATUS, 1)
    env.logged_total.clear()
    env.dropped_total = 0
    records = await env.drain_error_log()
    if [record for record, ecc in records] != kept or any(ecc for _, ecc in records):
        env.fail(f"the log holds {len(records)} records after the partial writes, not the first 32 rejections")
    await env.write(regs.ELOG_OVERFLOW, 0)
    await env.write_table(2, table)
    await env.submit(0, env.make_job(0, [[1, 2], [3]], next(tags)))
    await env.submit(1, env.make_job(2, [[4]], next(tags), dest=1))
    await env.finish()
    await check_idle_resources(env)


# Long output backpressure

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_long_backpressure(dut):
    """TREADY, AWREADY and WREADY held low and then BVALID held back for thousands of cycles with jobs on every queue.

    A write ages from the time its slot is taken to its response, so at the
    reset limit of 4,096 cycles the two holds are 1,500 cycles each. With the
    output limit at its largest they are 20,000 each. Neither reaches a
    limit, so no watchdog may fire, and every output must equal the model.
    """
    env = await Env.create(dut, seed=67, max_cycles=120_000)
    env.hbm.set_latency(20, 80)
    for queue in range(8):
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(64, 64, Fmt.FP32))
    await env.write_table(1, env.new_table(64, 128, Fmt.INT8))
    tags = tag_counter(0xD00)
    writes = env.out_write

    for hold, limit in ((1_500, None), (20_000, 0xFFFFF)):
        if limit is not None:
            await env.write(regs.WDOG_OUT, limit)
        writes.aw_channel.pause = True
        writes.w_channel.pause = True
        writes.b_channel.pause = True
        env.axis.pause = True
        jobs = []
        for queue in range(8):
            for number in range(3):
                table = (queue + number) % 2
                bags = [[env.rng.randrange(64) for _ in range(env.rng.randint(1, 4))] for _ in range(5)]
                jobs.append(await env.submit(queue, env.make_job(table, bags, next(tags), dest=(queue + number) % 2,
                                                                 out_fmt=number % 3)))
        # The other output may wait behind the first one held, so either starts the hold
        await wait_until(env, lambda: int(dut.m_axis_tvalid.value) or int(dut.m_out_awvalid.value), 20_000,
                         "a stream beat or an output write waiting")
        await env.idle(hold)
        await env.consume_records()
        if any(job.record is not None or job.packets or job.writes for job in jobs) or \
                any(env.scoreboard.packets[queue] for queue in range(8)):
            env.fail(f"an output or a completion record went out while the outputs were held ({hold} cycles)")

        # Rows go out, write responses stay held
        writes.aw_channel.pause = False
        writes.w_channel.pause = False
        env.axis.pause = False
        await wait_until(env, lambda: any(job.writes for job in jobs), 5_000, "an output write")
        await env.idle(hold)
        await env.consume_records()
        if any(job.record is not None for job in jobs if job.desc.dest == 0):
            env.fail(f"a job that writes to memory completed while its write responses were held ({hold} cycles)")
        writes.b_channel.pause = False
        await env.check(max_cycles=100_000)
        dut._log.info(f"held {hold} cycles at output limit {limit or 4096}: "
                      f"{sum(len(job.packets) for job in jobs)} packets, "
                      f"{sum(len(job.writes) for job in jobs)} write bursts")
    await check_idle_resources(env)
    await env.finish()


# Ring counts across 2^16

WRAP_JOBS = (1 << 16) + 512


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_ring_counts_wrap(dut):
    """RING_HEAD, RING_TAIL, CPL_HEAD and CPL_TAIL of one queue run past 2^16 with zero-bag jobs.

    Rings of 2^15 entries are filled a batch at a time. The bench checks
    every record in its ring slot, and the counts are read at every batch.
    """
    env = await Env.create(dut, seed=68, max_cycles=1_500_000)
    queue = 5
    await env.setup_queue(queue, log2_entries=15)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tags = tag_counter(0xE00)
    batch = 2048
    state = env.queues[queue]
    while state["tail"] < WRAP_JOBS:
        for _ in range(min(batch, WRAP_JOBS - state["tail"])):
            desc = JobDesc(opcode=1, table=0, tag=next(tags), bags=0, dest=state["tail"] % 2,
                           out_base=0x40, out_stride=64)
            await env.submit(queue, desc, ring=False)
        await env.ring_doorbells()
        await env.check(max_cycles=400_000, settle=20)
        # Checked jobs leave the scoreboard, which looks for the next job to complete in a list
        env.scoreboard.jobs[queue] = [job for job in env.scoreboard.jobs[queue] if not job.checked]
        count = state["tail"] & 0xFFFF
        values = (await env.qread(queue, regs.RING_HEAD), await env.qread(queue, regs.RING_TAIL),
                  await env.qread(queue, regs.CPL_TAIL), await env.qread(queue, regs.CPL_HEAD))
        dut._log.info(f"{state['tail']} jobs at cycle {env.cycle}: RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD "
                      f"read {values}")
        if values != (count,) * 4:
            env.fail(f"after {state['tail']} jobs RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD read {values}, "
                     f"expected {count} each")
    await check_idle_resources(env)
    await env.finish()
