"""Top-level tests of table and job descriptors, their double errors and commits, and the largest table and batch."""

import cocotb
from cocotb.utils import get_sim_time

from nh_model import Fmt, Pool, Ram, Reason, Status, TableDesc
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.env import Env
from nhtb.resources import check_idle_resources

TOP_ROW = (1 << 32) - 1
WIDEST_STRIDE = 0xFFFC


def ctrl_reads_over(env, start, end):
    return [read for read in env.ctrl_reads if read[2] < end and start < read[2] + 32 * read[3]]


async def ecc_counts(env, ram):
    return await env.read(regs.ecc_single(ram)), await env.read(regs.ecc_double(ram))


# Descriptor double error

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_descriptor_double_error_until_rewrite(dut):
    """A descriptor double error: TABLE_ECC, a later job TABLE_INVALID, another table unaffected, and a rewrite runs."""
    env = await Env.create(dut, seed=41, max_cycles=20_000)
    await env.setup_queue(0)
    table = env.new_table(32, 16, Fmt.FP32)
    other = env.new_table(32, 8, Fmt.FP32)
    await env.write_table(1, other)
    tags = tag_counter(0x4100)

    # The commit stores the word with two bits flipped; its staged values are valid
    bit = 2 * env.rng.randrange(8)
    await env.write(regs.ECC_INJECT, Ram.DESC | (1 << 8) | (bit << 16) | (1 << 31))
    await env.write_table(0, table)
    if await env.read(regs.ECC_INJECT) >> 31:
        env.fail("ARM still set after the commit that should have taken the error")
    env.expected_ecc[Ram.DESC] = (0, 1, 1)

    # The first job that looks the table up finds the error and clears the valid bit
    desc = env.make_job(0, [[1, 2], [3]], next(tags), dest=1)
    await env.submit(0, desc, results=[env.model.run(desc, 0, None, Reason.TABLE_ECC)])
    await env.check()
    env.tables[0] = None
    if await env.read(regs.TD_VALID_LO) & 1:
        env.fail("table 0 still valid after a job was rejected with TABLE_ECC")
    first_double = (await ecc_counts(env, Ram.DESC))[1]

    # Until the next commit every job on the table is rejected, jobs on other tables run
    await env.submit(0, env.make_job(1, [[4, 5, 6], [], [7]], next(tags), dest=1))
    for _ in range(2):
        desc = env.make_job(0, [[env.rng.randrange(32) for _ in range(3)]], next(tags), dest=1)
        await env.submit(0, desc, results=[env.model.run(desc, 0, None, Reason.TABLE_INVALID)])
    await env.check()
    later_double = (await ecc_counts(env, Ram.DESC))[1]
    if (first_double, later_double) != (1, 1):
        env.fail(f"ECC_DOUBLE[0] {first_double} after the TABLE_ECC job and {later_double} after two TABLE_INVALID "
                 f"jobs, expected 1 and 1: the later jobs must not read the word")

    # A rewrite of the same descriptor makes the table usable again, with a clean word
    await env.write_table(0, table)
    await env.submit(0, env.make_job(0, [[9, 10], [11], []], next(tags), dest=1))
    await env.submit(0, env.make_job(0, [[12, 12, 13]], next(tags), pool=Pool.MEAN, dest=0))
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_commit_meets_descriptor_double_error(dut):
    """A job meets a descriptor double error while a clean commit of the table arrives, at 48 spacings.

    The job either finds the old word (TABLE_ECC) or takes the new
    descriptor. Either way the valid bit must read as the commit set it once
    the commit's response has come, and the next job must run.
    """
    env = await Env.create(dut, seed=47, max_cycles=40_000)
    await env.setup_queue(0)
    table = env.new_table(32, 8, Fmt.FP32)
    tags = tag_counter(0x4700)
    outcomes = []
    rejected = 0
    for spacing in range(48):
        bit = 2 * env.rng.randrange(8)
        await env.write(regs.ECC_INJECT, Ram.DESC | (1 << 8) | (bit << 16) | (1 << 31))
        await env.write_table(0, table, check=False)

        # The staging registers still hold the table, so the commit is one write
        desc = env.make_job(0, [[1, 2], [3]], next(tags), dest=1)
        job = await env.submit(0, desc, ring=False)
        await env.qwrite(0, regs.RING_TAIL, env.queues[0]["tail"] & 0xFFFF)
        if spacing:
            await env.idle(spacing)
        await env.write(regs.TD_COMMIT, 0)
        valid = await env.read(regs.TD_VALID_LO) & 1
        await env.wait_jobs()
        if job.record.status == Status.REJECTED:
            job.results = [env.model.run(desc, 0, None, Reason.TABLE_ECC)]
            rejected += 1
        outcomes.append("E" if job.record.status == Status.REJECTED else ".")
        if not valid:
            env.fail(f"spacing {spacing}: table 0 reads invalid after the commit's response "
                     f"(job {'rejected' if outcomes[-1] == 'E' else 'ran'})")
        await env.submit(0, env.make_job(0, [[4, 5]], next(tags), dest=1))
        env.expected_ecc[Ram.DESC] = (0, rejected, rejected)
        if spacing % 8 == 7:
            await env.check()
    dut._log.info(f"job outcomes by spacing 0 to 47 (E TABLE_ECC, . new descriptor): {''.join(outcomes)}")
    if "E" not in outcomes or "." not in outcomes:
        env.fail("the spacings did not take the job across the commit, so the case was not reached")
    await env.finish()
    await check_idle_resources(env)


# Descriptor commit with jobs in flight

async def commit(env, number, table, disable=False):
    """TD_COMMIT of a table; returns the simulation times just before the write and after its response."""
    before = get_sim_time("ns")
    await env.write_table(number, table, disable=disable, check=False)
    after = get_sim_time("ns")
    bits = await env.read(regs.TD_VALID_LO)
    valid = table.is_valid() and not disable
    if (bits >> number) & 1 != int(valid):
        env.fail(f"table {number} valid bit {(bits >> number) & 1} after the commit, expected {int(valid)}")
    return before, after


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_descriptor_commit_in_flight(dut):
    """Commits while jobs on the table are in flight: those dispatched before keep their snapshot, later ones take the new one."""
    env = await Env.create(dut, seed=45, max_cycles=60_000)
    for queue in range(8):
        await env.setup_queue(queue)
    env.hbm.set_fixed_latency(100)
    rng = env.rng
    old = env.new_table(256, 8, Fmt.FP32, stride=32)
    new = env.new_table(256, 16, Fmt.FP16, stride=64)
    filler = env.new_table(256, 16, Fmt.FP32)
    await env.write_table(3, old)
    await env.write_table(0, filler)
    tags = tag_counter(0x4500)
    slow_rows = iter(range(200, 256, 8))

    async def submit_slow(queue, number, table):
        """A job with one row answered 3,000 cycles late (inside the watchdog); returns it and that row's sector."""
        row = next(slow_rows)
        sector = table.row_address(row) // 64
        env.hbm.delays[sector] = 3_000
        bags = [[rng.randrange(190) for _ in range(3)] for _ in range(5)] + [[rng.randrange(190), row]]
        return await env.submit(queue, env.make_job(number, bags, next(tags), dest=1)), sector

    async def hold_in_flight(jobs):
        # The slow row is read only once the job is dispatched, and keeps it in flight
        sectors = [sector for _, sector in jobs]
        await wait_until(env, lambda: all(any(read.address // 64 == s for read in env.hbm.log) for s in sectors),
                         5_000, "the slow row read of every job held in flight")
        return [job for job, _ in jobs]

    def quick_bags():
        return [[rng.randrange(190) for _ in range(rng.randint(1, 4))] for _ in range(4)]

    # Four jobs in flight, one of them on table 3, so no other job can be dispatched
    slow = [await submit_slow(0, 3, old)]
    for queue in (4, 5, 6):
        slow.append(await submit_slow(queue, 0, filler))
    in_flight = await hold_in_flight(slow)

    # A job fetched now waits for a slot, so it is dispatched after the commit
    desc = env.make_job(3, quick_bags(), next(tags), dest=1)
    waiting = await env.submit(1, desc, results=[env.model.run(desc, 1, new)])
    ring = env.queues[1]["ring"]
    await wait_until(env, lambda: ctrl_reads_over(env, ring, ring + 64), 2_000, "the fetch of the waiting job")
    _, committed = await commit(env, 3, new)
    finished = [job.label for job in in_flight if job.record is not None]
    if finished:
        env.fail(f"{', '.join(finished)} completed before the commit ended, so the case was not set up")
    await env.submit(0, env.make_job(3, quick_bags(), next(tags), dest=0))
    await env.submit(2, env.make_job(3, quick_bags(), next(tags), dest=1))
    await env.check()
    dut._log.info(f"commit response at {committed} ns, first completion after it at "
                  f"{min(job.record_time for job in in_flight + [waiting])} ns")

    # A job rung just before TD_COMMIT may take either descriptor, but whole,
    # and the new one if its descriptor was fetched after the write response
    holder = await hold_in_flight([await submit_slow(0, 3, new)])
    for name, value in old.reg_words().items():
        await env.write(getattr(regs, name), value)
    desc = env.make_job(3, quick_bags(), next(tags), dest=1)
    either = [env.model.run(desc, 2, new), env.model.run(desc, 2, old)]
    state = env.queues[2]
    ring_entry = state["ring"] + 64 * (state["tail"] % (1 << state["log2"]))
    racing = await env.submit(2, desc, results=list(either))
    before = get_sim_time("ns")
    await env.write(regs.TD_COMMIT, 3)
    after = get_sim_time("ns")
    env.tables[3] = old
    if holder[0].record is not None:
        env.fail("the job held in flight completed before the commit ended")
    await env.wait_jobs()
    fetched = [read[0] for read in ctrl_reads_over(env, ring_entry, ring_entry + 64)]
    if fetched and fetched[-1] > after:
        racing.results = [either[1]]
    await env.check()
    taken = "the committed" if bin(racing.packets[0].keeps[0]).count("1") == 4 * old.dim else "the previous"
    dut._log.info(f"racing job: commit from {before} to {after} ns, descriptor fetched at {fetched} ns, "
                  f"{'the committed descriptor required' if len(racing.results) == 1 else 'either allowed'}, "
                  f"{taken} descriptor taken")

    # A disable and an invalid commit leave the job in flight as it was
    invalid = TableDesc(base=old.base, last_row=old.last_row, stride=old.stride, dim=6, fmt=old.fmt)
    for change in ("disable", "invalid"):
        holder = await hold_in_flight([await submit_slow(0, 3, old)])
        if change == "disable":
            await commit(env, 3, old, disable=True)
        else:
            await commit(env, 3, invalid)
        if holder[0].record is not None:
            env.fail(f"the job held in flight completed before the {change} commit ended")
        desc = env.make_job(3, quick_bags(), next(tags), dest=1)
        await env.submit(1, desc, results=[env.model.run(desc, 1, None, Reason.TABLE_INVALID)])
        await env.check()
        await env.write_table(3, old)
    await env.submit(1, env.make_job(3, quick_bags(), next(tags), dest=1))
    await env.finish()
    await check_idle_resources(env)


# Largest table

async def top_tables(env):
    """An FP32 and an INT8 table of 2^32 rows at the widest stride, each ending at the top of memory."""
    tables = []
    for number, (fmt, dim) in enumerate([(Fmt.FP32, 8), (Fmt.INT8, 128)]):
        size = TableDesc(fmt=fmt, dim=dim).row_size
        base = (1 << 48) - TOP_ROW * WIDEST_STRIDE - size
        # Four bytes higher the last row would end past 2^48
        await env.write_table(number, TableDesc(base=base + 4, last_row=TOP_ROW, stride=WIDEST_STRIDE, dim=dim,
                                                fmt=fmt))
        table = TableDesc(base=base, last_row=TOP_ROW, stride=WIDEST_STRIDE, dim=dim, fmt=fmt)
        for row in (0, 1, 5, (1 << 31) - 1, 1 << 31, TOP_ROW - 1, TOP_ROW):
            env.mem.write(table.row_address(row), env.random_row(fmt, dim))
        await env.write_table(number, table)
        tables.append(number)
    return tables


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_last_row_at_top(dut):
    """LAST_ROW = 2^32 - 1: the top rows, the first index past them and int32 indices that wrap, poison and skip."""
    env = await Env.create(dut, seed=44, max_cycles=20_000)
    await env.setup_queue(0)
    await env.setup_queue(1)
    tables = await top_tables(env)
    tags = tag_counter(0x4400)

    # int64: the top rows, 2^32 and beyond, and values that only a truncated compare takes
    wide = [[TOP_ROW], [TOP_ROW - 1, TOP_ROW], [TOP_ROW + 1], [TOP_ROW, TOP_ROW + 6], [1 << 31, (1 << 31) - 1],
            [(1 << 63) - 1], [-1], [0, TOP_ROW], [1 << 33, 5], []]
    # int32: the largest index is 2^31 - 1, and 0xFFFFFFFF (LAST_ROW's bits) is -1
    narrow = [[(1 << 31) - 1], [(1 << 31) - 1, 1], [-1], [-(1 << 31)], [0, -1, (1 << 31) - 1], [5, -2]]
    for number in tables:
        for skip in (0, 1):
            for idx64, bags in ((1, wide), (0, narrow)):
                pool = Pool.MAX if skip else Pool.SUM
                await env.submit(number, env.make_job(number, bags, next(tags), pool=pool, idx64=idx64, skip=skip,
                                                      dest=number))
        await env.check()
    await env.finish()
    await check_idle_resources(env)


# Largest batch

# The bench starts the tests with the longest time limit first, so this one,
# which takes over a minute, has a limit well above its cycle limit (1.1 ms)
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_largest_batch(dut):
    """One job of 65,535 bags, most of them empty or of one row, the last one poisoned."""
    env = await Env.create(dut, seed=43, max_cycles=450_000)
    await env.setup_queue(0)
    await env.write_table(0, env.new_table(64, 4, Fmt.FP32))
    rng = env.rng
    bags = []
    for bag in range(65535):
        if bag % 512 == 0:
            bags.append([rng.randrange(64) for _ in range(3)])
        elif bag % 8 == 0:
            bags.append([rng.randrange(64)])
        else:
            bags.append([])
    bags[-2] = [63]
    bags[-1] = [5, 64]
    desc = env.make_job(0, bags, 0xFFFF, dest=1)
    job = await env.submit(0, desc)
    expected = job.results[0].completion
    if (expected.bags_out, expected.bags_poisoned, expected.bag) != (65535, 1, 65534):
        env.fail(f"model record {expected}, expected 65,535 bags with bag 65,534 poisoned")
    start = env.cycle
    await env.finish(max_cycles=400_000)
    await check_idle_resources(env)
    dut._log.info(f"65,535 bags in {job.record_cycle - start} cycles")
