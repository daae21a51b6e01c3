"""Top-level tests of the job that follows an UPDATE rejected in its first pass."""

import cocotb

from nh_model import Reason, Status
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.update import Trainer

TABLE = 1
DIM = 8
ROWS = 16
GRAD_ROWS = 4
# Row list and offsets of the rejected UPDATE, each failing at a position past 0
BAD_ROWS = [1, 2, 1, 4]
GOOD_ROWS = [1, 2, 3, 4]
BAD_OFFSETS = [0, 1, 2, 3, 1]
CONTRIBUTIONS = [[0], [1], [2], [3]]


async def rejected_then_empty(env, trainer, tags, grad, kind, follower, together):
    """Ring an UPDATE rejected with ROWS_BAD or OFFSET_ORDER, then an UPDATE with U = 0 or a forward job with
    B = 0 on the same queue, and check both against the model."""
    if kind == "rows":
        bad = trainer.make_update(TABLE, BAD_ROWS, CONTRIBUTIONS, grad, next(tags))
        reason, index = Reason.ROWS_BAD, 2
    else:
        bad = trainer.make_update(TABLE, GOOD_ROWS, CONTRIBUTIONS, grad, next(tags), offsets=BAD_OFFSETS)
        reason, index = Reason.OFFSET_ORDER, 4
    first = await trainer.submit(0, bad)
    completion = first.results[0].completion
    if (completion.status, completion.reason, completion.index) != (Status.REJECTED, reason, index):
        env.fail(f"the model gives {completion} for the {kind} case, expected {reason.name} at {index}")
    if not together:
        await env.wait_jobs()

    if follower == "update":
        desc = trainer.make_update(TABLE, [], [], grad, next(tags))
        second = await trainer.submit(0, desc)
    else:
        desc = env.make_job(TABLE, [], next(tags))
        second = await env.submit(0, desc)
    completion = second.results[0].completion
    if completion.status != Status.OK or completion.bags_out or completion.skipped:
        env.fail(f"the model gives {completion} for the {follower} with nothing to do")
    await env.check()
    record = second.record
    env.dut._log.info(f"{kind} then {follower} ({'together' if together else 'after its record'}): first "
                      f"{Status(first.record.status).name} {Reason(first.record.reason).name} INDEX "
                      f"{first.record.index}, second {Status(record.status).name} "
                      f"{Reason(record.reason).name} INDEX {record.index}")


async def run_cases(dut, seed, kinds):
    env = await Env.create(dut, seed=seed, max_cycles=120_000)
    await env.setup_queue(0)
    trainer = Trainer(env)
    await trainer.table(TABLE, ROWS, DIM)
    address, stride = trainer.gradients(GRAD_ROWS, DIM)
    grad = (address, stride, GRAD_ROWS)
    tags = tag_counter(seed << 8)
    failures = []
    for latency in (0, 20):
        env.ctrl_latency = (latency, latency)
        for kind in kinds:
            for follower in ("update", "forward"):
                for together in (True, False):
                    try:
                        await rejected_then_empty(env, trainer, tags, grad, kind, follower, together)
                    except AssertionError as error:
                        failures.append(f"{kind} then {follower}, {'together' if together else 'after'}, "
                                        f"control latency {latency}: {error}")
                        env.failures.clear()
    await env.finish()
    trainer.check_tables()
    if failures:
        for failure in failures:
            dut._log.error(failure)
        env.fail(f"{len(failures)} of {8 * len(kinds)} cases failed, first: {failures[0]}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_empty_job_after_rows_bad(dut):
    """An UPDATE rejected with ROWS_BAD at position 2, then an UPDATE with U = 0 or a job with B = 0 on the same
    queue: the second completes OK with zero counts and writes no error record."""
    await run_cases(dut, 91, ["rows"])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_empty_job_after_offset_order(dut):
    """As above after an UPDATE rejected with OFFSET_ORDER at position 4 in its first pass."""
    await run_cases(dut, 92, ["offsets"])
