"""UPDATE jobs ended early: abort, queue reset, second-pass control read faults and resets of the whole block."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from nh_model import Fmt, Reason, Status
from nhtb import regs
from nhtb.common import tag_counter
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.resources import check_idle_resources
from nhtb.scoreboard import Scoreboard
from nhtb.update import Trainer
from nhtb.update_faults import (aborted, install, rejected, submit_early, wait_cycles, wait_paused,
                                wait_reset_done)

# Control reads are retired after this many cycles in the lost-read case
CTRL_WATCHDOG = 300
# Edges from the first cycle after a block reset by which the register slave must take a transfer
FIRST_ACCESS_EDGES = 2


async def start(dut, seed, queues=(0, 1), max_cycles=300_000):
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in queues:
        await env.setup_queue(queue)
    trainer = Trainer(env)
    install(env)
    return env, trainer


async def forward_table(env, number):
    table = env.new_table(64, 16, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(number, table)
    return table


def forward_job(env, number, tags):
    bags = [[env.rng.randrange(64) for _ in range(env.rng.randint(1, 5))] for _ in range(12)]
    return env.make_job(number, bags, next(tags), dest=1)


def one_each(env, entries, grad_rows):
    return [[env.rng.randrange(grad_rows)] for _ in range(entries)]


# Abort and queue reset at many points

# When the ABORT or RESET is written: cycles after the doorbell, or once the job's row reads or row write
# bursts have reached a count
ABORT_POINTS = [("cycles", 0), ("cycles", 40), ("cycles", 150), ("reads", 1), ("reads", 10), ("reads", 30),
                ("reads", 60), ("reads", 90), ("reads", 120), ("writes", 1), ("writes", 20), ("writes", 50)]
RESET_POINTS = [("cycles", 0), ("reads", 1), ("reads", 40), ("reads", 100), ("writes", 30)]


async def wait_point(env, update, point, doorbell, reads, regions):
    """Wait for the point; reads counts the reads of sectors in regions ([start, end) byte ranges) from entry
    reads of the memory model's log on."""
    kind, count = point
    if kind == "cycles":
        await wait_cycles(env, max(0, count - (env.cycle - doorbell)))
        return
    seen = 0
    for _ in range(20_000):
        if kind == "reads":
            for read in env.hbm.log[reads:]:
                seen += any(start <= read.address < end for start, end in regions)
            reads = len(env.hbm.log)
        done = seen if kind == "reads" else len(update.writes)
        if done >= count or update.record is not None:
            return
        await RisingEdge(env.dut.clk)
    env.fail(f"the UPDATE never reached {count} {kind}")


async def stop_case(env, trainer, tags, table, grad, point, reset):
    """An UPDATE of 64 entries with one contribution each on queue 0 and a forward job on queue 1 rung right
    after it; ABORT or RESET of queue 0 at the given point."""
    dut = env.dut
    rows = sorted(env.rng.sample(range(table.last_row + 1), 64))
    desc = trainer.make_update(1, rows, one_each(env, 64, grad[2]), grad, next(tags))
    reads = len(env.hbm.log)
    update = await submit_early(env, trainer, 0, desc, aborted())
    doorbell = env.doorbell_cycles[-1]
    other = await env.submit(1, forward_job(env, 2, tags))
    regions = [(table.base, table.base + (table.last_row + 1) * table.stride),
               (grad[0], grad[0] + grad[1] * grad[2])]
    await wait_point(env, update, point, doorbell, reads, regions)
    written = env.cycle
    if reset:
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
        await wait_reset_done(env, 0)
        env.scoreboard.drop_waiting(0)
        env.queues[0].update(tail=0, consumed=0)
    else:
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
        await wait_paused(env, 0)
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.check()
    record = update.record
    what = f"{'RESET' if reset else 'ABORT'} at {point[1]} {point[0]}, {written - doorbell} cycles after the doorbell"
    if record is None:
        dut._log.info(f"{what}: the UPDATE was not dispatched")
    else:
        dut._log.info(f"{what}: {Status(record.status).name}, "
                      f"{record.bags_out} entries out, {record.bags_poisoned} rows not written, "
                      f"{len(update.writes)} row write bursts")
    if other.record.status != Status.OK:
        env.fail("queue 1's forward job did not complete OK")
    await check_idle_resources(env)
    return update


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_update_abort_and_reset_points(dut):
    """ABORT and RESET at many points of an UPDATE of one contribution per entry, with queue 1's forward job
    behind it: the bounds of an early end of an update, exact counts and rows, the forward job correct, and
    every resource free afterwards."""
    env, trainer = await start(dut, 411)
    env.hbm.set_latency(100, 300)
    table = await trainer.table(1, 256, 12, stride=64)
    grad = (*trainer.gradients(32, 12), 32)
    await forward_table(env, 2)
    tags = tag_counter(0x5100)
    outcomes = []
    for point in ABORT_POINTS:
        update = await stop_case(env, trainer, tags, table, grad, point, False)
        outcomes.append(update.record.status if update.record else None)
    for point in RESET_POINTS:
        update = await stop_case(env, trainer, tags, table, grad, point, True)
        outcomes.append(update.record.status if update.record else None)
    dut._log.info(f"outcomes: {[Status(s).name if s is not None else 'none' for s in outcomes]}")
    if Status.ABORTED not in outcomes:
        env.fail("no case ended the UPDATE early")
    # The table is whole: what the UPDATEs wrote is what they should have
    await env.finish()
    trainer.check_tables()


# Second-pass control read faults

SECOND_PASS_CASES = [
    ("rows", "slverr", Reason.CSR_READ),
    ("offsets", "decerr", Reason.CSR_READ),
    ("contrib", "slverr", Reason.CSR_READ),
    ("contrib", "drop", Reason.CSR_TIMEOUT),
    ("rows", "drop", Reason.CSR_TIMEOUT),
]
ENTRIES = 300
POSITION = 200


async def second_pass_case(env, trainer, tags, table, grad, array, action, reason):
    """A fault on the read of position 200 of ROWS, the offsets or CONTRIB in the second pass of an UPDATE
    of 300 entries. ROWS and the offsets are read once in the first pass before that, so the fault comes
    second in the list behind one that lets the first read through."""
    dut = env.dut
    idx64 = int(array == "offsets")
    size = 8 if idx64 else 4
    rows = sorted(env.rng.sample(range(table.last_row + 1), ENTRIES))
    desc = trainer.make_update(1, rows, one_each(env, ENTRIES, grad[2]), grad, next(tags), idx64=idx64)
    address = getattr(desc, array) + size * POSITION
    if array != "contrib":
        env.ctrl_faults.append(Fault(address, address + size))
    env.ctrl_faults.append(Fault(address, address + size, response=None if action == "drop" else action,
                                 drop=action == "drop"))
    cause = {"rows": "rows", "offsets": "offsets", "contrib": "bag"}[array]
    early = rejected(reason, cause)
    mark = len(env.ctrl_reads)
    update = await submit_early(env, trainer, 0, desc, early)
    other = await env.submit(1, forward_job(env, 2, tags))
    await env.wait_jobs(max_cycles=60_000)
    if env.ctrl_faults.faults:
        env.fail(f"{array}: the fault on position {POSITION} was never met")
    reads = [read for read in env.ctrl_reads[mark:] if read[2] < address + size and address < read[2] + 32 * read[3]]
    passes = 1 if array == "contrib" else 2
    if len(reads) != passes:
        env.fail(f"{array} position {POSITION} was read {len(reads)} times, expected once in each of {passes} "
                 f"passes")
    early.first_position = (reads[-1][2] - getattr(desc, array)) // size
    await env.check()
    record = update.record
    dut._log.info(f"{array} {action}: read from position {early.first_position} failed, record "
                  f"{Status(record.status).name} {Reason(record.reason).name} INDEX {record.index}, "
                  f"{record.bags_out} entries out, {record.bags_poisoned} rows not written")
    if other.record.status != Status.OK:
        env.fail("queue 1's forward job did not complete OK")
    await check_idle_resources(env)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_update_second_pass_read_faults(dut):
    """SLVERR, DECERR and lost reads of ROWS, the offsets and CONTRIB in the second pass, each with queue 1's
    forward job behind it: REJECTED with the read's first position, entries within the bounds of the cause,
    rows exact and every resource free."""
    env, trainer = await start(dut, 412)
    await env.write(regs.WDOG_CTRL, CTRL_WATCHDOG)
    env.hbm.set_latency(20, 80)
    table = await trainer.table(1, 400, 4, stride=20)
    grad = (*trainer.gradients(16, 4), 16)
    await forward_table(env, 2)
    tags = tag_counter(0x5200)
    for array, action, reason in SECOND_PASS_CASES:
        await second_pass_case(env, trainer, tags, table, grad, array, action, reason)
    await env.finish()
    trainer.check_tables()


# Resets in mid-UPDATE and the first accesses after them

def present_first_accesses(dut, queue, tail, read=True):
    """Drive a read of ID and the queue's doorbell write on the register slave, bypassing its bus model."""
    if read:
        dut.s_axil_araddr.value = regs.ID
        dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = regs.queue_reg(queue, regs.RING_TAIL)
    dut.s_axil_wdata.value = tail
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1


async def take_first_accesses(env, released, read=True):
    """Edges from the first one after the accesses were presented until each of AR, AW and W was taken;
    drops each valid once taken."""
    dut = env.dut
    taken = {}
    names = ("ar", "aw", "w") if read else ("aw", "w")
    for edge in range(1, 50):
        await RisingEdge(dut.clk)
        for name in names:
            if name not in taken and int(getattr(dut, f"s_axil_{name}valid").value) and \
                    int(getattr(dut, f"s_axil_{name}ready").value):
                taken[name] = edge
                getattr(dut, f"s_axil_{name}valid").value = 0
        if len(taken) == len(names):
            break
    else:
        env.fail(f"the register accesses after {released} were not all taken within 50 cycles: {taken}")
    write = await env.axil.write_if.b_channel.recv()
    env.dut._log.info(f"after {released}: taken at edges {taken}")
    if read:
        response = await env.axil.read_if.r_channel.recv()
        if int(response.rresp) or int(response.rdata) != 0x4E48534C:
            env.fail(f"the ID read after {released} gave RRESP {int(response.rresp)} and "
                     f"{int(response.rdata):#x}")
    if int(write.bresp):
        env.fail(f"the doorbell write after {released} gave BRESP {int(write.bresp)}")
    return taken


async def mid_update(env, trainer, tags, table, grad, number, point):
    """An UPDATE of 64 entries on queue 0, once it has reached the point (see wait_point)."""
    rows = sorted(env.rng.sample(range(table.last_row + 1), 64))
    desc = trainer.make_update(number, rows, one_each(env, 64, grad[2]), grad, next(tags))
    reads = len(env.hbm.log)
    update = await submit_early(env, trainer, 0, desc, aborted())
    regions = [(table.base, table.base + (table.last_row + 1) * table.stride),
               (grad[0], grad[0] + grad[1] * grad[2])]
    await wait_point(env, update, point, env.doorbell_cycles[-1], reads, regions)
    if update.record is not None:
        env.fail(f"the UPDATE completed before {point[1]} {point[0]}")
    return update


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_update_block_reset(dut):
    """A reset of the whole block in mid-UPDATE, with a register read and a doorbell presented in the cycle
    the reset ends: both taken within two cycles, and an UPDATE rung by that doorbell runs from the rows as
    memory holds them."""
    env, trainer = await start(dut, 413, queues=(0,))
    env.hbm.set_latency(100, 200)
    table = await trainer.table(3, 128, 12, stride=64)
    grad = (*trainer.gradients(16, 12), 16)
    tags = tag_counter(0x5300)
    # Rows are being written
    await mid_update(env, trainer, tags, table, grad, 3, ("writes", 8))

    # The reset, released with the accesses already presented
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 16)
    dut.rst_n.value = 1
    env.reset_cycles.append(env.cycle)
    # Valid rises after the first edge with the reset released, as AXI allows
    await RisingEdge(dut.clk)
    present_first_accesses(dut, 0, 1)
    taken = await take_first_accesses(env, "the block reset")
    if max(taken.values()) > FIRST_ACCESS_EDGES:
        env.fail(f"an access was taken {max(taken.values())} edges after the reset ended, more than two cycles")
    await env.wait_cache_ready()
    if await env.qread(0, regs.RING_TAIL) != 1:
        env.fail("RING_TAIL does not hold the doorbell written in the first cycle")

    # The bench forgets the jobs, counts and tables of before; the doorbell's UPDATE is placed at entry 0
    env.scoreboard = Scoreboard(env)
    install(env)
    env.tables.clear()
    env.model.bad_tables.clear()
    env.model.forget_rows()
    env.logged_total.clear()
    env.dropped_total = 0
    env.expected_errors.clear()
    env.optional_errors.clear()
    trainer = Trainer(env)
    await env.setup_queue(0, enable=False)
    await env.write_table(3, table)
    trainer.trained[3] = table
    await env.count_lookups()
    rows = sorted(env.rng.sample(range(128), 40))
    await trainer.submit(0, trainer.make_update(3, rows, one_each(env, 40, 16), grad, next(tags)), ring=False)
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.finish()
    trainer.check_tables()
    await check_idle_resources(env)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_update_queue_reset_first_doorbell(dut):
    """A reset of queue 0 in mid-UPDATE, polled every cycle: in the cycle after a poll reads RESETTING clear, a
    read of ID and the doorbell of a new UPDATE are presented. The first UPDATE ends ABORTED within the
    bounds, the new one runs from the rows as memory holds them, and queue 1's forward job is untouched."""
    env, trainer = await start(dut, 414)
    env.hbm.set_latency(100, 200)
    table = await trainer.table(4, 128, 12, stride=64)
    grad = (*trainer.gradients(16, 12), 16)
    await forward_table(env, 2)
    tags = tag_counter(0x5400)
    # Entries are still opening
    first = await mid_update(env, trainer, tags, table, grad, 4, ("reads", 30))
    other = await env.submit(1, forward_job(env, 2, tags))
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)

    # Poll QSTATUS every cycle the slave takes a read
    responses = env.axil.read_if.r_channel
    dut.s_axil_araddr.value = regs.queue_reg(0, regs.QSTATUS)
    dut.s_axil_arvalid.value = 1
    polls = []
    for _ in range(40_000):
        await RisingEdge(dut.clk)
        if not responses.empty():
            polls.append(int(responses.recv_nowait().rdata))
            if not polls[-1] & regs.QSTATUS_RESETTING:
                break
    else:
        env.fail("queue 0 still RESETTING after 40,000 cycles")
    dut.s_axil_arvalid.value = 0
    # The doorbell goes out in the cycle after the poll that read RESETTING clear, so the new UPDATE's
    # expectation is taken now, from the rows the first one wrote before its end walk
    scoreboard_jobs = len(env.scoreboard.jobs[0])
    env.scoreboard.drop_waiting(0)
    env.queues[0].update(tail=0, consumed=0)
    rows = sorted(env.rng.sample(range(128), 40))
    await trainer.submit(0, trainer.make_update(4, rows, one_each(env, 40, 16), grad, next(tags)), ring=False)
    present_first_accesses(dut, 0, 1, read=False)
    await take_first_accesses(env, "the queue reset", read=False)
    await ClockCycles(dut.clk, 20)
    while not responses.empty():
        responses.recv_nowait()
    if scoreboard_jobs != 1:
        env.fail(f"queue 0 had {scoreboard_jobs} jobs at its reset, expected the one UPDATE")
    record = first.record
    if record is None:
        env.fail("the UPDATE under the queue reset wrote no completion record before the reset ended")
    dut._log.info(f"{sum(1 for p in polls if p & regs.QSTATUS_RESETTING)} polls read RESETTING; the UPDATE under "
                  f"the reset completed {Status(record.status).name} with {record.bags_out} entries out and "
                  f"{record.bags_poisoned} rows not written")
    await env.finish()
    trainer.check_tables()
    if other.record.status != Status.OK:
        env.fail("queue 1's forward job did not complete OK")
    await check_idle_resources(env)
