"""A short job on every queue that passes through every unit, for slow simulations such as the netlist."""

import cocotb

from nh_model import Fmt, OutFmt, Pool
from nhtb import perf
from nhtb.env import Env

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

# An FP8 job and a delta job follow the eight. The delta job's bags are a base
# and 8-bit codes, decoding to rows 3, 0, 2 and to row 4.
FP8_TABLE = 2
DELTA_BAGS = [(2, [1, -3, 2]), (5, [-1])]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_every_unit_short(dut):
    """One small job on each of the eight queues, with cache misses and hits, every pooling mode and both outputs,
    then an FP8 job and a delta job."""
    env = await Env.create(dut, seed=21, max_cycles=40_000)
    start = perf.Snapshot(env)
    env.hbm.set_latency(8, 40)
    for queue in range(8):
        await env.setup_queue(queue, log2_entries=2)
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
    await env.write_table(FP8_TABLE, env.new_table(ROWS, 16, Fmt.FP8_E4M3))
    bags = [[env.rng.randrange(ROWS) for _ in range(2)], [env.rng.randrange(ROWS)]]
    await env.submit(0, env.make_job(FP8_TABLE, bags, 0x48, pool=Pool.SUM, out_fmt=OutFmt.FP32, dest=1))
    desc = env.make_job(0, [codes for _, codes in DELTA_BAGS], 0x49, pool=Pool.SUM, out_fmt=OutFmt.FP32, dest=0,
                        bases=[base for base, _ in DELTA_BAGS], code_w=0)
    await env.submit(1, desc)
    await env.finish()

    # The unit boundary counts read zero on a netlist, which has no units to probe
    perf.report(env, start, perf.Snapshot(env))
