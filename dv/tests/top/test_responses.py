"""Top-level tests of late and failed responses on the control and output masters."""

import cocotb

from nh_model import CompletionRecord, EarlyEnd, ErrorRecord, Fmt, Pool, Reason, Status
from nhtb import regs
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.resources import check_idle_resources

WATCHDOG = 200
ROW_BYTES = 256
OUT_STRIDE = 320
# Transactions after a retirement that bring its slot round again, with
# margin: 16 control slots, 32 output write slots
SLOT_ROUND = 20
OUT_SLOT_ROUND = 36


# Helpers

def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


def random_bags(rng, count, rows, longest=8):
    return [[rng.randrange(rows) for _ in range(rng.randint(1, longest))] for _ in range(count)]


async def wait_until(env, condition, cycles, what):
    for _ in range(cycles // 32):
        if condition():
            return
        await env.idle(32)
    env.fail(f"{what} not seen within {cycles} cycles")


async def traffic_until(env, queue, tags, count, what):
    """Small stream jobs on one queue until what() has grown by count, then a check."""
    start = what()
    for _ in range(40):
        if what() - start >= count:
            break
        await env.submit(queue, env.make_job(0, random_bags(env.rng, 6, 32), next(tags), dest=1))
        await env.wait_jobs()
    else:
        env.fail(f"only {what() - start} transactions in 40 jobs, {count} needed")
    await env.check()


def output_responses(env):
    return sum(len(job.bresp_times) for jobs in env.scoreboard.jobs.values() for job in jobs)


def first_read(env, start, end, after):
    """(address, beats) of the first control read from number after on that overlaps [start, end)."""
    for _, _, address, beats in env.ctrl_reads[after:]:
        if address < end and start < address + 32 * beats:
            return address, beats
    env.fail(f"no control read overlapped [{start:#x}, {end:#x})")


def ring_entry(env, queue):
    state = env.queues[queue]
    return state["ring"] + 64 * (state["tail"] % (1 << state["log2"]))


def record_slot(env, queue, number):
    state = env.queues[queue]
    return state["cpl"] + 32 * (number % (1 << state["log2"]))


# Control reads

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_control_reads_outstanding(dut):
    """Every control read answered 400 cycles after its address, eight queues busy: results as the model."""
    env = await Env.create(dut, seed=61, max_cycles=200_000)
    for queue in range(8):
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(32, 16, Fmt.FP32))
    env.ctrl_latency = (400, 400)
    tags = tag_counter(0x600)
    for queue in range(8):
        for _ in range(3):
            await env.submit(queue, env.make_job(0, random_bags(env.rng, 24, 32, longest=24), next(tags),
                                                 dest=queue % 2))
    await env.finish(max_cycles=150_000)
    dut._log.info(f"{len(env.ctrl_reads)} control reads, at most {env.ctrl_read.most_waiting} waiting at once")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_control_late_response(dut):
    """Control reads answered after the watchdog retired them, DECERR on a descriptor and SLVERR on a weight."""
    env = await Env.create(dut, seed=62, max_cycles=250_000)
    await env.setup_queue(0)
    await env.setup_queue(1)
    await env.write(regs.WDOG_CTRL, WATCHDOG)
    await env.write_table(0, env.new_table(32, 8, Fmt.FP32))
    tags = tag_counter(0x700)
    reads = lambda: len(env.ctrl_reads)

    # Descriptor fetch held: rejected with opcode, tag and counts zero, and the ring moves on
    entry = ring_entry(env, 0)
    env.ctrl_faults.append(Fault(entry, entry + 64, hold=True))
    desc = env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1)
    result = env.expect_result(0, desc)
    result.completion = CompletionRecord(status=Status.REJECTED, reason=Reason.RING_TIMEOUT, queue=0)
    result.bags = []
    result.errors = [ErrorRecord(Reason.RING_TIMEOUT, 0, 0, 0, 0, 0)]
    await env.submit(0, desc, results=[result])
    await env.submit(0, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
    await env.check()
    if not env.ctrl_delayed:
        env.fail("the descriptor fetch to hold was never issued")

    # The held read's slot is given out again before its response comes
    await traffic_until(env, 1, tags, SLOT_ROUND, reads)
    if env.ctrl_read.responder.release() != 1:
        env.fail("the held descriptor fetch was not waiting")
    await env.idle(100)
    env.expected_late = (1, 1)
    await env.check()

    # First offsets read held: rejected in the first pass with nothing output
    desc = env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=0, out_stride=OUT_STRIDE)
    env.ctrl_faults.append(Fault(desc.offsets, desc.offsets + 4, hold=True))
    result = env.model.run(desc, 0, env.tables[0], offsets_failure=(Reason.CSR_TIMEOUT, 0))
    await env.submit(0, desc, results=[result])
    await env.submit(0, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
    await env.check()
    await traffic_until(env, 1, tags, SLOT_ROUND, reads)
    if env.ctrl_read.responder.release() != 1:
        env.fail("the held offsets read was not waiting")
    await env.idle(100)
    env.expected_late = (2, 2)
    await env.check()

    # An index read answered 3,000 cycles late ends its job early in the bag it was for
    bags = [[env.rng.randrange(32) for _ in range(10)] for _ in range(100)]
    desc = env.make_job(0, bags, next(tags), dest=1)
    env.ctrl_faults.append(Fault(desc.indices + 4 * 500, desc.indices + 4 * 501, delay=3_000))
    late = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "bag")
    job = await env.submit(0, desc, early=late)
    for _ in range(3):
        await env.submit(0, env.make_job(0, random_bags(env.rng, 30, 32), next(tags), dest=1))
    await env.wait_jobs()
    _, address, beats = env.ctrl_delayed[-1]
    late.first_position = (address - desc.indices) // 4
    dut._log.info(f"index read of {beats} beats from position {late.first_position} answered late; record "
                  f"INDEX {job.record.index}, {job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
    if job.record.status != Status.REJECTED:
        env.fail(f"job with a late index read completed with status {job.record.status}")
    await wait_until(env, lambda: env.ctrl_read.responder.waiting == 0, 5_000, "the late index response")
    await env.idle(100)
    env.expected_late = (3, 3)
    await env.check()

    # DECERR on a descriptor fetch gives RING_READ as SLVERR does
    entry = ring_entry(env, 0)
    env.ctrl_faults.append((entry, entry + 64, "decerr"))
    desc = env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1)
    result = env.expect_result(0, desc)
    result.completion = CompletionRecord(status=Status.REJECTED, reason=Reason.RING_READ, queue=0)
    result.bags = []
    result.errors = [ErrorRecord(Reason.RING_READ, 0, 0, 0, 0, 0)]
    await env.submit(0, desc, results=[result])
    await env.submit(0, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
    await env.check()

    # SLVERR on a weight read in the middle of a weighted sum ends the job early in its bag
    bags = [[env.rng.randrange(32) for _ in range(10)] for _ in range(60)]
    desc = env.make_job(0, bags, next(tags), dest=1, pool=Pool.WSUM, weights=True)
    start = desc.weights + 4 * 300
    env.ctrl_faults.append((start, start + 4, "slverr"))
    failed = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "bag")
    reads_before = len(env.ctrl_reads)
    await env.submit(0, desc, early=failed)
    await env.submit(0, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
    await env.wait_jobs()
    address, _ = first_read(env, start, start + 4, reads_before)
    failed.first_position = (address - desc.weights) // 4
    await env.finish()
    await check_idle_resources(env)


# Completion writes

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_completion_write_errors(dut):
    """SLVERR, DECERR and a retired write on completion records: CPL_WRITE each, and the ring moves on."""
    env = await Env.create(dut, seed=63, max_cycles=100_000)
    await env.setup_queue(2)
    await env.write(regs.WDOG_CTRL, WATCHDOG)
    await env.write_table(5, env.new_table(32, 8, Fmt.FP32))
    tags = tag_counter(0x800)

    # Records 1 and 3 picked by address, record 2 by its number on the port
    for number, fault in ((1, Fault(response="slverr")), (3, Fault(hold=True))):
        fault.start = record_slot(env, 2, number)
        fault.end = fault.start + 32
        env.ctrl_write.faults.append(fault)
    env.ctrl_write.faults.append(Fault(response="decerr", number=2))
    jobs = []
    for _ in range(6):
        jobs.append(await env.submit(2, env.make_job(5, random_bags(env.rng, 4, 32), next(tags), dest=1)))
    await env.wait_jobs()

    # Every record counts as written, the failed ones included, the held one once retired
    for _ in range(2 * WATCHDOG // 16):
        tail = await env.qread(2, regs.CPL_TAIL)
        if tail == 6:
            break
        await env.idle(16)
    else:
        env.fail(f"CPL_TAIL reads {tail} {2 * WATCHDOG} cycles after six records, three of them failed")
    if len(env.ctrl_write.faulted) != 3:
        env.fail(f"{len(env.ctrl_write.faulted)} completion writes met their fault, expected 3")
    # Each carries the tag and table of the job whose record failed
    env.expected_errors += [ErrorRecord(Reason.CPL_WRITE, 2, job.desc.tag, 0, job.desc.table, 0)
                            for job in jobs[1:4]]

    # The held response comes late, and the queue runs on
    if env.ctrl_write.responder.release() != 1:
        env.fail("the held completion write response was not waiting")
    await env.idle(100)
    env.expected_late = (1, 1)
    await env.submit(2, env.make_job(5, random_bags(env.rng, 4, 32), next(tags), dest=1))
    await env.finish()
    await check_idle_resources(env)


# Output writes

async def output_env(dut, seed):
    env = await Env.create(dut, seed=seed, max_cycles=150_000)
    await env.setup_queue(3)
    await env.write(regs.WDOG_OUT, WATCHDOG)
    await env.write_table(0, env.new_table(32, ROW_BYTES // 4, Fmt.FP32))
    return env


def failing_job(env, tags, bags, bag, fault, reason):
    """A memory job whose row of one bag meets the fault, and the model's result for it."""
    desc = env.make_job(0, bags, next(tags), out_stride=OUT_STRIDE)
    fault.start = desc.out_base + bag * OUT_STRIDE
    fault.end = fault.start + ROW_BYTES
    env.out_write.faults.append(fault)
    return desc, env.expect_result(3, desc, write_failures={bag: reason})


def log_record(env, job):
    record = job.record
    env.dut._log.info(f"{job.label}: record STATUS {record.status}, REASON {record.reason}, BAG {record.bag}, "
                      f"INDEX {record.index}, {record.bags_out} bags out, {record.bags_poisoned} poisoned")


async def run_one_failed_write(env, tags, desc, result):
    """Submit the failing job and one clean job behind it, check that one write met its fault, and finish."""
    job = await env.submit(3, desc, results=[result])
    await env.submit(3, env.make_job(0, random_bags(env.rng, 4, 32), next(tags), out_stride=OUT_STRIDE))
    await env.wait_jobs()
    if len(env.out_write.faulted) != 1:
        env.fail(f"{len(env.out_write.faulted)} output writes met their fault, expected 1")
    log_record(env, job)
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_write_slverr(dut):
    """SLVERR on bag 2 of 6: the job completes ERROR with OUT_WRITE and that bag as its first error."""
    env = await output_env(dut, 64)
    tags = tag_counter(0x900)
    desc, result = failing_job(env, tags, random_bags(env.rng, 6, 32), 2, Fault(response="slverr"),
                               Reason.OUT_WRITE)
    await run_one_failed_write(env, tags, desc, result)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_write_decerr(dut):
    """DECERR on bag 0 of a job whose bag 3 is poisoned: ERROR, and INDEX_OOR stays the first error."""
    env = await output_env(dut, 65)
    tags = tag_counter(0xA00)
    bags = random_bags(env.rng, 5, 32)
    bags[3].insert(1, 1000)
    desc, result = failing_job(env, tags, bags, 0, Fault(response="decerr"), Reason.OUT_WRITE)
    await run_one_failed_write(env, tags, desc, result)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_write_timeout(dut):
    """Write response of bag 1 held past the output watchdog: OUT_TIMEOUT, then one late response."""
    env = await output_env(dut, 66)
    tags = tag_counter(0xB00)
    desc, result = failing_job(env, tags, random_bags(env.rng, 4, 32), 1, Fault(hold=True), Reason.OUT_TIMEOUT)
    job = await env.submit(3, desc, results=[result])
    await wait_until(env, lambda: len(env.out_write.faulted) == 1, 20_000, "the output write to hold")
    env.scoreboard.retired_writes.add(env.out_write.faulted[0][0])
    await env.wait_jobs()
    log_record(env, job)

    # Its slot is given out again before the response comes, and every job is checked after
    start = output_responses(env)
    for _ in range(10):
        if output_responses(env) - start >= OUT_SLOT_ROUND:
            break
        await env.submit(3, env.make_job(0, random_bags(env.rng, 6, 32), next(tags), out_stride=OUT_STRIDE))
        await env.wait_jobs()
    else:
        env.fail(f"only {output_responses(env) - start} write responses in 10 jobs, {OUT_SLOT_ROUND} needed")
    if env.out_write.responder.release() != 1:
        env.fail("the held output write response was not waiting")
    await env.idle(100)
    env.expected_late = (1, 1)
    await env.finish()
    await check_idle_resources(env)
