"""Top-level tests of register writes: read-back, writes with partial strobes, and counters cleared by a write."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nh_model import ErrorRecord, Fmt, Ram, Reason
from nhtb import regs
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.resources import check_idle_resources


# Read-back of every read-write field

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


# Register writes with partial WSTRB, and counters cleared by a write

async def raw_write(env, address, data, strobe):
    """One AXI4-Lite write with a strobe of our choice; returns BRESP."""
    dut = env.dut
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = strobe
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    waiting = {"aw", "w"}
    for _ in range(2_000):
        await ReadOnly()
        taken = {name for name in waiting if int(getattr(dut, f"s_axil_{name}ready").value)}
        await RisingEdge(dut.clk)
        for name in taken:
            getattr(dut, f"s_axil_{name}valid").value = 0
        waiting -= taken
        if not waiting:
            break
    else:
        env.fail(f"register write {address:#06x} with WSTRB {strobe:#x} not taken within 2,000 cycles")
    for _ in range(2_000):
        channel = env.axil.write_if.b_channel
        if not channel.empty():
            return int(channel.recv_nowait().bresp)
        await RisingEdge(dut.clk)
    env.fail(f"register write {address:#06x} with WSTRB {strobe:#x} not answered within 2,000 cycles")


STROBES = [0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0x5, 0x6]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_register_strobes_and_counter_clear(dut):
    """A write with WSTRB not all ones answers SLVERR and has no effect on any register; counters clear on a write."""
    env = await Env.create(dut, seed=66, max_cycles=20_000)
    await env.setup_queue(0)
    await env.setup_queue(1)
    table = env.new_table(32, 16, Fmt.FP32)
    await env.write_table(0, table)
    tags = tag_counter(0xC00)

    # Something in every counter and in the log: 33 rejections fill the log and drop one,
    # a single flip in a descriptor word counts in ECC_SINGLE and a double flip rejects a job
    for _ in range(33):
        desc = env.make_job(0, [[1]], next(tags), dest=1)
        desc.table = 9
        await env.submit(0, desc)
    await env.write(regs.ECC_INJECT, Ram.DESC | (2 << 16) | (1 << 31))
    await env.write_table(1, table, check=False)
    await env.submit(1, env.make_job(1, [[3, 4]], next(tags)))
    await env.wait_jobs()
    await env.write(regs.ECC_INJECT, Ram.DESC | (1 << 8) | (4 << 16) | (1 << 31))
    await env.write_table(2, table, check=False)
    desc = env.make_job(2, [[5]], next(tags))
    await env.submit(1, desc, results=[env.model.run(desc, 1, None, Reason.TABLE_ECC)])
    await env.wait_jobs()
    await ClockCycles(dut.clk, 100)
    problems = env.scoreboard.check(False)
    if problems:
        env.fail(f"{len(problems)} problems in the jobs of the setup, first: {problems[0]}")
    # Queue 0's 33 rejections come first and in ring order, so the log keeps the first 32
    # and drops the last one and the TABLE_ECC record
    kept = [ErrorRecord(Reason.TABLE_INVALID, 0, job.desc.tag, 0, 9, 0) for job in env.scoreboard.jobs[0][:32]]

    # Every register once, and every queue register of queue 1, before and after a partial write
    addresses = [address for address in (
        regs.ID, regs.VERSION, regs.STATUS, regs.WDOG_CTRL, regs.WDOG_RD0, regs.WDOG_RD1, regs.WDOG_OUT,
        regs.ECC_INJECT, regs.IRQ_SUMMARY, regs.TD_BASE_LO, regs.TD_BASE_HI, regs.TD_LAST_ROW, regs.TD_CFG,
        regs.TD_COMMIT, regs.TD_VALID_LO, regs.TD_VALID_HI, regs.ELOG_COUNT, regs.ELOG_OVERFLOW, regs.ELOG_POP,
        regs.ELOG_HEAD0, regs.ELOG_HEAD1, regs.ELOG_HEAD2, regs.ELOG_HEAD3)]
    addresses += [regs.err_count(reason) for reason in range(32)]
    addresses += [regs.ecc_single(ram) for ram in range(9)] + [regs.ecc_double(ram) for ram in range(9)]
    addresses += [regs.queue_reg(1, offset) for offset in range(0, 0x3C, 4)]
    await env.qwrite(1, regs.IRQ_EN, 1)
    readable = [address for address in addresses if address != regs.ELOG_POP]

    async def snapshot():
        return {address: await env.read(address) for address in readable}

    before = await snapshot()
    if before[regs.ELOG_COUNT] != 32 or before[regs.ELOG_OVERFLOW] != 2 or \
            before[regs.err_count(Reason.TABLE_INVALID)] != 33 or before[regs.ecc_single(Ram.DESC)] < 1 or \
            before[regs.ecc_double(Ram.DESC)] < 1 or before[regs.queue_reg(1, regs.IRQ_STATUS)] != 1:
        env.fail("the setup did not fill the log, the counters and IRQ_STATUS of queue 1: "
                 + ", ".join(f"{address:#06x}={before[address]:#x}" for address in (
                     regs.ELOG_COUNT, regs.ELOG_OVERFLOW, regs.err_count(Reason.TABLE_INVALID),
                     regs.ecc_single(Ram.DESC), regs.ecc_double(Ram.DESC), regs.queue_reg(1, regs.IRQ_STATUS))))
    # Values that would change the register if the write were taken
    special = {regs.queue_reg(1, regs.QCTRL): regs.QCTRL_PAUSE | regs.QCTRL_ABORT | regs.QCTRL_RESET,
               regs.queue_reg(1, regs.IRQ_EN): 0, regs.queue_reg(1, regs.IRQ_STATUS): 1}
    reads_before = len(env.ctrl_reads)
    for number, address in enumerate(addresses):
        strobe = STROBES[number % len(STROBES)]
        value = special.get(address, env.rng.getrandbits(32) | 0xF)
        response = await raw_write(env, address, value, strobe)
        if response != 2:
            env.fail(f"write of {value:#x} to {address:#06x} with WSTRB {strobe:#x} answered {response}, not SLVERR")
    await ClockCycles(dut.clk, 200)
    after = await snapshot()
    changed = [f"{address:#06x}: {before[address]:#x} -> {after[address]:#x}" for address in readable
               if after[address] != before[address]]
    if changed:
        env.fail(f"writes with partial WSTRB changed {len(changed)} registers: {', '.join(changed[:8])}")
    if len(env.ctrl_reads) != reads_before:
        env.fail("a partial write to RING_TAIL or QCTRL started a descriptor fetch")

    # Every counter clears on a write of any value, and only that counter
    counters = [regs.err_count(reason) for reason in range(32)]
    counters += [regs.ecc_single(ram) for ram in range(9)] + [regs.ecc_double(ram) for ram in range(9)]
    nonzero = [address for address in counters if before[address]]
    for address in nonzero:
        await env.write(address, env.rng.getrandbits(32))
        if await env.read(address):
            env.fail(f"counter {address:#06x} not cleared by a write")
        others = [other for other in nonzero if other > address]
        for other in others:
            if await env.read(other) != before[other]:
                env.fail(f"a write to counter {address:#06x} changed counter {other:#06x}")

    # The log still holds its records; the bench counts from zero again
    await env.qwrite(1, regs.IRQ_STATUS, 1)
    env.logged_total.clear()
    env.dropped_total = 0
    records = await env.drain_error_log()
    if [record for record, ecc in records] != kept or any(ecc for _, ecc in records):
        env.fail(f"the log holds {len(records)} records after the partial writes, not the first 32 rejections")
    await env.write(regs.ELOG_OVERFLOW, 0)
    await env.write_table(2, table)
    await env.submit(0, env.make_job(0, [[1, 2], [3]], next(tags)))
    await env.submit(1, env.make_job(2, [[4]], next(tags), dest=1))
    await env.finish()
    await check_idle_resources(env)
