"""Top-level tests of jobs of short bags against the reference model."""

import cocotb

from nh_model import Fmt
from nhtb import perf, regs
from nhtb.common import tag_counter
from nhtb.env import Env

# Control reads answer after this many cycles unless a test says otherwise
CTRL_LATENCY = 200


async def short_env(dut, seed, max_cycles, queues=1):
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    env.ctrl_latency = (CTRL_LATENCY, CTRL_LATENCY)
    for queue in range(queues):
        await env.setup_queue(queue)
    return env


# Measured shape

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_short_bags(dut):
    """FP32, D = 64, 2,000 bags of one index, all hits, 200-cycle control reads: at least 75% of 64 B a cycle."""
    env = await short_env(dut, seed=71, max_cycles=120_000)
    ways = await env.qread(0, regs.CACHE_WAYS)
    if ways != regs.CACHE_WAYS_ALL:
        env.fail(f"queue 0 has CACHE_WAYS {ways:#x}, not {regs.CACHE_WAYS_ALL:#x}")

    # 512 rows of four sectors each, 2,048 sectors in a row, so four lines in every set
    rows = 512
    table = env.new_table(rows, 64, Fmt.FP32, stride=256, base=env.alloc(rows * 256, 64))
    await env.write_table(0, table)
    tags = tag_counter(0x7100)

    # Warm-up in bags of 32, every row once
    warm = [list(range(start, start + 32)) for start in range(0, rows, 32)]
    await env.submit(0, env.make_job(0, warm, next(tags)))
    await env.check()
    reads = len(env.hbm.log)
    if reads != rows * 4:
        env.fail(f"the warm-up read {reads} sectors, not the table's {rows * 4}")

    bags = [[env.rng.randrange(rows)] for _ in range(2000)]
    size = 64 * 4
    desc = env.make_job(0, bags, next(tags), out_base=env.alloc(len(bags) * size, 64), out_stride=size)
    env.doorbell_cycles.clear()
    start = perf.Snapshot(env)
    job = await env.submit(0, desc)
    await env.wait_jobs(max_cycles=100_000)
    end = perf.Snapshot(env)
    cycles = job.record_cycle - env.doorbell_cycles[0]

    data = size * len(bags)
    share = data / cycles / 64
    dut._log.info(perf.perf_line(
        "short_bags", share, 0.75,
        f"{data} output bytes in {cycles} cycles from the doorbell to the completion, all hits after a "
        f"warm-up, test_perf_short_bags"))
    perf.report(env, start, end)
    await env.finish()
    if len(env.hbm.log) != reads:
        env.fail(f"the measured run was not all hits: {len(env.hbm.log) - reads} reads")
    if share < 0.75:
        env.fail(f"output {100 * share:.1f}% of 64 bytes a cycle is below the 75% target")
