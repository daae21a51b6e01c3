"""Row reads that fail on a read port, and the reads around them that must still be used."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nh_model import Fmt, JobDesc, Opcode, OutFmt, Pool, Reason, row_read_retired, sectors
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.env import Env
from nhtb.hbm import DECERR, SLVERR, chance
from nhtb.resources import check_idle_resources

SECTOR = 64
ROWS = 3_000
DIM = 64
STRIDE = 256
TABLE = 0
JOB_QUEUES = (0, 1, 2, 0)
BAGS = 20
SHORTEST_BAG = 4
LONGEST_BAG = 12
LATENCY = 10
MAX_CYCLES = 150_000

# A port is marked blocked 32 cycles after its AR stalls and can take two reads a
# cycle until then. Its AR took an address in every cycle before the stall, so
# the reads waiting for it at the stall are the one presented and at most one
# allocated in the cycle before.
MARK_CYCLES = 32
WAITING_AT_STALL = 2
BLOCKED_FAILURES = WAITING_AT_STALL + 2 * MARK_CYCLES


class ErrorLog:
    """Pops the error log while the jobs run, so that more records than it holds can be compared."""

    def __init__(self, env, poll=256):
        self.env = env
        self.records = []
        self.running = True
        self.task = cocotb.start_soon(self._run(poll))

    async def _run(self, poll):
        while self.running:
            self.records += await self.env.drain_error_log()
            await self.env.idle(poll)

    async def stop(self):
        self.running = False
        await self.task
        self.records += await self.env.drain_error_log()
        return self.records


async def start(dut, seed, limit=None, aligned=False):
    """Queues, the table and an invalidate-all; returns the env, the table, the tags and the read limit.

    An aligned table has its rows on sector boundaries, four sectors each.
    Otherwise the base is shifted, so neighbouring rows share a sector.
    """
    env = await Env.create(dut, seed=seed, max_cycles=MAX_CYCLES)
    for queue in sorted(set(JOB_QUEUES)):
        await env.setup_queue(queue)
    if limit is None:
        limit = env.rng.randint(100, 199)
    for address in (regs.WDOG_RD0, regs.WDOG_RD1):
        await env.write(address, limit)
    table = env.new_table(ROWS, DIM, Fmt.FP32, stride=STRIDE,
                          base=env.alloc(ROWS * STRIDE, SECTOR) if aligned else None)
    await env.write_table(TABLE, table)
    tags = tag_counter(0x6100)
    await env.submit(0, JobDesc(opcode=Opcode.INV_ALL, tag=next(tags)))
    await env.check()
    dut._log.info(f"WDOG_RD0 = WDOG_RD1 = {limit}")
    return env, table, tags, limit


def make_jobs(env, tags, unique=False):
    """Four jobs of random bags, any pooling and output format.

    With unique, every row is in one bag only. In an aligned table each
    sector is then read once, so a row fails exactly when the read of one of
    its sectors does.
    """
    rng = env.rng
    order = rng.sample(range(ROWS), ROWS)
    jobs = []
    for queue in JOB_QUEUES:
        bags = []
        for _ in range(BAGS):
            length = rng.randint(SHORTEST_BAG, LONGEST_BAG)
            if unique:
                bags.append(order[:length])
                del order[:length]
            else:
                bags.append([rng.randrange(ROWS) for _ in range(length)])
        pool = rng.choice(list(Pool))
        desc = env.make_job(TABLE, bags, next(tags), pool=pool, out_fmt=rng.choice(list(OutFmt)),
                            dest=rng.randint(0, 1), weights=True if pool == Pool.WSUM else None)
        jobs.append((queue, desc, bags))
    return jobs


def row_sectors(table, row):
    return sectors(table.row_address(row), table.row_size)


def job_sectors(table, jobs):
    return {sector for _, _, bags in jobs for bag in bags for row in bag for sector in row_sectors(table, row)}


def faulty_sectors(env, table, jobs, count):
    """count sectors of the jobs' rows, no two of one row, so that a row fails for one reason."""
    rows = sorted({row for _, _, bags in jobs for bag in bags for row in bag})
    chosen = set()
    for row in env.rng.sample(rows, len(rows)):
        candidates = row_sectors(table, row)
        if not chosen.intersection(sectors(table.row_address(max(row - 1, 0)), 3 * table.stride)):
            chosen.add(env.rng.choice(candidates))
        if len(chosen) == count:
            return sorted(chosen)
    env.fail(f"the jobs' rows have no {count} sectors apart")


async def submit(env, jobs):
    return [await env.submit(queue, desc) for queue, desc, _ in jobs]


async def settle(env, table, jobs):
    """Wait for the jobs and for the response to every accepted read."""
    await env.wait_jobs()
    wanted = job_sectors(table, jobs)
    await wait_until(env, lambda: all(hasattr(read, "answered") for read in env.hbm.log), 5_000,
                     "the response to every accepted read", 16)
    return wanted


# A beat can wait this many cycles for RREADY behind the answers ahead of it
# (specification, Watchdogs and late responses: the replays ahead plus two)
EDGE_CYCLES = 2


def offered_late(env, limit, exempt):
    """Sectors of reads whose beat memory first put on R too late to be used, outside exempt.

    The memory model picks among due answers at random, so under a long queue
    of them it can offer a beat after A + LIMIT + 1, or so close to it that
    the wait for RREADY that the specification allows takes it past. Such a
    read can be retired whatever the engine does, and its sector fails.
    """
    return {read.address // SECTOR for read in env.hbm.log if read.address // SECTOR not in exempt
            and hasattr(read, "offered")
            and row_read_retired(limit, read.accepted, read.accepted, read.offered + EDGE_CYCLES)
            and row_read_retired(limit, read.accepted, read.accepted, read.answered)}


def taken_too_late(env, limit, exempt):
    """A problem if a read of a sector not in exempt had its beat taken after A + LIMIT + 1, else None.

    Reads that memory first put on R after A + LIMIT + 1 are not counted
    (offered_late). Memory offered every other beat in time, so such a read
    was retired only because R was not taken in time. The message counts how
    many of them memory had already put on R in time.
    """
    late = offered_late(env, limit, exempt)
    missed = [read for read in env.hbm.log if read.address // SECTOR not in exempt | late
              and row_read_retired(limit, read.accepted, read.accepted, read.answered)]
    if not missed:
        return None
    offered = [read for read in missed if getattr(read, "offered", read.answered) <= read.accepted + limit]
    waits = [read.answered - read.offered for read in missed if hasattr(read, "offered")]
    first = missed[0]
    return (f"{len(missed)} of {len(env.hbm.log)} reads that memory answered inside the limit of {limit} had "
            f"their beat taken after A + LIMIT + 1 and were retired; {len(offered)} of them were on R in time "
            f"and the rest waited behind an answer not taken (longest wait for RREADY {max(waits, default=0)} "
            f"cycles); first on port {first.port} at {first.address:#x}: AR taken by cycle {first.accepted}, "
            f"due {first.due}, on R from {getattr(first, 'offered', None)}, taken by {first.answered}")


async def finish(env, log):
    records = await log.stop()
    await env.check(records=records)
    await check_idle_resources(env)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_read_ports_late_sectors(dut):
    """Thirty sectors answered after the limit: only their rows fail, every other beat is used."""
    env, table, tags, limit = await start(dut, 81)
    env.hbm.set_fixed_latency(LATENCY)
    jobs = make_jobs(env, tags)
    late = faulty_sectors(env, table, jobs, 30)
    for sector in late:
        env.hbm.latencies[sector] = limit + env.rng.randint(50, 150)
        env.model.row_faults[sector] = Reason.ROW_TIMEOUT
    log = ErrorLog(env)
    await submit(env, jobs)
    await settle(env, table, jobs)
    # Every read of a late sector is late, also one made again for a later bag
    late_reads = sum(read.address // SECTOR in late for read in env.hbm.log)
    env.expected_late = (late_reads, late_reads)
    problem = taken_too_late(env, limit, set(late))
    if problem:
        env.fail(problem)
    await finish(env, log)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_read_ports_error_sectors(dut):
    """Sixty sectors answered SLVERR or DECERR in time: only their rows fail, every other beat is used."""
    env, table, tags, limit = await start(dut, 82, aligned=True)
    env.hbm.set_fixed_latency(LATENCY)
    jobs = make_jobs(env, tags, unique=True)
    for sector in faulty_sectors(env, table, jobs, 60):
        kind = env.rng.choice([SLVERR, DECERR])
        env.hbm.errors[sector] = kind
        env.model.row_faults[sector] = Reason.ROW_SLVERR if kind == SLVERR else Reason.ROW_DECERR
    log = ErrorLog(env)
    await submit(env, jobs)
    await settle(env, table, jobs)
    problem = taken_too_late(env, limit, set())
    if problem:
        env.fail(problem)
    await finish(env, log)


async def cycle_reached(env, cycle):
    """Step to the given cycle of the bench's count, with the signals of that cycle settled."""
    if cycle - env.cycle > 4:
        await env.idle(cycle - env.cycle - 3)
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if env.cycle >= cycle:
            break
    if env.cycle != cycle:
        env.fail(f"cycle {cycle} passed before the bench looked at it")


async def first_presented(env, port, start, cycles):
    """(cycle, address) of the first read on a port's AR in the cycles start to start + cycles - 1, or None."""
    arvalid = getattr(env.dut, f"m_rd{port}_arvalid")
    araddr = getattr(env.dut, f"m_rd{port}_araddr")
    await cycle_reached(env, start)
    found = None
    while True:
        if int(arvalid.value):
            found = env.cycle, int(araddr.value)
        # Leave the read-only phase before returning
        await RisingEdge(env.dut.clk)
        if found is not None or env.cycle >= start + cycles:
            return found
        await ReadOnly()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_read_ports_one_ar_blocked(dut):
    """One port's AR held low for 400 to 1,000 cycles: only reads given to it before it is marked may fail."""
    env, table, tags, limit = await start(dut, 83, limit=100, aligned=True)
    hbm = env.hbm
    hbm.set_latency(1, LATENCY * 2)
    stalled = env.rng.randrange(2)
    working = 1 - stalled
    hbm.ports[working].ready_chance.value = chance(0.95)
    hbm.ports[stalled].ready_chance.value = chance(1.0)
    for port in hbm.ports:
        port.valid_chance.value = chance(0.95)
    jobs = make_jobs(env, tags, unique=True)
    log = ErrorLog(env)
    await submit(env, jobs)

    # Hold the AR once the stalled port has taken 100 reads
    await wait_until(env, lambda: sum(read.port == stalled for read in hbm.log) >= 100, 20_000,
                     f"100 reads on port {stalled}", 4)
    hold_start = env.cycle + 8
    cycles = env.rng.randint(400, 1_000)
    hbm.hold_ar(stalled, hold_start, cycles)
    held = await first_presented(env, stalled, hold_start, cycles)
    wanted = await settle(env, table, jobs)
    await wait_until(env, lambda: env.cycle > hold_start + cycles + 4 * LATENCY
                     and all(hasattr(read, "answered") for read in hbm.log), 5_000, "the end of the hold", 16)

    # Reads its AR never took fail, and so does the one held on AR if it waited past the limit
    read_sectors = {read.address // SECTOR for read in hbm.log}
    failed = wanted - read_sectors
    exempt = set()
    held_late = 0
    if held is not None:
        presented, address = held
        taken = next((read for read in hbm.log if read.port == stalled and read.address == address
                      and read.accepted > presented), None)
        if taken is None:
            env.fail(f"the address {address:#x} held on port {stalled}'s AR was never taken")
        exempt.add(address // SECTOR)
        if row_read_retired(limit, presented, taken.accepted - 1, taken.answered - 1):
            failed.add(address // SECTOR)
            held_late = 1
    dut._log.info(f"port {stalled} AR held from cycle {hold_start} for {cycles} cycles, first address on it "
                  f"{'none' if held is None else f'{held[1]:#x} from cycle {held[0]}'}; reads taken: "
                  f"port 0 {sum(read.port == 0 for read in hbm.log)}, port 1 {sum(read.port == 1 for read in hbm.log)}"
                  f"; {len(failed)} reads failed behind the stalled AR")
    problems = []
    if len(failed) > BLOCKED_FAILURES:
        problems.append(f"{len(failed)} reads failed behind the stalled AR, more than the {BLOCKED_FAILURES} that "
                        f"the specification allows")
    problem = taken_too_late(env, limit, exempt)
    if problem:
        problems.append(problem)
    if problems:
        for problem in problems:
            dut._log.error(problem)
        env.fail(problems[0])

    late = offered_late(env, limit, exempt | failed)
    late_reads = sum(read.address // SECTOR in late for read in hbm.log)
    dut._log.info(f"{late_reads} more reads were put on R by memory too late to be used")
    env.expected_late = (held_late + late_reads, held_late + late_reads)
    env.model.row_faults = {sector: Reason.ROW_TIMEOUT for sector in failed | late}
    for job in [job for jobs in env.scoreboard.jobs.values() for job in jobs if not job.checked]:
        job.results = [env.expect_result(job.queue, job.desc)]
    await finish(env, log)
