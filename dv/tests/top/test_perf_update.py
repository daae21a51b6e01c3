"""The update rate: an UPDATE of 4,096 rows, one contribution each, from its doorbell to its completion record."""

import cocotb

from nhtb import perf
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.prefetch import reads_in
from nhtb.update import Trainer

ENTRIES = 4096
GRAD_ROWS = 256
LATENCY = 200
TARGET = 12


async def update_rate(dut, seed, dim, max_cycles, name, target=None):
    """Cycles per row of the specification's update shape at dimension dim, logged as a PERF line before the
    job is checked. Fails above the target, when one is given.

    Rows lie on sector boundaries and the table is never read before, so every trained row misses. The read
    ports, the control master and the row write responses all answer after 200 cycles.
    """
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    await env.setup_queue(0)
    trainer = Trainer(env)
    stride = (4 * dim + 4 + 63) // 64 * 64
    table = await trainer.table(0, ENTRIES, dim, stride=stride)
    grad = trainer.gradients(GRAD_ROWS, dim)
    env.hbm.set_fixed_latency(LATENCY)
    env.ctrl_latency = (LATENCY, LATENCY)
    env.out_write.latency = LATENCY

    # Every gradient row is read by 16 entries, in a shuffled order
    contributions = [[u % GRAD_ROWS] for u in range(ENTRIES)]
    env.rng.shuffle(contributions)
    desc = trainer.make_update(0, list(range(ENTRIES)), contributions, (*grad, GRAD_ROWS),
                               next(tag_counter(dim)))
    first = len(env.hbm.log)
    start = perf.Snapshot(env)
    doorbell = env.cycle
    job = await trainer.submit(0, desc)
    await env.wait_jobs(max_cycles=max_cycles - 20_000, poll=256)
    end = perf.Snapshot(env)
    cycles = job.record_cycle - doorbell
    # Every sector of the rows' D + 1 words
    region = range(table.base // 64, (table.row_address(table.last_row) + 4 * dim + 4 + 63) // 64)
    table_reads = len(reads_in(env, set(region), first))
    rate = cycles / ENTRIES
    goal = f"target {target}" if target else "reported"
    dut._log.info(f"PERF {name} {rate:.2f} cycles per row {goal} ({cycles} cycles for {ENTRIES} rows of D = {dim}, "
                  f"STRIDE {stride}, one contribution each over {GRAD_ROWS} gradient rows, {table_reads} sector "
                  f"reads of the trained table, latency {LATENCY} on reads, control reads and write responses, "
                  f"measured by make test, test_perf_{name})")
    perf.report(env, start, end)
    await env.finish(max_cycles=20_000)
    trainer.check_tables()
    if target and rate > target:
        env.fail(f"{rate:.2f} cycles per row is above the target of {target}")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_perf_update_rate(dut):
    """D = 128: at least one row every 12 cycles from the doorbell to the completion record."""
    await update_rate(dut, 801, 128, 400_000, "update_rate", TARGET)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_perf_update_rate_d4(dut):
    """The same shape at D = 4, reported."""
    await update_rate(dut, 802, 4, 400_000, "update_rate_d4")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_perf_update_rate_d512(dut):
    """The same shape at D = 512, reported."""
    await update_rate(dut, 803, 512, 800_000, "update_rate_d512")
