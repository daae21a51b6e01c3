"""The INT8 lane-occupancy case while another queue runs the update-rate UPDATE, reported."""

import cocotb

from nh_model import Fmt
from nhtb import perf
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.prefetch import reads_in, region_sectors
from nhtb.update import Trainer

INT8_ROWS = 400
INT8_DIM = 128
INT8_STRIDE = 192
BAG_ROWS = 40
ENTRIES = 4096
GRAD_ROWS = 256
UPDATE_DIM = 128
LATENCY = 200


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_perf_lane_occupancy_update(dut):
    """INT8, D = 128, bags of 40, 200 bags to the stream on queue 0, measured after a warm-up run, while queue 1
    runs the UPDATE of the update-rate case (D = 128, 4,096 entries of one contribution over 256 gradient
    rows, reads, control reads and row write responses after 200 cycles). Reported, with the UPDATE's rate."""
    env = await Env.create(dut, seed=431, max_cycles=500_000)
    for queue in (0, 1):
        await env.setup_queue(queue)
    trainer = Trainer(env)
    int8 = env.new_table(INT8_ROWS, INT8_DIM, Fmt.INT8, stride=INT8_STRIDE,
                         base=env.alloc(INT8_ROWS * INT8_STRIDE, 64))
    await env.write_table(0, int8)
    stride = (4 * UPDATE_DIM + 4 + 63) // 64 * 64
    await trainer.table(1, ENTRIES, UPDATE_DIM, stride=stride)
    grad = trainer.gradients(GRAD_ROWS, UPDATE_DIM)
    tags = tag_counter(0x7100)
    bags = [[env.rng.randrange(INT8_ROWS) for _ in range(BAG_ROWS)] for _ in range(200)]
    env.hbm.set_fixed_latency(LATENCY)
    env.ctrl_latency = (LATENCY, LATENCY)
    env.out_write.latency = LATENCY

    # Warm-up run, then the UPDATE and the measured run rung together
    await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    await env.check(max_cycles=200_000)
    contributions = [[u % GRAD_ROWS] for u in range(ENTRIES)]
    env.rng.shuffle(contributions)
    desc = trainer.make_update(1, list(range(ENTRIES)), contributions, (*grad, GRAD_ROWS), next(tags))
    reads = len(env.hbm.log)
    update = await trainer.submit(1, desc)
    update_doorbell = env.doorbell_cycles[-1]
    start = perf.Snapshot(env)
    job = await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    doorbell = env.doorbell_cycles[-1]
    await env.wait_jobs(max_cycles=400_000, poll=256)
    end = perf.Snapshot(env)

    cycles = job.record_cycle - doorbell
    beats = sum(len(bag) for bag in bags) * INT8_DIM // 32
    occupancy = beats / cycles
    counted = (end.lanes_busy - start.lanes_busy) / 32 / cycles
    misses = len(reads_in(env, region_sectors(int8), reads))
    rate = (update.record_cycle - update_doorbell) / ENTRIES
    running = update.record_cycle > job.record_cycle
    dut._log.info(perf.perf_line(
        "lane_occupancy_update", occupancy, 0.85,
        f"reported, INT8 case on queue 0 with queue 1's UPDATE of {ENTRIES} rows at D = {UPDATE_DIM} rung "
        f"just before it, {beats} beats of 32 lanes in {cycles} cycles, {100 * counted:.1f}% counted at the "
        f"reducer input with the UPDATE's beats, {misses} INT8 sector reads, the UPDATE at {rate:.2f} cycles a row and "
        f"{'still running' if running else 'done'} at the INT8 job's record, measured by make test, "
        f"test_perf_lane_occupancy_update"))
    perf.report(env, start, end)
    await env.finish(max_cycles=20_000)
    trainer.check_tables()
    if not running:
        dut._log.warning("the UPDATE completed before the INT8 job, so it did not run throughout")
