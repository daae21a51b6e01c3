"""Top-level tests of control reads and output writes retired by their watchdog, presented or not."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from nh_model import CompletionRecord, EarlyEnd, ErrorRecord, Fmt, Reason, Status, bag_of_position
from nhtb import regs
from nhtb.common import tag_counter
from nhtb.ctrl import Fault
from nhtb.env import ADDR_W, PERIOD_PS, Env

CTRL_SLOT_BITS = 4
OUT_SLOT_BITS = 5
CTRL_SLOTS = 16
OUT_SLOTS = 32
TABLE = 0
ROWS = 64
DIM = 16
OUT_STRIDE = 128
POLL = 8
NS_PER_CYCLE = PERIOD_PS / 1000


def ns(cycle_count):
    return cycle_count * NS_PER_CYCLE


# What the bench saw

class Stall:
    """Holds one address channel's ready low and notes the address that was presented meanwhile."""

    def __init__(self, env, channel, prefix):
        self.env = env
        self.channel = channel
        self.prefix = prefix
        self.presented = None
        self.presented_from = None
        self.start = None
        self.end = None

    async def hold(self, cycles):
        dut = self.env.dut
        valid = getattr(dut, f"{self.prefix}valid")
        ident = getattr(dut, f"{self.prefix}id")
        address = getattr(dut, f"{self.prefix}addr")
        self.channel.pause = True
        self.start = get_sim_time("ns")
        while get_sim_time("ns") < self.start + ns(cycles):
            await self.env.idle(POLL)
            if self.presented is None and int(valid.value):
                self.presented = (int(ident.value), int(address.value))
                self.presented_from = get_sim_time("ns")
        self.channel.pause = False
        self.end = get_sim_time("ns")

    def presented_cycles(self):
        """Cycles the presented address waited, at least, before the stall ended."""
        if self.presented is None:
            return 0
        return int((self.end - self.presented_from) / NS_PER_CYCLE)


def generation_problems(issued, slot_bits, what):
    """Each slot's generation only moves forward: an ID with a generation already left behind was retired."""
    problems = []
    last = {}
    for time, ident, address, _ in issued:
        slot, generation = ident & ((1 << slot_bits) - 1), ident >> slot_bits
        before = last.get(slot)
        if before is not None and (generation - before) % 256 >= 128:
            problems.append(f"{what} at {address:#x} at cycle {time / NS_PER_CYCLE:.0f} on slot {slot} under "
                            f"generation {generation}, after generation {before} of that slot")
        last[slot] = generation
    return problems


async def watch_ctrl_read_ends(env, ends):
    """(time, address) of every control read whose last beat was taken, from the bench's ID check."""
    signal = env.dut.ctrl_ar_ended
    count = int(signal.value) >> ADDR_W
    while True:
        await signal.value_change
        value = int(signal.value)
        if value >> ADDR_W != count:
            count = value >> ADDR_W
            ends.append((get_sim_time("ns"), value & ((1 << ADDR_W) - 1)))


async def watch_aw(env, issued):
    """(time, id, address, beats) of every output write address taken."""
    dut = env.dut
    edge = RisingEdge(dut.clk)
    while True:
        await edge
        if int(dut.m_out_awvalid.value) and int(dut.m_out_awready.value):
            issued.append((get_sim_time("ns"), int(dut.m_out_awid.value), int(dut.m_out_awaddr.value),
                           int(dut.m_out_awlen.value) + 1))


# Control master

class CtrlJob:
    """A stream job and the byte ranges of its descriptor and arrays, which name the job of a control read."""

    def __init__(self, env, queue, desc, bags):
        state = env.queues[queue]
        entry = state["ring"] + 64 * (state["tail"] % (1 << state["log2"]))
        offsets = 4 * (desc.bags + 1)
        positions = 4 * sum(len(bag) for bag in bags)
        self.spans = [(entry, entry + 64), (desc.offsets, desc.offsets + offsets),
                      (desc.indices, desc.indices + max(positions, 4))]
        self.desc = desc
        self.bags = bags
        self.queue = queue
        self.job = None

    def owns(self, address, beats):
        return any(address < end and start < address + 32 * beats for start, end in self.spans)


async def submit_stream_job(env, queue, bags, tag, jobs):
    desc = env.make_job(TABLE, bags, tag, dest=1)
    job = CtrlJob(env, queue, desc, bags)
    job.job = await env.submit(queue, desc)
    jobs.append(job)
    return job


def settle_timeouts(env, jobs):
    """Take the outcome that memory timing chose for each job whose control read was retired.

    A retired descriptor fetch rejects the entry with RING_TIMEOUT. A retired offsets or index read ends the
    job with CSR_TIMEOUT, checked as an early end: offsets when no bag was output or the record's position
    names no bag that was, otherwise the bag the failed index read was for.
    """
    settled = []
    for owner in jobs:
        job = owner.job
        record = job.record
        if record is None or record.status != Status.REJECTED:
            continue
        if record.reason == Reason.RING_TIMEOUT:
            result = job.results[0]
            result.completion = CompletionRecord(status=Status.REJECTED, reason=Reason.RING_TIMEOUT,
                                                 queue=owner.queue)
            result.bags = []
            result.errors = [ErrorRecord(Reason.RING_TIMEOUT, owner.queue, 0, 0, 0, 0)]
            settled.append(f"{job.label} RING_TIMEOUT")
        elif record.reason == Reason.CSR_TIMEOUT:
            bag = bag_of_position(job.results[0].offsets, record.index)
            cause = "bag" if record.bags_out and bag is not None and bag < record.bags_out else "offsets"
            job.early = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, cause)
            settled.append(f"{job.label} CSR_TIMEOUT ({cause}) at position {record.index}, "
                           f"{record.bags_out} bags out")
    return settled


def ctrl_read_problems(env, jobs, stall, ends, reads_before):
    """Reads of a job taken after its record, and records written before a read of their job ended.

    Only the read presented on AR when it was retired may be taken after its job's record.
    """
    problems = []
    presented = stall.presented
    presented_taken = False
    for time, rid, address, beats in env.ctrl_reads[reads_before:]:
        if presented is not None and not presented_taken and (rid, address) == presented and time >= stall.end:
            presented_taken = True
            continue
        owners = [owner for owner in jobs if owner.owns(address, beats)]
        for owner in owners:
            job = owner.job
            cycle = time / NS_PER_CYCLE
            if job.record_time is not None and job.record_time <= time:
                problems.append(f"control read ID {rid:#05x} of {beats} beats at {address:#x} taken at cycle "
                                f"{cycle:.0f}, after the record of {job.label} at cycle "
                                f"{job.record_time / NS_PER_CYCLE:.0f}, and never presented before")
                continue
            end = next((t for t, a in ends if a == address and t >= time), None)
            if job.record_time is not None and (end is None or end > job.record_time):
                problems.append(f"record of {job.label} at cycle {job.record_time / NS_PER_CYCLE:.0f} before its "
                                f"control read at {address:#x} (taken at cycle {cycle:.0f}) ended")
    return problems


async def ctrl_env(dut, seed):
    """Three queues, a control watchdog of 120 to 199 cycles and control reads answered in 3 cycles."""
    env = await Env.create(dut, seed=seed, max_cycles=80_000)
    for queue in range(3):
        await env.setup_queue(queue)
    limit = env.rng.randint(120, 199)
    await env.write(regs.WDOG_CTRL, limit)
    await env.write_table(TABLE, env.new_table(ROWS, DIM, Fmt.FP32))
    env.ctrl_latency = (3, 3)
    return env, limit


def random_bags(env, count, shortest, longest):
    return [[env.rng.randrange(ROWS) for _ in range(env.rng.randint(shortest, longest))] for _ in range(count)]


def retirement_shown(env, reads, index, ends, limit):
    """Whether the generation of a read's slot had moved on by the slot's next read, so soon after the read's
    answer that no later transaction of the slot can have been retired in between: the read itself was retired.
    None when the slot is not used again."""
    _, rid, address, _ = reads[index]
    slot = rid & (CTRL_SLOTS - 1)
    end = next((t for t, a in ends if a == address and t >= reads[index][0]), None)
    for time, other, _, _ in reads[index + 1:]:
        if other & (CTRL_SLOTS - 1) == slot:
            if other == rid:
                return False
            if end is not None and time - end < ns(limit):
                return True
            return None
    return None


async def ctrl_stall_round(env, limit, delay, tags, ends):
    """Nine jobs of three queues with the control AR held low from delay cycles after their doorbells; returns the
    problems and the least and most LATE_RESPONSE counts the round allows."""
    dut = env.dut
    await env.write(regs.WDOG_CTRL, limit)
    stall_cycles = limit + env.rng.randint(100, 400)
    jobs = []
    reads_before = len(env.ctrl_reads)
    for _ in range(3):
        for queue in range(3):
            await submit_stream_job(env, queue, random_bags(env, 10, 1, 24), next(tags), jobs)
    await env.idle(delay)
    stall = Stall(env, env.ctrl_read.ar_channel, "m_ctrl_ar")
    await stall.hold(stall_cycles)
    await env.wait_jobs(max_cycles=40_000)
    await env.idle(200)

    settled = settle_timeouts(env, jobs)
    presented = stall.presented
    dut._log.info(f"LIMIT {limit}, AR held low {stall_cycles} cycles from cycle {stall.start / NS_PER_CYCLE:.0f}; "
                  f"presented {'nothing' if presented is None else f'ID {presented[0]:#05x} at {presented[1]:#x}'} "
                  f"for {stall.presented_cycles()} cycles; {'; '.join(settled) or 'no job failed'}")
    problems = ctrl_read_problems(env, jobs, stall, ends, reads_before)

    # A read taken after the stall whose own retirement the generation shows either was retired after it was
    # taken, and its answer is late, or was retired before it was ever presented. Its job cannot then have
    # used every answer.
    reads = env.ctrl_reads
    possible_late = 0
    for index in range(reads_before, len(reads)):
        time, rid, address, beats = reads[index]
        if time < stall.end or (presented is not None and (rid, address) == presented):
            continue
        shown = retirement_shown(env, reads, index, ends, limit)
        if shown is False:
            continue
        possible_late += 1
        for owner in jobs:
            record = owner.job.record
            if shown and owner.owns(address, beats) and record is not None and record.status != Status.REJECTED:
                problems.append(f"control read ID {rid:#05x} at {address:#x} taken at cycle "
                                f"{time / NS_PER_CYCLE:.0f} was retired, as its slot's next generation shows, but "
                                f"{owner.job.label} completed {Status(record.status).name}")
    retired = stall.presented_cycles() > limit + 8 + CTRL_SLOTS + POLL
    return problems, int(retired), int(presented is not None) + possible_late


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_control_ar_stall_retired_not_presented(dut):
    """Control AR held low for LIMIT + 100 to LIMIT + 400 cycles while jobs of three queues run, three rounds: no
    read is taken after its job's record but the one presented while AR was low, no slot's generation goes back,
    every record comes after every control read of its job ended, and LATE_RESPONSE counts only reads that can
    have been retired once presented."""
    env, _ = await ctrl_env(dut, 81)
    ends = []
    watcher = cocotb.start_soon(watch_ctrl_read_ends(env, ends))
    tags = tag_counter(0x8100)
    failures = []
    least = most = 0
    # The first round stalls the descriptor fetches and first offsets passes, the others the jobs' bags
    for round_number, delay in enumerate((env.rng.randint(10, 40), env.rng.randint(40, 100),
                                          env.rng.randint(100, 300))):
        limit = env.rng.randint(120, 199)
        problems, low, high = await ctrl_stall_round(env, limit, delay, tags, ends)
        least, most = least + low, most + high
        env.expected_late = (least, most)
        try:
            await env.check()
        except AssertionError as error:
            env.failures.clear()
            problems.append(str(error))
        for problem in problems[:10]:
            dut._log.error(f"round {round_number}: {problem}")
        failures += [f"round {round_number} (LIMIT {limit}): {problem}" for problem in problems]
    failures += generation_problems(env.ctrl_reads, CTRL_SLOT_BITS, "control read")
    watcher.cancel()
    await env.finish()
    if failures:
        env.fail(f"{len(failures)} problems, first: {failures[0]}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_control_late_reads_beside_prompt(dut):
    """Three index reads answered LIMIT + 50 to LIMIT + 150 cycles after their AR while every other control read
    is answered in 3 cycles: only the three jobs of those reads fail, each with CSR_TIMEOUT at its read, and the
    three late answers count as LATE_RESPONSE."""
    env, limit = await ctrl_env(dut, 82)
    tags = tag_counter(0x8200)
    jobs = []
    late = {}
    for round_number in range(2):
        for queue in range(3):
            owner = await submit_stream_job(env, queue, random_bags(env, 16, 10, 20), next(tags), jobs)
            if round_number == 0:
                desc = owner.desc
                bag = 4 + 3 * queue
                position = sum(len(b) for b in owner.bags[:bag])
                start = desc.indices + 4 * position
                delay = limit + env.rng.randint(50, 150)
                env.ctrl_faults.append(Fault(start, start + 4, delay=delay))
                failed = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "bag")
                owner.job.early = failed
                late[start] = (owner, failed, delay)
    await env.wait_jobs(max_cycles=40_000)
    await env.idle(200)

    delayed = {address: (rid, beats) for rid, address, beats in env.ctrl_delayed}
    problems = []
    for start, (owner, failed, delay) in late.items():
        match = [address for address, (_, beats) in delayed.items() if address <= start < address + 32 * beats]
        if not match:
            problems.append(f"no control read of {owner.job.label} met its fault at {start:#x}")
            continue
        failed.first_position = (match[0] - owner.desc.indices) // 4
        record = owner.job.record
        dut._log.info(f"{owner.job.label}: read from position {failed.first_position} answered {delay} cycles "
                      f"after its AR; record {Status(record.status).name} {Reason(record.reason).name} INDEX "
                      f"{record.index}, {record.bags_out} bags out")
        if (record.status, record.reason) != (Status.REJECTED, Reason.CSR_TIMEOUT):
            problems.append(f"{owner.job.label}: completed {Status(record.status).name} "
                            f"{Reason(record.reason).name} with an index read answered {delay} cycles late")
    for owner in jobs:
        record = owner.job.record
        if owner.job.early is None and record is not None and record.status != Status.OK:
            problems.append(f"{owner.job.label}: completed {Status(record.status).name} {Reason(record.reason).name} "
                            f"INDEX {record.index}, though every read of it was answered in 3 cycles")
    env.expected_late = (len(late), len(late))
    for problem in problems:
        dut._log.error(problem)
    try:
        await env.finish()
    finally:
        if problems:
            env.fail(f"{len(problems)} problems, first: {problems[0]}")


# Output master

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_aw_stall_retired_not_presented(dut):
    """Output AW held low for LIMIT + 2,000 cycles from before a job of 8 bags: a write retired before it was
    presented is never presented, its row is never written, and only the presented write answers late."""
    env = await Env.create(dut, seed=83, max_cycles=80_000)
    await env.setup_queue(3)
    limit = env.rng.randint(120, 199)
    await env.write(regs.WDOG_OUT, limit)
    table = env.new_table(ROWS, DIM, Fmt.FP32)
    await env.write_table(TABLE, table)
    tags = tag_counter(0x8300)
    issued = []
    watcher = cocotb.start_soon(watch_aw(env, issued))

    bags = random_bags(env, 8, 1, 6)
    desc = env.make_job(TABLE, bags, next(tags), out_stride=OUT_STRIDE,
                        out_base=env.alloc(len(bags) * OUT_STRIDE, 64))
    marker = env.mem.read(desc.out_base, OUT_STRIDE)
    job = await env.submit(3, desc)
    stall = Stall(env, env.out_write.aw_channel, "m_out_aw")
    await stall.hold(limit + 2000)
    # The presented write's response comes after its retirement, so the scoreboard must take it as late
    # before it arrives
    retired = stall.presented_cycles() > limit + 8 + OUT_SLOTS + POLL
    if retired:
        env.scoreboard.retired_writes.add(stall.presented[1])
    await env.wait_jobs(max_cycles=20_000)
    behind = await env.submit(3, env.make_job(TABLE, random_bags(env, 4, 1, 6), next(tags), out_stride=OUT_STRIDE))
    await env.wait_jobs(max_cycles=20_000)
    await env.idle(200)
    watcher.cancel()

    records = await env.drain_error_log()
    failed = sorted(record.bag for record, _ in records
                    if record.reason == Reason.OUT_TIMEOUT and record.tag == desc.tag)
    row_bytes = 4 * DIM

    def bag_of(address, beats=1):
        """The bag whose row the burst writes."""
        for bag in range(len(bags)):
            start = desc.out_base + bag * OUT_STRIDE
            if address < start + row_bytes and start < address + 64 * beats:
                return bag
        return None

    presented = stall.presented
    presented_bag = bag_of(presented[1]) if presented is not None else None
    # With 8 bags and LIMIT + 2,000 cycles every write that took a slot has aged out long before AW accepts again,
    # so only the presented write may appear after the stall.
    problems = []
    for time, ident, address, beats in issued:
        bag = bag_of(address, beats)
        if bag in failed and bag != presented_bag:
            problems.append(f"write of bag {bag} (ID {ident:#06x}) taken at cycle {time / NS_PER_CYCLE:.0f}, "
                            f"though its OUT_TIMEOUT record says it was retired and it was not presented when "
                            f"AWREADY was low")
    for bag in failed:
        if bag != presented_bag and env.mem.read(desc.out_base + bag * OUT_STRIDE, row_bytes) != marker[:row_bytes]:
            problems.append(f"memory holds the row of bag {bag}, whose write was retired before it was presented")
    if retired and presented_bag is not None and presented_bag not in failed:
        problems.append(f"the write of bag {presented_bag} waited {stall.presented_cycles()} cycles on AW, past "
                        f"its retirement, but no OUT_TIMEOUT record names it")
    problems += generation_problems(issued, OUT_SLOT_BITS, "output write")
    dut._log.info(f"LIMIT {limit}: AW held low {limit + 2000} cycles; presented "
                  f"{'nothing' if presented is None else f'bag {presented_bag}'} for {stall.presented_cycles()} "
                  f"cycles; OUT_TIMEOUT for bags {failed}; record {Status(job.record.status).name} BAG "
                  f"{job.record.bag}; {len(issued)} AW taken, the first at cycle "
                  f"{issued[0][0] / NS_PER_CYCLE if issued else 0:.0f}, stall ended at cycle "
                  f"{stall.end / NS_PER_CYCLE:.0f}")

    # The job is checked against a run with those writes failed and their rows left out. The presented write
    # may land after the record, so its row is compared here.
    result = env.model.run(desc, 3, env.tables[TABLE], write_failures={bag: Reason.OUT_TIMEOUT for bag in failed})
    if presented_bag in failed:
        start = desc.out_base + presented_bag * OUT_STRIDE
        job.writes = [write for write in job.writes if not start <= write[1] < start + row_bytes]
        if env.mem.read(start, row_bytes) != result.bags[presented_bag].data:
            problems.append(f"the presented write of bag {presented_bag} did not write the bag's row")
    result.bags = [bag for bag in result.bags if bag.bag not in failed]
    job.results = [result]
    env.expected_late = (int(retired and presented_bag in failed), int(presented_bag in failed))
    for problem in problems:
        dut._log.error(problem)
    try:
        await env.finish(records=records)
    finally:
        if problems:
            env.fail(f"{len(problems)} problems, first: {problems[0]}")
    if behind.record.status != Status.OK:
        env.fail(f"the job behind completed {Status(behind.record.status).name}")
