"""A PREFETCH on slow memory with nothing else running: hints wait for MSHRs rather than drop."""

import cocotb

from nh_model import Fmt, JobDesc, Opcode
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.prefetch import SECTOR, Hints, make_prefetch, reads_in, region_sectors
from nhtb.resources import check_idle_resources

# FP32 rows of D = 64 at a stride of 256 from a sector boundary: 2,048 sectors
ROWS = 512
DIM = 64
STRIDE = 256
TABLE = 1
BAG_ROWS = 16

# With no demand lookup and no ECC error, a hint can be dropped with 65 or more
# MSHRs free only by the first two races of the specification: an MSHR freed in
# the two cycles before its decision, or a hint decided in the other bank in the
# same cycle. Both need a decision at the edge of the reserve, which a unit that
# waits for MSHRs before sending a row reaches only now and then. We allow 32
# sectors (eight rows), well under 2% of the command.
MOST_DROPPED = 32


@cocotb.test(timeout_time=2, timeout_unit="ms")
@cocotb.parametrize(latency=[400, 200])
async def test_prefetch_slow_memory(dut, latency):
    """512 rows hinted on memory answering each read after a fixed latency: few drops, and a job then hits."""
    env = await Env.create(dut, seed=91, max_cycles=100_000)
    await env.setup_queue(0)
    hints = Hints(env)
    table = env.new_table(ROWS, DIM, Fmt.FP32, stride=STRIDE, base=env.alloc(ROWS * STRIDE, SECTOR))
    await env.write_table(TABLE, table)
    region = region_sectors(table)
    tags = tag_counter(0x7100)
    await env.submit(0, JobDesc(opcode=Opcode.INV_ALL, tag=next(tags)))
    await env.check()

    env.hbm.set_fixed_latency(latency)
    await env.count_lookups()
    await hints.start()
    rows = env.rng.sample(range(ROWS), ROWS)
    first = len(env.hbm.log)
    await hints.submit(0, make_prefetch(env, TABLE, rows, next(tags)))
    await env.check()
    seen = await hints.check()
    hinted = len(reads_in(env, region, first))

    # A job on every row then misses exactly the dropped sectors
    _, misses_before = await env.cache_counts(0)
    first = len(env.hbm.log)
    bags = [rows[k:k + BAG_ROWS] for k in range(0, ROWS, BAG_ROWS)]
    await env.submit(0, env.make_job(TABLE, bags, next(tags), dest=1))
    await env.check()
    _, misses_after = await env.cache_counts(0)
    misses = (misses_after - misses_before) & 0xFFFF_FFFF
    job_reads = len(reads_in(env, region, first))
    dut._log.info(f"{latency}-cycle reads: PF counts {seen}; {hinted} hint reads; the job after it missed "
                  f"{misses} sectors and read {job_reads}")

    problems = []
    if seen.present:
        problems.append(f"{seen.present} hint lookups found their sector present in an empty cache")
    if hinted != seen.fetched:
        problems.append(f"{hinted} hint reads of the table for PF_FETCHED {seen.fetched}")
    if seen.dropped > MOST_DROPPED:
        problems.append(f"PF_DROPPED is {seen.dropped} of {len(region)} sectors with no other traffic, above "
                        f"{MOST_DROPPED}")
    if misses != seen.dropped or job_reads != seen.dropped:
        problems.append(f"the job after the command missed {misses} sectors and read {job_reads}, expected the "
                        f"{seen.dropped} dropped")
    if problems:
        for problem in problems:
            dut._log.error(problem)
        env.fail(problems[0])
    await env.finish()
    await check_idle_resources(env)
