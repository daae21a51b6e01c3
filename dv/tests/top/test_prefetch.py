"""PREFETCH commands at the top: hand-off, hint lookups, skipped rows, dispatch rejections and failed hint reads."""

import cocotb

from nh_model import CompletionRecord, ErrorRecord, Fmt, JobDesc, Opcode, Ram, Reason, Status, sectors
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.hbm import DECERR, SLVERR
from nhtb.prefetch import Hints, make_prefetch, pf_busy, read_pf_counters
from nhtb.resources import check_idle_resources

# Rows of one sector each, so a sector fault names one row
SECTOR_DIM = 16
HINT_WATCHDOG = 1_000
# A failing read is held this long, so that a job can merge into it before it ends
ERROR_HOLD = 400
LATE_DELAY = 2_500
HEALTHY_ROWS = 3


async def start(dut, seed, queues, max_cycles=100_000):
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in queues:
        await env.setup_queue(queue)
    hints = Hints(env)
    await hints.start()
    await env.count_lookups()
    return env, hints


def region_reads(env, table, first=0):
    """Read-port reads into the table's rows from entry first of the memory model's log on."""
    end = table.base + table.last_row * table.stride + table.row_size
    return [read for read in env.hbm.log[first:] if table.base // 64 <= read.address // 64 < (end + 63) // 64]


def row_sectors(table, rows):
    return sorted({s for row in rows for s in sectors(table.row_address(row), table.row_size)})


async def invalidate_all(env, queue, tags):
    await env.submit(queue, JobDesc(opcode=Opcode.INV_ALL, tag=next(tags)))
    await env.check()


def expect_rejection(env, queue, desc, reason):
    table = None if reason == Reason.TABLE_ECC else env.tables.get(desc.table)
    result = env.model.run(desc, queue, table, reason)
    want = CompletionRecord(status=Status.REJECTED, opcode=4, reason=reason, queue=queue, tag=desc.tag)
    if result.completion != want or result.errors != [ErrorRecord(reason, queue, desc.tag, 0, desc.table, 0)]:
        env.fail(f"the model gives {result.completion} and {result.errors} for a PREFETCH rejected with "
                 f"{reason.name}")
    return result


# Hints ahead of jobs

@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_prefetch_then_jobs(dut):
    """Rows hinted in one queue and then gathered in the same and another queue: the jobs' row reads fall."""
    env, hints = await start(dut, 501, (0, 1))
    env.hbm.set_latency(40, 120)
    # FP32 rows of 160 bytes at a stride of 192 from a shifted base touch three sectors or two
    table = env.new_table(48, 40, Fmt.FP32, stride=192)
    await env.write_table(3, table)
    tags = tag_counter(0x5000)
    rng = env.rng
    rows = rng.sample(range(48), 20)
    bags = [rows[k:k + 4] for k in range(0, 20, 4)]
    wanted = row_sectors(table, rows)

    # Without a command every sector is read once
    first = len(env.hbm.log)
    await env.submit(1, env.make_job(3, bags, next(tags), dest=1))
    await env.check()
    without = len(region_reads(env, table, first))
    if without != len(wanted):
        env.fail(f"the job alone read {without} sectors of the table, expected each of its {len(wanted)} once")

    figures = {}
    for name, idx64, job_queue in (("same queue", 0, 0), ("other queue", 1, 1)):
        await invalidate_all(env, 0, tags)
        await hints.start()
        first = len(env.hbm.log)
        await hints.submit(0, make_prefetch(env, 3, rows, next(tags), idx64=idx64))
        await env.check()
        seen = await hints.check()
        hinted = len(region_reads(env, table, first))
        first = len(env.hbm.log)
        await env.submit(job_queue, env.make_job(3, bags, next(tags), dest=job_queue % 2))
        for queue in (job_queue, 1 - job_queue):
            await env.submit(queue, env.make_job(3, [rng.sample(rows, 3)], next(tags), dest=0))
        await env.check()
        figures[name] = (hinted, len(region_reads(env, table, first)), seen)
        dut._log.info(f"{name}: the command read {hinted} sectors, the jobs after it {figures[name][1]} "
                      f"(PF counts {seen})")
        if seen.dropped or seen.fetched != len(wanted):
            env.fail(f"{name}: on an idle cache the command should fetch each of the {len(wanted)} sectors once "
                     f"and find its other lookups present, seen {seen}")
        if hinted != len(wanted) or figures[name][1]:
            env.fail(f"{name}: {hinted} hint reads and {figures[name][1]} job reads of the table, expected "
                     f"{len(wanted)} and 0")

    # A command and a job on the same rows back to back: each sector is still read once
    await invalidate_all(env, 0, tags)
    await hints.start()
    first = len(env.hbm.log)
    await hints.submit(0, make_prefetch(env, 3, rows, next(tags)))
    await env.submit(0, env.make_job(3, bags, next(tags), dest=0))
    await env.check()
    await hints.check()
    together = region_reads(env, table, first)
    if sorted(read.address // 64 for read in together) != wanted:
        env.fail(f"a command and a job on the same rows read {len(together)} sectors, expected each of "
                 f"{len(wanted)} once")
    dut._log.info(f"read-port reads of the table: {without} without a command, "
                  + ", ".join(f"{figures[name][1]} after a command in the {name}" for name in figures)
                  + f", {len(together)} for a command and a job together")
    await env.finish()
    await check_idle_resources(env)


# Row numbers

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_prefetch_rows_out_of_range(dut):
    """Negative and too-large rows in int32 and int64 lists are skipped with their list position."""
    env, hints = await start(dut, 502, (2,))
    table = env.new_table(20, 8, Fmt.FP16, stride=64)
    await env.write_table(7, table)
    # LAST_ROW 2^32 - 1: an int64 row of 0xFFFF_FFFF is in range where the int32 -1 is not
    top = env.new_table(4, 4, Fmt.FP32, stride=16, last_row=(1 << 32) - 1)
    await env.write_table(8, top)
    tags = tag_counter(0x5100)

    int32_rows = [0, -1, 19, 20, 5, (1 << 31) - 1, -(1 << 31), 7, -2, 19]
    int64_rows = int32_rows + [1 << 32, (1 << 32) + 3, -(1 << 40), (1 << 63) - 1, -(1 << 63), 11]
    commands = [(7, int32_rows, 0), (7, int64_rows, 1), (8, [-1, 0, 3, 0x7FFF_FFFF], 0),
                (8, [-1, 0xFFFF_FFFF, 1 << 32, 0x1_0000_0002, 2], 1)]
    for number, rows, idx64 in commands:
        job = await hints.submit(2, make_prefetch(env, number, rows, next(tags), idx64=idx64))
        hint = job.results[0].prefetch
        dut._log.info(f"table {number}, IDX64 {idx64}: rows {hint.looked_up} looked up, positions "
                      f"{hint.skipped} skipped")
        await env.check()
        await hints.check()
        await hints.start()
    # A job after them still reads the right rows
    await env.submit(2, env.make_job(7, [[0, 19, 5], [7]], next(tags), dest=1))
    await env.finish()


# COUNT 0 and COUNT 65,535

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_prefetch_count_zero(dut):
    """COUNT 0 completes OK, looks up nothing and drops its queue's pending command, which writes no record."""
    env, hints = await start(dut, 503, (0, 1))
    table = env.new_table(64, 16, Fmt.FP32, stride=64)
    await env.write_table(1, table)
    tags = tag_counter(0x5200)

    # Alone
    await hints.submit(0, make_prefetch(env, 1, [], next(tags)))
    await env.check()
    if (await read_pf_counters(env)).minus(hints.base).rows:
        env.fail("a command of COUNT 0 looked up a row")
    await hints.check()

    # Queue 1's command runs, held on its first list read, while queue 0's waits and is cancelled
    running = make_prefetch(env, 1, list(range(0, 64, 2)) + [64], next(tags))
    env.ctrl_faults.append(Fault(running.indices, running.indices + 4, delay=1_500))
    await hints.submit(1, running)
    await wait_until(env, lambda: env.ctrl_delayed, 2_000, "the held list read")
    pending = make_prefetch(env, 1, [1, 3, 5, -1, 99, 7] * 5, next(tags))
    await hints.submit(0, pending, dropped=True)
    await hints.submit(0, make_prefetch(env, 1, [9], next(tags), count=0))
    await env.wait_jobs()
    if not await pf_busy(env):
        env.fail("STATUS.PF_BUSY reads 0 while a list read of the running command is held")
    await env.check()
    seen = await hints.check()
    dut._log.info(f"cancelled a pending command of {pending.bags} rows: PF counts {seen}")
    await env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_prefetch_count_max(dut):
    """COUNT 65,535 over a table of one-sector rows: hand-off long before the end, and the counters add up."""
    env, hints = await start(dut, 504, (4,), max_cycles=400_000)
    table = env.new_table(32, 4, Fmt.FP32, stride=16, base=env.alloc(32 * 16, 64))
    await env.write_table(2, table)
    tags = tag_counter(0x5300)
    rng = env.rng
    rows = [rng.randrange(32) for _ in range(0xFFFF)]
    for position in rng.sample(range(0xFFFF), 12) + [0xFFFE]:
        rows[position] = rng.choice([-1, 32, 1 << 30])
    hints.idle_cycles = 300_000
    job = await hints.submit(4, make_prefetch(env, 2, rows, next(tags)))
    await env.submit(4, env.make_job(2, [[1, 2, 3], [31]], next(tags), dest=1))
    await env.wait_jobs(max_cycles=20_000)
    handed_off = job.record_cycle
    # At one row a cycle the command runs for 65,535 cycles at least after its hand-off
    if not await pf_busy(env):
        env.fail(f"STATUS.PF_BUSY reads 0 at cycle {env.cycle}, soon after the hand-off at {handed_off}")
    busy_after = env.cycle
    await env.check()
    seen = await hints.check()
    reads = len(region_reads(env, table))
    dut._log.info(f"COUNT 65,535: completion at cycle {handed_off}, PF_BUSY still 1 at cycle {busy_after}, "
                  f"idle by cycle {env.cycle}; PF counts {seen}; {reads} reads of the table")
    # The job's two sectors may be looked up by the job before the command gets to them
    table_sectors = len(row_sectors(table, range(32)))
    if seen.rows + seen.skipped != 0xFFFF or reads != table_sectors or not table_sectors - 2 <= seen.fetched:
        env.fail(f"COUNT 65,535 gave {seen} and {reads} reads, expected rows and skips adding up to 65,535, each "
                 f"of the table's {table_sectors} sectors read once and at least {table_sectors - 2} fetched by "
                 f"hints")
    await env.finish()


# Dispatch rejections

@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_prefetch_rejections(dut):
    """A misaligned list, an invalid table and a table ECC error reject the command with no hint activity."""
    env, hints = await start(dut, 505, (5,))
    table = env.new_table(16, 16, Fmt.FP32, stride=64)
    await env.write_table(4, table)
    tags = tag_counter(0x5400)
    reads = len(env.ctrl_reads)

    commands = [
        (make_prefetch(env, 4, [1, 2], next(tags), shift=2), Reason.BAD_FIELD),
        (make_prefetch(env, 4, [1, 2], next(tags), idx64=1, shift=4), Reason.BAD_FIELD),
        (make_prefetch(env, 4, [1, 2], next(tags), idx64=1, shift=12), Reason.BAD_FIELD),
        (make_prefetch(env, 9, [1, 2], next(tags)), Reason.TABLE_INVALID),
        # BAD_FIELD comes ahead of the table check
        (make_prefetch(env, 9, [1, 2], next(tags), shift=2), Reason.BAD_FIELD),
    ]
    for desc, reason in commands:
        await hints.submit(5, desc, ring=False, result=expect_rejection(env, 5, desc, reason))
    await env.ring_doorbells()
    await env.check()

    # The commit stores table 6's word with two bits flipped
    bit = 2 * env.rng.randrange(8)
    await env.write(regs.ECC_INJECT, Ram.DESC | (1 << 8) | (bit << 16) | (1 << 31))
    await env.write_table(6, env.new_table(16, 16, Fmt.FP32, stride=64))
    env.expected_ecc[Ram.DESC] = (0, 1, 1)
    desc = make_prefetch(env, 6, [1, 2], next(tags))
    await hints.submit(5, desc, ring=False, result=expect_rejection(env, 5, desc, Reason.TABLE_ECC))
    await env.ring_doorbells()
    await env.check()
    env.tables[6] = None

    list_reads = [read for read in env.ctrl_reads[reads:] if not env.queues[5]["ring"] <= read[2]
                  < env.queues[5]["ring"] + (64 << env.queues[5]["log2"])]
    if list_reads or env.hbm.log:
        env.fail(f"rejected commands made {len(list_reads)} control reads outside the ring and "
                 f"{len(env.hbm.log)} row reads")
    seen = await hints.check()
    if any(getattr(seen, name) for name in ("rows", "skipped", "rows_dropped", "present", "fetched", "dropped")):
        env.fail(f"rejected commands moved the PF counters: {seen}")
    await env.finish()


# Failed hint reads

async def failed_hint_reads(env, hints, tags, kind, queue, other_queue, number, table, rows, waiters):
    """A command whose rows' reads fail with kind; with waiters, a job in other_queue merges into the reads
    while the memory model holds them. Returns the failed sectors."""
    faulty = row_sectors(table, rows)
    for sector in faulty:
        if kind == "timeout":
            env.hbm.delays[sector] = LATE_DELAY
            env.model.row_faults[sector] = Reason.ROW_TIMEOUT
        else:
            env.hbm.errors[sector] = SLVERR if kind == "slverr" else DECERR
            env.hbm.delays[sector] = ERROR_HOLD
            env.model.row_faults[sector] = Reason.ROW_SLVERR if kind == "slverr" else Reason.ROW_DECERR
    first = len(env.hbm.log)
    healthy = list(range(HEALTHY_ROWS))
    desc = make_prefetch(env, number, rows + healthy, next(tags))
    job = await hints.submit(queue, desc)
    hints.read_errors(job.results[0], env.model.row_faults)
    if waiters:
        await wait_until(env, lambda: len({r.address // 64 for r in env.hbm.log[first:]} & set(faulty))
                         == len(faulty), 1_000, "the hint reads of the failing rows", poll=2)
        bags = [[row, healthy[0]] for row in rows] + [[healthy[1]]]
        await env.submit(other_queue, env.make_job(number, bags, next(tags), dest=1))
    await env.check()
    await hints.check()
    reads = [r.address // 64 for r in env.hbm.log[first:] if r.address // 64 in faulty]
    if sorted(reads) != faulty:
        env.fail(f"{kind}, waiters {waiters}: the failing sectors were read {len(reads)} times, expected each "
                 f"of {len(faulty)} once")
    for sector in faulty:
        env.hbm.errors.pop(sector, None)
        env.model.row_faults.pop(sector)
    return faulty


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_prefetch_hint_read_errors(dut):
    """SLVERR, DECERR and a timeout with a late response on hint reads, alone and with demand rows merged in."""
    env, hints = await start(dut, 506, (3, 6), max_cycles=150_000)
    env.hbm.set_latency(30, 80)
    await env.write(regs.WDOG_RD0, HINT_WATCHDOG)
    await env.write(regs.WDOG_RD1, HINT_WATCHDOG)
    table = env.new_table(64, SECTOR_DIM, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(12, table)
    tags = tag_counter(0x5500)
    late = 0
    # Rows that every command looks up are cached after the first, so the failing rows come from the rest
    free = list(range(HEALTHY_ROWS, 64))
    env.rng.shuffle(free)
    for kind in ("slverr", "decerr", "timeout"):
        for waiters in (False, True):
            rows = [free.pop() for _ in range(3)]
            await hints.start()
            if kind == "timeout":
                # Each late response may come before the check reads the counter or after it
                env.expected_late = (late, late + len(rows))
            faulty = await failed_hint_reads(env, hints, tags, kind, 3, 6, 12, table, rows, waiters)
            dut._log.info(f"{kind}, waiters {waiters}: rows {rows}, sectors {[hex(s) for s in faulty]} failed")
            if kind == "timeout":
                late += len(faulty)
                env.expected_late = (late, late)
                final = max(read.due for read in env.hbm.log if read.address // 64 in faulty)
                await wait_until(env, lambda: env.cycle > final + 50, 2 * LATE_DELAY, "the late responses")
                await env.check()
    # The failed lines were cleared, so a job reads the rows again, now answered
    await env.submit(6, env.make_job(12, [list(range(0, 64, 5))], next(tags), dest=0))
    await env.finish()
    await check_idle_resources(env)
