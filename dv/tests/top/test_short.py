"""A short job on every queue that passes through every unit, for slow simulations such as the netlist."""

import cocotb

from nh_model import Fmt, OutFmt, Pool, sectors
from nhtb import perf, regs
from nhtb.common import wait_until
from nhtb.env import Env
from nhtb.prefetch import Hints, make_prefetch, reads_in

# Queue, table, pooling, output format and destination of each job. Tables 0
# and 1 are FP32 and INT8, so the dequantizer converts half of the rows.
JOBS = [
    (0, 0, Pool.SUM, OutFmt.FP32, 0),
    (1, 1, Pool.SUM, OutFmt.FP32, 1),
    (2, 0, Pool.MEAN, OutFmt.BF16, 1),
    (3, 1, Pool.MEAN, OutFmt.FP16, 0),
    (4, 0, Pool.MAX, OutFmt.FP32, 1),
    (5, 1, Pool.MAX, OutFmt.BF16, 0),
    (6, 0, Pool.WSUM, OutFmt.FP32, 0),
    (7, 1, Pool.WSUM, OutFmt.FP32, 1),
]
ROWS = 6

# Queue 3 allocates in ways 2 to 5 only, for its job and for the hints of its PREFETCH
MASKED_QUEUE = 3
MASKED_WAYS = 0x3C

# An FP8 job and a delta job follow the eight. The delta job's bags are a base
# and 8-bit codes, decoding to rows 3, 0, 2 and to row 4.
FP8_TABLE = 2
DELTA_BAGS = [(2, [1, -3, 2]), (5, [-1])]
PREFETCH_TAG = 0x4A


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_every_unit_short(dut):
    """One small job on each of the eight queues, with cache misses and hits, every pooling mode and both outputs,
    one queue under a CACHE_WAYS mask, then a PREFETCH of the FP8 job's rows, the FP8 job and a delta job."""
    env = await Env.create(dut, seed=21, max_cycles=40_000)
    start = perf.Snapshot(env)
    env.hbm.set_latency(8, 40)
    for queue in range(8):
        await env.setup_queue(queue, log2_entries=2)
    await env.set_cache_ways(MASKED_QUEUE, MASKED_WAYS)
    ways = await env.qread(MASKED_QUEUE, regs.CACHE_WAYS)
    if ways != MASKED_WAYS:
        env.fail(f"CACHE_WAYS of queue {MASKED_QUEUE} reads {ways:#x} after a write of {MASKED_WAYS:#x}")
    await env.write_table(0, env.new_table(ROWS, 16, Fmt.FP32))
    await env.write_table(1, env.new_table(ROWS, 32, Fmt.INT8))

    # Each job reads three of the six rows of its table, so the later jobs
    # of a table hit rows that the earlier ones brought into the cache.
    for tag, (queue, table, pool, out_fmt, dest) in enumerate(JOBS, start=0x40):
        bags = [[env.rng.randrange(ROWS) for _ in range(2)], [env.rng.randrange(ROWS)]]
        weights = None
        if pool == Pool.WSUM:
            weights = [0x3F800000, 0xBF000000, 0x40400000]
        desc = env.make_job(table, bags, tag, pool=pool, out_fmt=out_fmt, dest=dest, weights=weights)
        await env.submit(queue, desc)

    # FP8 rows and delta codes, drawn after the eight so that those keep their rows and addresses
    fp8_table = env.new_table(ROWS, 16, Fmt.FP8_E4M3)
    await env.write_table(FP8_TABLE, fp8_table)
    bags = [[env.rng.randrange(ROWS) for _ in range(2)], [env.rng.randrange(ROWS)]]

    # Hints of the FP8 job's rows from the masked queue
    # The list ends with one row past LAST_ROW, which the unit skips with an
    # INDEX_SKIPPED record. PF_BUSY reads 0 until the command is handed off,
    # so we wait for its completion record before waiting for the unit. The
    # FP8 job waits until the hints are done, so that every sector it reads
    # is already in the cache.
    hinted = sorted({row for bag in bags for row in bag})
    hinted_sectors = {s for row in hinted for s in sectors(fp8_table.row_address(row), fp8_table.row_size)}
    hints = Hints(env)
    command = await hints.submit(MASKED_QUEUE, make_prefetch(env, FP8_TABLE, hinted + [ROWS], PREFETCH_TAG))
    await wait_until(env, lambda: command.record is not None, 5_000, "the PREFETCH's completion record")
    seen = await hints.check()
    if seen.fetched != len(hinted_sectors) or seen.dropped:
        env.fail(f"the PREFETCH of rows {hinted} should fetch each of their {len(hinted_sectors)} sectors once "
                 f"and drop none, seen {seen}")

    # The FP8 job on another queue, then the delta job
    first = len(env.hbm.log)
    await env.submit(0, env.make_job(FP8_TABLE, bags, 0x48, pool=Pool.SUM, out_fmt=OutFmt.FP32, dest=1))
    desc = env.make_job(0, [codes for _, codes in DELTA_BAGS], 0x49, pool=Pool.SUM, out_fmt=OutFmt.FP32, dest=0,
                        bases=[base for base, _ in DELTA_BAGS], code_w=0)
    await env.submit(1, desc)
    await env.finish()
    again = reads_in(env, hinted_sectors, first)
    if again:
        env.fail(f"the FP8 job read {len(again)} hinted sectors from memory again")
    dut._log.info(f"PREFETCH of FP8 rows {hinted} and row {ROWS}: PF counts {seen}; the FP8 job read none of "
                  f"the {len(hinted_sectors)} hinted sectors")

    # The unit boundary counts read zero on a netlist, which has no units to probe
    perf.report(env, start, perf.Snapshot(env))
