"""Top-level tests written for faults of the mutation test that no other test caught."""

import cocotb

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
