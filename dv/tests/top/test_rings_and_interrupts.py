"""Top-level tests of descriptor and completion rings as they wrap and fill, and of every queue's interrupt."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nh_model import Fmt, JobDesc
from nhtb import regs
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.resources import check_idle_resources


# Ring wraps and a full completion ring

def ring_entries_read(env, queue):
    """Ring entries of a queue in the order the engine read them."""
    state = env.queues[queue]
    start, end = state["ring"], state["ring"] + (64 << state["log2"])
    entries = []
    for _, _, address, beats in env.ctrl_reads:
        if start <= address < end:
            if (address - start) % 64 or beats % 2:
                env.fail(f"queue {queue}: ring read of {beats} beats at {address:#x} is not whole descriptors")
            entries += [(address - start) // 64 + k for k in range(beats // 2)]
    return entries


async def setup_rings(env, queue, ring_log2, cpl_log2):
    """A queue with rings of its own sizes; the bench's completion ring follows CPL_SIZE."""
    await env.setup_queue(queue, log2_entries=ring_log2, enable=False)
    state = env.queues[queue]
    state["cpl"] = env.alloc(32 << cpl_log2, 32)
    env.scoreboard.set_cpl_ring(queue, state["cpl"], cpl_log2)
    await env.qwrite(queue, regs.CPL_BASE_LO, state["cpl"] & 0xFFFFFFFF)
    await env.qwrite(queue, regs.CPL_BASE_HI, state["cpl"] >> 32)
    await env.qwrite(queue, regs.CPL_SIZE, cpl_log2)
    await env.qwrite(queue, regs.QCTRL, regs.QCTRL_ENABLE)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ring_wraps(dut):
    """Every queue's descriptor and completion rings wrap several times with small rings of different sizes."""
    env = await Env.create(dut, seed=63, max_cycles=30_000)
    env.hbm.set_latency(10, 40)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter(0x900)
    sizes = {queue: (1 + queue % 3, 1 + (queue + 1) % 3) for queue in range(8)}
    for queue, (ring_log2, cpl_log2) in sizes.items():
        await setup_rings(env, queue, ring_log2, cpl_log2)
    counts = {queue: 3 * (1 << max(sizes[queue])) + 1 for queue in range(8)}

    # Software keeps at most a ring's worth of descriptors ahead of RING_HEAD
    heads = {queue: 0 for queue in range(8)}
    while any(env.queues[queue]["tail"] < counts[queue] for queue in range(8)):
        for queue in range(8):
            state = env.queues[queue]
            if state["tail"] >= counts[queue]:
                continue
            heads[queue] = await env.qread(queue, regs.RING_HEAD)
            if state["tail"] - heads[queue] < 1 << state["log2"]:
                bags = [[env.rng.randrange(64) for _ in range(env.rng.randint(1, 3))]
                        for _ in range(env.rng.randint(1, 3))]
                await env.submit(queue, env.make_job(0, bags, next(tags), dest=env.rng.getrandbits(1)))
        await env.consume_records()
        await ClockCycles(dut.clk, 16)
    await env.check()
    for queue in range(8):
        ring_log2, cpl_log2 = sizes[queue]
        values = (await env.qread(queue, regs.RING_HEAD), await env.qread(queue, regs.RING_TAIL),
                  await env.qread(queue, regs.CPL_TAIL), await env.qread(queue, regs.CPL_HEAD))
        if values != (counts[queue],) * 4:
            env.fail(f"queue {queue}: RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD read {values}, expected "
                     f"{counts[queue]} each")
        want = [k % (1 << ring_log2) for k in range(counts[queue])]
        got = ring_entries_read(env, queue)
        if got != want:
            env.fail(f"queue {queue}: ring entries read in the order {got}, expected {want}")
    await check_idle_resources(env)
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_full_completion_ring(dut):
    """A completion ring of two entries that software does not consume holds back descriptor fetches."""
    env = await Env.create(dut, seed=64, max_cycles=30_000)
    env.hbm.set_latency(10, 40)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter(0xA00)
    await setup_rings(env, 0, 4, 1)
    await setup_rings(env, 1, 4, 4)
    jobs = [await env.submit(0, env.make_job(0, [[k, k + 1], [k + 2]], next(tags), dest=k % 2)) for k in range(7)]
    others = [await env.submit(1, env.make_job(0, [[k]], next(tags))) for k in range(4)]

    async def expect_counts(head, tail, what):
        await ClockCycles(dut.clk, 2_000)
        got = (await env.qread(0, regs.RING_HEAD), await env.qread(0, regs.CPL_TAIL))
        entries = ring_entries_read(env, 0)
        if got != (head, tail) or entries != list(range(head)):
            env.fail(f"{what}: RING_HEAD, CPL_TAIL read {got} and entries {entries} were read, expected "
                     f"({head}, {tail}) and entries 0 to {head - 1}")
        done = sum(job.record is not None for job in jobs)
        if done != tail:
            env.fail(f"{what}: {done} records written, CPL_TAIL reads {tail}")

    # Two entries promised, none consumed: the third descriptor waits
    await expect_counts(2, 2, "nothing consumed")
    await env.qwrite(0, regs.CPL_HEAD, 1)
    await expect_counts(3, 3, "one record consumed")
    await env.qwrite(0, regs.CPL_HEAD, 3)
    await expect_counts(5, 5, "three records consumed")
    if any(job.record is None for job in others):
        env.fail("queue 1 was held back by the full completion ring of queue 0")
    await env.qwrite(1, regs.CPL_HEAD, 4)
    env.queues[1]["consumed"] = 4

    # The ring runs on once software consumes
    await env.check()
    if await env.qread(0, regs.RING_HEAD) != 7:
        env.fail("RING_HEAD of queue 0 is not 7 once every record was consumed")
    await env.finish()
    await check_idle_resources(env)


# Ring counts across 2^16

WRAP_JOBS = (1 << 16) + 512


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_ring_counts_wrap(dut):
    """RING_HEAD, RING_TAIL, CPL_HEAD and CPL_TAIL of one queue run past 2^16 with zero-bag jobs.

    Rings of 2^15 entries are filled a batch at a time. The bench checks
    every record in its ring slot, and the counts are read at every batch.
    """
    env = await Env.create(dut, seed=68, max_cycles=1_500_000)
    queue = 5
    await env.setup_queue(queue, log2_entries=15)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tags = tag_counter(0xE00)
    batch = 2048
    state = env.queues[queue]
    while state["tail"] < WRAP_JOBS:
        for _ in range(min(batch, WRAP_JOBS - state["tail"])):
            desc = JobDesc(opcode=1, table=0, tag=next(tags), bags=0, dest=state["tail"] % 2,
                           out_base=0x40, out_stride=64)
            await env.submit(queue, desc, ring=False)
        await env.ring_doorbells()
        await env.check(max_cycles=400_000, settle=20)
        # Checked jobs leave the scoreboard, which looks for the next job to complete in a list
        env.scoreboard.jobs[queue] = [job for job in env.scoreboard.jobs[queue] if not job.checked]
        count = state["tail"] & 0xFFFF
        values = (await env.qread(queue, regs.RING_HEAD), await env.qread(queue, regs.RING_TAIL),
                  await env.qread(queue, regs.CPL_TAIL), await env.qread(queue, regs.CPL_HEAD))
        dut._log.info(f"{state['tail']} jobs at cycle {env.cycle}: RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD "
                      f"read {values}")
        if values != (count,) * 4:
            env.fail(f"after {state['tail']} jobs RING_HEAD, RING_TAIL, CPL_TAIL, CPL_HEAD read {values}, "
                     f"expected {count} each")
    await check_idle_resources(env)
    await env.finish()


# Interrupts of every queue at once

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_interrupts(dut):
    """All eight completion interrupts raised at once, then cleared, by IRQ_STATUS and by IRQ_EN."""
    env = await Env.create(dut, seed=65, max_cycles=20_000)
    await env.write_table(0, env.new_table(32, 16, Fmt.FP32))
    tags = tag_counter(0xB00)
    for queue in range(8):
        await env.setup_queue(queue)
        await env.qwrite(queue, regs.IRQ_EN, 1)

    async def expect_irq(value, what):
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        line = int(dut.irq.value)
        await RisingEdge(dut.clk)
        summary = await env.read(regs.IRQ_SUMMARY)
        statuses = [await env.qread(queue, regs.IRQ_STATUS) for queue in range(8)]
        if line != value or summary != value:
            env.fail(f"{what}: o_irq {line:#04x}, IRQ_SUMMARY {summary:#04x}, expected {value:#04x}")
        return statuses

    for round_number in range(2):
        for queue in range(8):
            await env.submit(queue, env.make_job(0, [[queue, 1], [2]], next(tags), dest=queue % 2))
        await env.check()
        statuses = await expect_irq(0xFF, "a completion on every queue")
        if statuses != [1] * 8:
            env.fail(f"IRQ_STATUS of the queues read {statuses} with every interrupt raised")
        remaining = 0xFF
        for queue in range(8):
            # The first round clears the status, the second masks the line and then clears
            if round_number == 0:
                await env.qwrite(queue, regs.IRQ_STATUS, 1)
            else:
                await env.qwrite(queue, regs.IRQ_EN, 0)
            remaining &= ~(1 << queue)
            statuses = await expect_irq(remaining, f"queue {queue} {'cleared' if round_number == 0 else 'masked'}")
        if round_number == 1:
            if statuses != [1] * 8:
                env.fail(f"IRQ_STATUS read {statuses} after IRQ_EN was cleared, expected every status kept")
            for queue in range(8):
                await env.qwrite(queue, regs.IRQ_STATUS, 1)
                await env.qwrite(queue, regs.IRQ_EN, 1)
            await expect_irq(0, "every status cleared and IRQ_EN set again")
    await env.finish()
    await check_idle_resources(env)
