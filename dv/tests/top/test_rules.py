"""Top-level tests of the order of error records and of a job's first error among several."""

import cocotb

from nh_model import Fmt, Ram, Reason, Status, log_group
from nhtb import regs
from nhtb.env import LOG_ENTRIES, Env
from nhtb.hbm import DECERR, SLVERR

SECTOR = 64


def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def aligned_table(env, number, rows, failing):
    """An FP32 table of one sector a row, whose rows in failing get SLVERR or DECERR on every read."""
    base = env.alloc(rows * SECTOR, SECTOR, 0)
    table = env.new_table(rows, 16, Fmt.FP32, base=base)
    await env.write_table(number, table)
    for row, response in failing.items():
        sector = table.row_address(row) // SECTOR
        env.hbm.errors[sector] = response
        env.model.row_faults[sector] = Reason.ROW_SLVERR if response == SLVERR else Reason.ROW_DECERR
    return table


# Error log order and overflow

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_error_log_keeps_first_records(dut):
    """Four queues at once cause 96 records with no pop: the log keeps the first of each ordered group."""
    env = await Env.create(dut, seed=81, max_cycles=300_000)
    queues = range(4)
    for queue in queues:
        await env.setup_queue(queue, log2_entries=5)
    # Rows 40 to 63 fail on every read, half with SLVERR and half with DECERR
    failing = {row: SLVERR if row % 2 else DECERR for row in range(40, 64)}
    await aligned_table(env, 0, 64, failing)
    env.hbm.set_latency(20, 200)
    tags = tag_counter(0x3000)

    # Each queue: a bag of skipped indices, a bag of failed rows, a job on a table
    # never written, in turn, so that every group has several records
    caused = 0
    for round_number in range(2):
        for queue in queues:
            skipped = [1000 + 7 * queue + k for k in range(5)]
            # Failed rows in no particular order, so that index order is not address order
            rows = [40 + (6 * queue + 3 * round_number + k) % 24 for k in range(6)]
            env.rng.shuffle(rows)
            bags = [[1, skipped[0], 2, skipped[1], skipped[2], 3, skipped[3], skipped[4]], rows[:3] + [4] + rows[3:],
                    [5, 6]]
            await env.submit(queue, env.make_job(0, bags, next(tags), skip=1), ring=False)
            rejected = env.make_job(0, [[1]], next(tags), dest=1)
            rejected.table = 9
            await env.submit(queue, rejected, ring=False)
            await env.submit(queue, env.make_job(0, [[7, 8]], next(tags)), ring=False)
            caused += 5 + 6 + 1
    await env.ring_doorbells()
    await env.check(max_cycles=200_000)

    held = [record for record, _ in env.records]
    overflow = caused - len(held)
    queues_held = sorted({record.queue for record in held})
    groups = {log_group(record) for record in held} - {None}
    dut._log.info(f"{caused} records caused, {len(held)} held from queues {queues_held} in {len(groups)} groups, "
                  f"{overflow} dropped; {env.open_groups} groups left open")
    if len(held) != LOG_ENTRIES:
        env.fail(f"the log held {len(held)} records after {caused} with no pop, expected {LOG_ENTRIES}")
    if len(queues_held) < 2:
        env.fail(f"the log held records of queue {queues_held} only, so the jobs did not run at once")
    if env.open_groups:
        env.fail(f"{env.open_groups} ordered groups could not be checked")
    await env.finish()


# First error of a bag with an accumulator error and a row error

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_acc_ecc_after_row_error(dut):
    """An accumulator double error found before a failed row of its bag: the row's error is the first error."""
    env = await Env.create(dut, seed=82, max_cycles=200_000)
    await env.setup_queue(0)
    table = await aligned_table(env, 0, 32, {30: SLVERR, 31: DECERR})
    env.hbm.set_latency(20, 60)
    tags = tag_counter(0x3100)

    # The armed write is bag 0's first accumulator word, which rows 1 or 2 read back
    # before row 30 fails, so the bag has ACC_ECC first in index order
    cases = [
        ([[1, 2, 30], [3, 4]], Reason.ROW_SLVERR, 0, 30),
        # The lowest poisoned bag decides, here by its accumulator error alone
        ([[5, 6, 7], [8, 31, 9]], Reason.ACC_ECC, 0, 0),
        ([[10, 11, 31, 12]], Reason.ROW_DECERR, 0, 31),
    ]
    for number, (bags, reason, bag, index) in enumerate(cases):
        await env.write(regs.ECC_INJECT, Ram.ACC | (1 << 8) | (2 << 16) | (1 << 31))
        desc = env.make_job(0, bags, next(tags))
        env.model.failed_bags = {0: Reason.ACC_ECC}
        result = env.expect_result(0, desc)
        env.model.failed_bags = {}
        completion = result.completion
        if (completion.status, completion.reason, completion.bag, completion.index) != (Status.ERROR, reason, bag,
                                                                                      index):
            env.fail(f"case {number}: the model gives {completion}, expected {reason.name} in bag {bag}")
        job = await env.submit(0, desc, results=[result])
        env.expected_ecc[Ram.ACC] = (0, number + 1, number + 1)
        await env.check()
        if await env.read(regs.ECC_INJECT) >> 31:
            env.fail(f"case {number}: ARM still set after the job")
        dut._log.info(f"case {number}: first error {Reason(job.record.reason).name} bag {job.record.bag} "
                      f"index {job.record.index}")
    await env.finish()
