"""Throughput with a PREFETCH command running, and what a command saves a job that follows it."""

import cocotb

from nh_model import Fmt
from nhtb import perf, regs
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.prefetch import Hints, make_prefetch, read_pf_counters, reads_in, region_sectors, wait_pf_idle

SECTOR = 64
HINT_ROWS = 65_535
INT8_ROWS = 400
INT8_DIM = 128
INT8_STRIDE = 192
BAG_ROWS = 40
LANE_TARGET = 0.85
READ_TARGET = 0.55


async def hint_table(env, number, rows):
    """FP32 rows of D = 16 on sector boundaries. Hints never deliver data, so every row is the same."""
    row = bytes(range(64))
    table = env.new_table(rows, 16, Fmt.FP32, stride=SECTOR, base=env.alloc(rows * SECTOR, SECTOR),
                          fill=lambda _: row)
    await env.write_table(number, table)
    return table


async def int8_table(env, number):
    table = env.new_table(INT8_ROWS, INT8_DIM, Fmt.INT8, stride=INT8_STRIDE,
                          base=env.alloc(INT8_ROWS * INT8_STRIDE, SECTOR))
    await env.write_table(number, table)
    return table


def int8_bags(env):
    return [[env.rng.randrange(INT8_ROWS) for _ in range(BAG_ROWS)] for _ in range(200)]


async def start_command(env, hints, queue, table_number, rows, tag):
    """Ring a PREFETCH of rows; returns its job once its hand-off completion is written."""
    return await hints.submit(queue, make_prefetch(env, table_number, rows, tag), may_drop=True)


async def cancel_commands(env, hints, queue, tag):
    """A PREFETCH of COUNT zero drops the queue's command; then wait for the unit to go idle."""
    await hints.submit(queue, make_prefetch(env, 0, [], tag))
    await wait_pf_idle(env, 20_000)


async def measured_int8_run(env, table, bags, tag, name):
    """The INT8 case on queue 0 after its warm-up, from its doorbell to its completion record.

    Returns (lane occupancy, INT8 table reads, hint rows looked up and hint reads in the window).
    """
    reads = len(env.hbm.log)
    pf_before = await read_pf_counters(env)
    start = perf.Snapshot(env)
    doorbell = env.cycle
    job = await env.submit(0, env.make_job(0, bags, tag, dest=1))
    await env.wait_jobs(max_cycles=200_000)
    end = perf.Snapshot(env)
    pf_after = await read_pf_counters(env)
    cycles = job.record_cycle - doorbell
    beats = sum(len(bag) for bag in bags) * INT8_DIM // 32
    counted = (end.lanes_busy - start.lanes_busy) / 32 / cycles
    misses = len(reads_in(env, region_sectors(table), reads))
    grown = pf_after.minus(pf_before)
    env.dut._log.info(f"{name}: {beats} beats of 32 lanes in {cycles} cycles, {100 * counted:.1f}% counted at the "
                      f"reducer input, {misses} reads of the INT8 table, hint counts in the window: {grown}")
    perf.report(env, start, end)
    return beats / cycles, misses, grown


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_perf_lane_occupancy_prefetch(dut):
    """The INT8 lane-occupancy case on queue 0 while queue 1's PREFETCH of 65,535 rows runs: at least 85%."""
    env = await Env.create(dut, seed=681, max_cycles=400_000)
    for queue in (0, 1):
        await env.setup_queue(queue)
    table = await int8_table(env, 0)
    await hint_table(env, 1, HINT_ROWS)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0xA00)
    bags = int8_bags(env)

    # Warm-up run with no command, then the measured run with the command rung just before it
    await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    await env.check(max_cycles=200_000)
    rows = list(range(HINT_ROWS))
    env.rng.shuffle(rows)
    await start_command(env, hints, 1, 1, rows, next(tags))
    occupancy, misses, grown = await measured_int8_run(env, table, bags, next(tags), "lane_occupancy_prefetch")
    running = await env.read(regs.STATUS) & regs.STATUS_PF_BUSY
    dut._log.info(perf.perf_line(
        "lane_occupancy_prefetch", occupancy, LANE_TARGET,
        f"INT8 case on queue 0 with queue 1's PREFETCH of {HINT_ROWS} rows running, {grown.rows} hint rows "
        f"looked up and {grown.fetched} sectors fetched meanwhile, {misses} INT8 misses, measured by make test, "
        f"test_perf_lane_occupancy_prefetch"))
    if not running:
        env.fail("the PREFETCH command had finished before the INT8 job, so it did not run throughout")
    await cancel_commands(env, hints, 1, next(tags))
    await env.finish()
    await hints.check()
    if occupancy < LANE_TARGET:
        env.fail(f"lane occupancy {100 * occupancy:.1f}% with a PREFETCH running is below the 85% target")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_perf_read_bandwidth_prefetch(dut):
    """The FP32 read-bandwidth case on queue 0 while queue 1's PREFETCH of 65,535 rows runs: at least 55%."""
    env = await Env.create(dut, seed=682, max_cycles=400_000)
    for queue in (0, 1):
        await env.setup_queue(queue)
    table = env.new_table(8000, 64, Fmt.FP32, stride=256, base=env.alloc(8000 * 256, SECTOR))
    await env.write_table(0, table)
    await hint_table(env, 1, HINT_ROWS)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0xB00)
    env.hbm.set_fixed_latency(200)
    order = list(range(8000))
    env.rng.shuffle(order)
    bags = [order[BAG_ROWS * k:BAG_ROWS * (k + 1)] for k in range(200)]

    rows = list(range(HINT_ROWS))
    env.rng.shuffle(rows)
    await start_command(env, hints, 1, 1, rows, next(tags))
    pf_before = await read_pf_counters(env)
    first = len(env.hbm.log)
    start = perf.Snapshot(env)
    doorbell = env.cycle
    job = await env.submit(0, env.make_job(0, bags, next(tags)))
    await env.wait_jobs(max_cycles=300_000)
    end = perf.Snapshot(env)
    grown = (await read_pf_counters(env)).minus(pf_before)
    running = await env.read(regs.STATUS) & regs.STATUS_PF_BUSY
    cycles = job.record_cycle - doorbell

    # Only the job's own reads count, each row read once as four sectors
    data = SECTOR * len(reads_in(env, region_sectors(table), first))
    bandwidth = data / cycles / 128
    dut._log.info(perf.perf_line(
        "read_bandwidth_prefetch", bandwidth, READ_TARGET,
        f"{data} bytes of the job in {cycles} cycles with queue 1's PREFETCH of {HINT_ROWS} rows running, "
        f"{grown.fetched} hint sectors fetched and {grown.dropped} dropped meanwhile, measured by make test, "
        f"test_perf_read_bandwidth_prefetch"))
    perf.report(env, start, end)
    if not running:
        env.fail("the PREFETCH command had finished before the FP32 job, so it did not run throughout")
    await cancel_commands(env, hints, 1, next(tags))
    await env.finish()
    await hints.check()
    if data != 8000 * 256:
        env.fail(f"{data} bytes read for 8000 rows of 256 bytes, all misses")
    if bandwidth < READ_TARGET:
        env.fail(f"read bandwidth {100 * bandwidth:.1f}% with a PREFETCH running is below the 55% target")


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_perf_prefetch_benefit(dut):
    """Job B on queue 2 after the INT8 case, with and without a PREFETCH of its 512 rows during the INT8 case."""
    env = await Env.create(dut, seed=683, max_cycles=600_000)
    for queue in (0, 1, 2):
        await env.setup_queue(queue)
    int8 = await int8_table(env, 0)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0xC00)
    env.hbm.set_fixed_latency(200)
    bags = int8_bags(env)
    await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    await env.check(max_cycles=200_000)

    # Job B reads 512 rows of a table never read, in 12 bags of 40 and one of 32
    times = {}
    for number, name in ((2, "without"), (3, "with")):
        table = env.new_table(512, 64, Fmt.FP32, stride=256, base=env.alloc(512 * 256, SECTOR))
        await env.write_table(number, table)
        order = list(range(512))
        env.rng.shuffle(order)
        if name == "with":
            await start_command(env, hints, 1, number, order, next(tags))
        occupancy, _, grown = await measured_int8_run(env, int8, bags, next(tags), f"INT8 case, {name} the command")
        busy = await env.read(regs.STATUS) & regs.STATUS_PF_BUSY
        first = len(env.hbm.log)
        hit_before, miss_before = await env.cache_counts(2)
        doorbell = env.cycle
        job = await env.submit(2, env.make_job(number, [order[k:k + BAG_ROWS] for k in range(0, 512, BAG_ROWS)],
                                               next(tags)))
        await env.check(max_cycles=100_000)
        hit, miss = await env.cache_counts(2)
        times[name] = job.record_cycle - doorbell
        dut._log.info(f"job B {name} the command: {times[name]} cycles from its doorbell to its completion record, "
                      f"{(hit - hit_before) & 0xFFFF_FFFF} hits, {(miss - miss_before) & 0xFFFF_FFFF} misses, "
                      f"{len(reads_in(env, region_sectors(table), first))} reads; INT8 case at "
                      f"{100 * occupancy:.1f}%, {grown.rows} hint rows looked up during it, PF_BUSY {busy} when B "
                      f"was rung")
    dut._log.info(f"PERF prefetch_benefit job B {times['without']} cycles without the command, {times['with']} "
                  f"with it (FP32, D = 64, 512 rows in bags of 40, latency 200, measured by make test, "
                  f"test_perf_prefetch_benefit)")
    await env.finish()
    await hints.check()
