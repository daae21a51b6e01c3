"""Top-level tests written for faults of the mutation test that no other test caught."""

import cocotb

from nh_model import Fmt, JobDesc, Status
from nhtb import regs
from nhtb.env import Env


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_register_read_back(dut):
    """Every read-write field keeps what was written, in the global and in each queue's registers."""
    env = await Env.create(dut, seed=21, max_cycles=40_000)

    # ECC_INJECT with ARM clear arms nothing and reads back RAM, DOUBLE and BIT
    globals_written = {
        regs.WDOG_CTRL: 0x9_A5C3,
        regs.WDOG_RD0: 0xF_0F0F,
        regs.WDOG_RD1: 0x0_1234,
        regs.WDOG_OUT: 0x5_5AA5,
        regs.ECC_INJECT: (0x2A6 << 16) | (1 << 8) | 5,
        regs.TD_BASE_LO: 0xDEAD_BEEC,
        regs.TD_BASE_HI: 0xA5C3,
        regs.TD_LAST_ROW: 0x0123_4567,
    }
    for address, value in globals_written.items():
        await env.write(address, value)
    for address, value in globals_written.items():
        got = await env.read(address)
        if got != value:
            env.fail(f"register {address:#06x} reads {got:#x} after writing {value:#x}")

    # Distinct values per queue, so a field that lands in another queue shows up
    def queue_values(queue):
        return {
            regs.RING_BASE_LO: (0x1234_5600 + 0x40 * queue) & 0xFFFF_FFC0,
            regs.RING_BASE_HI: 0x8001 + 0x1111 * queue,
            regs.CPL_BASE_LO: 0x0ABC_0000 + 0x20 * queue,
            regs.CPL_BASE_HI: 0x4002 + 0x0101 * queue,
            regs.WEIGHT: 0x80 + queue,
            regs.IRQ_EN: 1,
        }
    for queue in range(8):
        for offset, value in queue_values(queue).items():
            await env.qwrite(queue, offset, value)
    for queue in range(8):
        for offset, value in queue_values(queue).items():
            got = await env.qread(queue, offset)
            if got != value:
                env.fail(f"queue {queue} register {offset:#04x} reads {got:#x} after writing {value:#x}")

    # Back to the reset values, so the end-of-test checks see a quiet engine
    await env.write(regs.ECC_INJECT, 0)
    for queue in range(8):
        await env.qwrite(queue, regs.IRQ_EN, 0)
    await env.finish()


def offsets_job(env, table, tag, offsets, idx64=0):
    """A job with the offsets as given, at a 64-byte aligned address, and indices enough for them."""
    size = 8 if idx64 else 4
    offsets_at = env.alloc(size * len(offsets), 64)
    env.mem.write(offsets_at, b"".join((o & ((1 << 8 * size) - 1)).to_bytes(size, "little") for o in offsets))
    count = max([o for o in offsets if 0 <= o < 1 << 20] + [1])
    indices_at = env.alloc(size * count, 64)
    env.mem.write(indices_at, b"".join((k % 8).to_bytes(size, "little") for k in range(count)))
    return JobDesc(opcode=1, table=table, tag=tag, bags=len(offsets) - 1, offsets=offsets_at, indices=indices_at,
                   idx64=idx64, dest=1)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_offsets_order_at_beat_start(dut):
    """An offset below its predecessor in the first lane of a 32-byte beat is OFFSET_ORDER, in both widths."""
    env = await Env.create(dut, seed=22, max_cycles=100_000)
    await env.setup_queue(0)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tag = 0x600
    good = list(range(0, 41, 2))
    # Lane 0 of the second and third beat: offsets 8 and 16 of int32, 4 and 8 of int64
    for idx64, positions in ((0, (8, 16)), (1, (4, 8))):
        for position in positions:
            bad = list(good)
            bad[position] = bad[position - 1] - 1
            tag += 1
            job = await env.submit(0, offsets_job(env, 0, tag, bad, idx64))
            if job.results[0].completion.status != Status.REJECTED:
                env.fail(f"offsets {bad} are not malformed in the model")
            tag += 1
            await env.submit(0, env.make_job(0, [[1, 2], [3]], tag, dest=1))
    await env.finish()
