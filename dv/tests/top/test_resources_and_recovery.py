"""Top-level tests of resources after recovery, answers on the wrong port, the reset watchdog and long stalls."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nh_model import Fmt, Reason, Status
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.env import Env
from nhtb.resources import ROB_SLOTS, check_idle_resources, read_probes

SECTOR = 64
MSHRS = 256
RESET_LIMIT = 4096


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


# Reset watchdog

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_default_watchdog(dut):
    """Row reads at the reset limit of 4,096 cycles: answers on both sides of the window's end, and one never answered."""
    env = await Env.create(dut, seed=42, max_cycles=25_000)
    for address in (regs.WDOG_RD0, regs.WDOG_RD1):
        value = await env.read(address)
        if value != RESET_LIMIT:
            env.fail(f"watchdog register {address:#06x} reads {value}, expected its reset value {RESET_LIMIT}")
    await env.setup_queue(0)
    latency = 40
    env.hbm.set_fixed_latency(latency)
    table = env.new_table(64, 16, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(0, table)

    def sector(row):
        return table.row_address(row) // 64

    # One row well inside the window, six whose answers are due 4,094 to 4,099
    # cycles after their address, and one never answered
    inside, lost = 3, 17
    edge = [20, 21, 22, 23, 24, 25]
    env.hbm.delays[sector(inside)] = 3_600
    for k, row in enumerate(edge):
        env.hbm.delays[sector(row)] = RESET_LIMIT - 2 + k - latency
    env.hbm.drops[sector(lost)] = 1
    bags = [[1, inside, 2], [edge[0], 4], [edge[1]], [5, edge[2]], [lost], [edge[3], 6], [edge[4]], [edge[5], 7]]
    desc = env.make_job(0, bags, 0x4201, dest=1)
    mark = len(env.hbm.log)
    job = await env.submit(0, desc)
    await env.wait_jobs(max_cycles=20_000)

    reads = {row: [read for read in env.hbm.log[mark:] if read.address // 64 == sector(row)]
             for row in [inside, lost] + edge}
    for row, found in reads.items():
        if len(found) != 1:
            env.fail(f"row {row} was read {len(found)} times, expected once")
    answered = [reads[row][0] for row in [inside] + edge]
    await wait_until(env, lambda: all(hasattr(read, "answered") for read in answered), 2_000,
                     "every answer taken")

    # A read accepted by AR in cycle A uses a beat taken in cycles A + 1 to
    # A + LIMIT + 1 and fails from A + LIMIT + 2 on, when its answer is late
    spans = {row: reads[row][0].answered - reads[row][0].accepted for row in [inside] + edge}
    failed = [row for row, span in spans.items() if span > RESET_LIMIT + 1]
    dut._log.info(f"answers taken {sorted(spans.values())} cycles after their address, rows {failed} expected to "
                  f"fail; lost read's address at cycle {reads[lost][0].accepted}, completion at cycle "
                  f"{job.record_cycle}")
    for span in (RESET_LIMIT + 1, RESET_LIMIT + 2):
        if span not in spans.values():
            env.fail(f"no answer was taken {span} cycles after its address, so the end of the window was not met")
    env.model.row_faults = {sector(row): Reason.ROW_TIMEOUT for row in failed + [lost]}
    job.results = [env.model.run(desc, 0, table)]
    env.model.row_faults = {}
    env.expected_late = (len(failed), len(failed))

    # The unanswered read is retired in cycle A + LIMIT + 2, before its job completes
    if job.record_cycle <= reads[lost][0].accepted + RESET_LIMIT + 1:
        env.fail(f"completion at cycle {job.record_cycle}, before the lost read (address accepted at "
                 f"{reads[lost][0].accepted}) can have been retired")
    await env.check()
    await check_idle_resources(env)

    # The failed rows are read from memory again and used
    await env.submit(0, env.make_job(0, [failed + [lost], [inside]], 0x4202, dest=1))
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
