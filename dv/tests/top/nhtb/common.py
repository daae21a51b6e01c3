"""Helpers shared by several top-level test modules."""

from cocotb.triggers import ClockCycles


def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def wait_until(env, predicate, max_cycles, what, poll=8):
    start = env.cycle
    while not predicate():
        if env.cycle - start > max_cycles:
            env.fail(f"{what} not seen within {max_cycles} cycles")
        await ClockCycles(env.dut.clk, poll)
