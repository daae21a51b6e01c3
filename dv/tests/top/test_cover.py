"""Top-level tests for cover points of the verification plan that the other tests do not reach."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from nh_model import Fmt, Reason
from nhtb import regs
from nhtb.env import Env
from nhtb.resources import check_idle_resources
from nhtb.scoreboard import Scoreboard


def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def wait_high(env, signal, cycles, what):
    for _ in range(cycles):
        if int(signal.value):
            return
        await RisingEdge(env.dut.clk)
    env.fail(f"{what} not seen within {cycles} cycles")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_long_stalls_and_all_interrupts(dut):
    """Output W held back for 100 cycles and the stream for 1,100, then a completion interrupt on every queue."""
    env = await Env.create(dut, seed=31, max_cycles=100_000)
    for queue in range(8):
        await env.setup_queue(queue)
        await env.qwrite(queue, regs.IRQ_EN, 1)
    await env.write_table(0, env.new_table(32, 64, Fmt.FP32))
    tags = tag_counter(0x300)

    # Both channels start held, so the first beat of each waits
    env.out_write.w_channel.pause = True
    env.axis.pause = True
    for queue in range(8):
        bags = [[env.rng.randrange(32) for _ in range(3)] for _ in range(4)]
        await env.submit(queue, env.make_job(0, bags, next(tags), dest=queue % 2))
    await wait_high(env, dut.m_out_wvalid, 20_000, "an output write beat")
    await ClockCycles(dut.clk, 100)
    env.out_write.w_channel.pause = False
    await wait_high(env, dut.m_axis_tvalid, 20_000, "a stream beat")
    await ClockCycles(dut.clk, 1_100)
    env.axis.pause = False
    await env.check()

    # Every queue has written a record, so every interrupt is raised until cleared
    summary = await env.read(regs.IRQ_SUMMARY)
    if summary != 0xFF or int(dut.irq.value) != 0xFF:
        env.fail(f"IRQ_SUMMARY reads {summary:#x} and o_irq is {int(dut.irq.value):#x}, expected 0xff")
    for queue in range(8):
        await env.qwrite(queue, regs.IRQ_STATUS, 1)
        await env.qwrite(queue, regs.IRQ_EN, 0)
    if await env.read(regs.IRQ_SUMMARY):
        env.fail("an interrupt stays raised after IRQ_STATUS was cleared")
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_row_read_timeout_at_reset_limit(dut):
    """A row read that is never answered is retired at the reset limit of 4,096 cycles, and its late response is dropped."""
    env = await Env.create(dut, seed=32, max_cycles=120_000)
    await env.setup_queue(0)
    env.hbm.set_latency(20, 60)
    table = env.new_table(64, 16, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(0, table)
    sector = table.base // 64 + 5
    env.hbm.delays[sector] = 12_000
    env.model.row_faults[sector] = Reason.ROW_TIMEOUT
    tags = tag_counter(0x400)
    await env.submit(0, env.make_job(0, [[1, 5], [2]], next(tags)))
    await env.check()
    env.model.row_faults.clear()

    # The response comes back long after the retirement and is counted as late
    env.expected_late = (1, 1)
    late = next(read for read in env.hbm.log if read.address // 64 == sector)
    while env.cycle < late.due + 100:
        await ClockCycles(dut.clk, 100)
    await env.submit(0, env.make_job(0, [[5, 1]], next(tags)))
    await env.finish()
    await check_idle_resources(env)


async def reset_and_check(env, queues):
    """Global reset, then the queue registers read their reset values and the bench forgets the old jobs."""
    await env.reset(wait_ready=False)
    env.axis.pause = False
    env.out_write.b_channel.pause = False
    await env.wait_cache_ready()
    for queue in queues:
        for offset in (regs.RING_HEAD, regs.RING_TAIL, regs.CPL_TAIL, regs.QCTRL):
            if await env.qread(queue, offset):
                env.fail(f"queue {queue} register {offset:#x} not cleared by reset")
    env.scoreboard = Scoreboard(env)
    env.tables.clear()
    await ClockCycles(env.dut.clk, 2_000)
    for queue in queues:
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(32, 128, Fmt.FP32))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_mid_packet_with_writes_outstanding(dut):
    """Global reset while output writes wait for their responses, and again while a stream packet waits."""
    env = await Env.create(dut, seed=33, max_cycles=100_000)
    queues = range(2)
    for queue in queues:
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(32, 128, Fmt.FP32))
    tags = tag_counter(0x500)

    # Output write responses held, then a reset
    env.out_write.b_channel.pause = True
    bags = [[env.rng.randrange(32) for _ in range(4)] for _ in range(3)]
    await env.submit(0, env.make_job(0, bags, next(tags), dest=0))
    await wait_high(env, dut.m_out_wvalid, 20_000, "an output write beat")
    await ClockCycles(dut.clk, 100)
    await reset_and_check(env, queues)

    # The stream held, then a reset
    env.axis.pause = True
    await env.submit(1, env.make_job(0, bags, next(tags), dest=1))
    await wait_high(env, dut.m_axis_tvalid, 20_000, "a stream beat")
    await ClockCycles(dut.clk, 100)
    await reset_and_check(env, queues)

    # Nothing of the old jobs comes out, and new ones run
    for queue in queues:
        await env.submit(queue, env.make_job(0, [[1, 2], [3]], next(tags), dest=queue))
    await env.finish()
