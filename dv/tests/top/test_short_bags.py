"""Top-level tests of jobs of short bags against the reference model."""

import time

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

from nh_model import EarlyEnd, Fmt, OutFmt, Pool, Ram, Reason, Status, bag_of_position
from nhtb import perf, regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env, TbError
from nhtb.resources import check_idle_resources

# Control reads answer after this many cycles unless a test says otherwise
CTRL_LATENCY = 200
TABLE_ROWS = 64

# Fault jobs: a run of short bags, three bags of 40 and another run of short bags
SHORT_RUN = 24
LONG_BAGS = 3
LONG = 40
# Bags whose first position takes the fault: early, inside the first run, the first long bag and the first
# short bag after the long ones
POINTS = {"early": 0, "in the run": 12, "to long": SHORT_RUN, "back to short": SHORT_RUN + LONG_BAGS}


class RunCost:
    """Cycles and CPU seconds of one test, for the log."""

    def __init__(self, env, name):
        self.env = env
        self.name = name

    def report(self):
        self.env.dut._log.info(f"COST {self.name}: {self.env.cycle} cycles, {time.process_time():.1f} s of CPU "
                               f"in the test's process")


async def short_env(dut, seed, max_cycles, queues=1, latency=(CTRL_LATENCY, CTRL_LATENCY)):
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    env.ctrl_latency = latency
    for queue in range(queues):
        await env.setup_queue(queue)
    return env


def short_lengths(rng, count, empty=0.05):
    """Lengths of mostly one index, some of two or three, and now and then an empty bag."""
    lengths = []
    for _ in range(count):
        draw = rng.random()
        lengths.append(0 if draw < empty else 1 if draw < 0.8 else rng.choice([2, 3]))
    return lengths


def bags_of(rng, lengths, rows=TABLE_ROWS):
    return [[rng.randrange(rows) for _ in range(length)] for length in lengths]


def offsets_of(bags):
    offsets = [0]
    for bag in bags:
        offsets.append(offsets[-1] + len(bag))
    return offsets


def fault_bags(rng):
    lengths = short_lengths(rng, SHORT_RUN) + [LONG] * LONG_BAGS + short_lengths(rng, SHORT_RUN)
    for bag in POINTS.values():
        lengths[bag] = max(lengths[bag], 1)
    return bags_of(rng, lengths)


def check_in_read(env, job, first, count, what):
    """The record's INDEX must lie in the failed read or word; check_early_end does the rest."""
    index = job.record.index
    if not max(first, 0) <= index < first + count:
        env.fail(f"{what}: record INDEX {index} lies outside positions {first} to {first + count - 1} of the "
                 f"failed read or word")


# Measured shape

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_short_bags(dut):
    """FP32, D = 64, 2,000 bags of one index, all hits, 200-cycle control reads: at least 75% of 64 B a cycle."""
    env = await short_env(dut, seed=71, max_cycles=120_000)
    cost = RunCost(env, "test_perf_short_bags")
    ways = await env.qread(0, regs.CACHE_WAYS)
    if ways != regs.CACHE_WAYS_ALL:
        env.fail(f"queue 0 has CACHE_WAYS {ways:#x}, not {regs.CACHE_WAYS_ALL:#x}")

    # 512 rows of four sectors each, 2,048 sectors in a row, so four lines in every set
    rows = 512
    table = env.new_table(rows, 64, Fmt.FP32, stride=256, base=env.alloc(rows * 256, 64))
    await env.write_table(0, table)
    tags = tag_counter(0x7100)

    # Warm-up in bags of 32, every row once
    warm = [list(range(start, start + 32)) for start in range(0, rows, 32)]
    await env.submit(0, env.make_job(0, warm, next(tags)))
    await env.check()
    reads = len(env.hbm.log)
    if reads != rows * 4:
        env.fail(f"the warm-up read {reads} sectors, not the table's {rows * 4}")

    bags = [[env.rng.randrange(rows)] for _ in range(2000)]
    size = 64 * 4
    desc = env.make_job(0, bags, next(tags), out_base=env.alloc(len(bags) * size, 64), out_stride=size)
    env.doorbell_cycles.clear()
    start = perf.Snapshot(env)
    job = await env.submit(0, desc)
    await env.wait_jobs(max_cycles=100_000)
    end = perf.Snapshot(env)
    cycles = job.record_cycle - env.doorbell_cycles[0]

    data = size * len(bags)
    share = data / cycles / 64
    dut._log.info(perf.perf_line(
        "short_bags", share, 0.75,
        f"{data} output bytes in {cycles} cycles from the doorbell to the completion, all hits after a "
        f"warm-up, test_perf_short_bags"))
    perf.report(env, start, end)
    await env.finish()
    cost.report()
    if len(env.hbm.log) != reads:
        env.fail(f"the measured run was not all hits: {len(env.hbm.log) - reads} reads")
    if share < 0.75:
        env.fail(f"output {100 * share:.1f}% of 64 bytes a cycle is below the 75% target")


# Jobs of short bags

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_one_index_bags(dut):
    """Jobs of one-index bags in every pooling mode, both index widths and destinations, poison and skip."""
    env = await short_env(dut, seed=72, max_cycles=120_000, queues=2)
    cost = RunCost(env, "test_one_index_bags")
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    await env.write_table(1, env.new_table(TABLE_ROWS, 40, Fmt.INT8))
    tags = tag_counter(0x7200)
    rng = env.rng

    # Every mode on both tables, int32 and int64, to memory and to the stream
    for number, pool in enumerate(Pool):
        for table in (0, 1):
            bags = bags_of(rng, [1] * 48)
            weights = True if pool == Pool.WSUM else None
            await env.submit(number % 2, env.make_job(table, bags, next(tags), pool=pool, idx64=table,
                                                      dest=(number + table) % 2, out_fmt=rng.choice(list(OutFmt)),
                                                      weights=weights))
    await env.check()

    # Out-of-range single indices under poison and skip: a skipped one leaves its bag at +0
    for skip in (0, 1):
        bags = bags_of(rng, [1] * 32)
        for bag in rng.sample(range(32), 4):
            bags[bag] = [rng.choice([-1, TABLE_ROWS, 1 << 30])]
        await env.submit(skip, env.make_job(0, bags, next(tags), skip=skip, dest=skip, idx64=skip))
    await env.check()

    # The same kinds of jobs with control reads answered after 0 to 400 cycles, out of step with each other
    env.ctrl_latency = (0, 400)
    for number in range(4):
        bags = bags_of(rng, [1] * 64)
        await env.submit(number % 2, env.make_job(number % 2, bags, next(tags), pool=number, idx64=number // 2,
                                                  dest=number % 2, weights=True if number == Pool.WSUM else None))
    await env.finish()
    cost.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_and_long_bags(dut):
    """Bags of 1, 2, 3 and 40 indices in one job, empty bags among them, weighted sum, int32 and int64."""
    env = await short_env(dut, seed=73, max_cycles=150_000, queues=2)
    cost = RunCost(env, "test_short_and_long_bags")
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    await env.write_table(1, env.new_table(TABLE_ROWS, 24, Fmt.BF16))
    tags = tag_counter(0x7300)
    rng = env.rng

    # Runs of each length, and the lengths shuffled
    runs = [1] * 12 + [2] * 6 + [40] * 2 + [3] * 6 + [1] * 8 + [40] + [1] * 4
    mixed = list(runs)
    rng.shuffle(mixed)
    # Empty bags alone, in runs and next to the long bags
    empties = [0, 1, 0, 0, 2, 40, 0, 1, 0, 3, 0, 0, 0, 40, 0, 1, 1, 0]
    shapes = [runs, mixed, empties]
    for number, lengths in enumerate(shapes):
        for pool in (Pool.SUM, Pool.WSUM):
            for idx64 in (0, 1):
                queue = (number + idx64) % 2
                await env.submit(queue, env.make_job(idx64, bags_of(rng, lengths), next(tags), pool=pool,
                                                     idx64=idx64, dest=queue,
                                                     weights=True if pool == Pool.WSUM else None))
        await env.check()

    # Mean and max over the mixed shape with random control latency
    env.ctrl_latency = (0, 400)
    for number, pool in enumerate((Pool.MEAN, Pool.MAX)):
        await env.submit(number, env.make_job(number, bags_of(rng, mixed), next(tags), pool=pool, idx64=number,
                                              dest=1 - number))
    await env.finish()
    cost.report()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_short_bags_around_longest(dut):
    """A bag of 65,535 indices between runs of one-, two- and three-index bags, D = 4."""
    env = await short_env(dut, seed=74, max_cycles=700_000)
    cost = RunCost(env, "test_short_bags_around_longest")
    await env.write_table(0, env.new_table(16, 4, Fmt.FP32))
    rng = env.rng
    lengths = short_lengths(rng, 20) + [65_535] + short_lengths(rng, 20)
    await env.submit(0, env.make_job(0, bags_of(rng, lengths, 16), 0x7401, pool=Pool.MAX, dest=1))
    await env.finish(max_cycles=650_000)
    cost.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_delta_bags(dut):
    """Delta jobs of one-code bags with 8-, 16- and 32-bit codes, empty and two-code bags among them."""
    env = await short_env(dut, seed=75, max_cycles=120_000, queues=2)
    cost = RunCost(env, "test_short_delta_bags")
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    tags = tag_counter(0x7500)
    rng = env.rng
    for code_w in (0, 1, 2):
        for idx64 in (0, 1):
            bases, codes = one_code_bags(rng, 48, code_w)
            queue = (code_w + idx64) % 2
            pool = rng.choice(list(Pool))
            await env.submit(queue, env.make_job(0, codes, next(tags), pool=pool, idx64=idx64, dest=queue,
                                                 weights=True if pool == Pool.WSUM else None, bases=bases,
                                                 code_w=code_w))
        await env.check()
    env.ctrl_latency = (0, 400)
    for code_w in (0, 1, 2):
        bases, codes = one_code_bags(rng, 32, code_w, skip_rate=0.1)
        await env.submit(code_w % 2, env.make_job(0, codes, next(tags), skip=1, dest=code_w % 2, bases=bases,
                                                  code_w=code_w))
    await env.finish()
    cost.report()


def one_code_bags(rng, count, code_w, empty=0.1, skip_rate=0.0):
    """Bases and codes of mostly one-code bags onto rows of the table, some rows past LAST_ROW at skip_rate."""
    half = 1 << ((8 << code_w) - 1)
    bases, codes = [], []
    for _ in range(count):
        length = 0 if rng.random() < empty else rng.choice([1, 1, 1, 1, 2])
        row = TABLE_ROWS + rng.randrange(1000) if rng.random() < skip_rate else rng.randrange(TABLE_ROWS)
        first = rng.randrange(-half, half)
        bases.append((row - first) % (1 << 32) if length else rng.getrandbits(32))
        # A second code steps to another row of the table
        codes.append([first, rng.randrange(TABLE_ROWS) - row][:length])
    return bases, codes


# Control read faults

class StartsIn(Fault):
    """A fault for reads that start in a byte range, or with overlap set for reads that overlap it.

    The first read it takes is kept in taken.
    """

    taken = None
    overlap = False

    def matches(self, number, address, length):
        if self.overlap:
            hit = address < self.end and self.start < address + length
        else:
            hit = self.start <= address < self.end
        if hit and self.taken is None:
            self.taken = (address, length)
        return hit


def fault_at(base, element, position, overlap=False, **fault):
    """A fault on a read of an array at a position.

    Without overlap it takes the first read that starts in the position's
    beat. Where each bag has reads of its own, that is the first read made
    for the position's bag, since a read that starts earlier and holds the
    position was made for an earlier bag. Where reads carry many bags, none
    may start there, and with overlap the fault takes the first read that
    holds the position.
    """
    start = base + element * position
    beat = start - start % 32
    fault = StartsIn(start, start + element, **fault) if overlap else StartsIn(beat, beat + 32, **fault)
    fault.overlap = overlap
    return fault


CTRL_WATCHDOG = 1000
LATE = 2500


async def read_fault_case(env, queue, tags, point, idx64, array, **fault):
    """A fault on the read of one array at the first position of a point's bag, then a good job.

    Returns the job, whose record is checked against the early-end bounds
    with p the first position of the failed read in the bag it names.
    """
    rng = env.rng
    weighted = array == "weights"
    element = 8 if idx64 and not weighted else 4
    reason = Reason.CSR_TIMEOUT if fault.get("delay") else Reason.CSR_READ
    for overlap in (False, True):
        bags = fault_bags(rng)
        desc = env.make_job(0, bags, next(tags), pool=Pool.WSUM if weighted else Pool.SUM, idx64=idx64,
                            dest=queue, weights=True if weighted else None)
        base = getattr(desc, array)
        offsets = offsets_of(bags)
        position = offsets[POINTS[point]]
        failing = fault_at(base, element, position, overlap, **fault)
        env.ctrl_faults.append(failing)
        early = EarlyEnd(Status.REJECTED, reason, "bag")
        job = await env.submit(queue, desc, early=early)
        await env.submit(queue, env.make_job(0, bags_of(rng, short_lengths(rng, 8)), next(tags), dest=queue))
        await env.wait_jobs()
        if failing.taken is not None:
            break
        # The job ran whole, as the model gives it
        env.ctrl_faults.clear()
        env.dut._log.info(f"{point}: no read of the {array} started in the beat of position {position}, so the "
                          f"fault goes on the first read that holds it")
        await env.check()
    address, length = failing.taken
    first, count = (address - base) // element, length // element
    early.first_position = first
    what = f"{fault.get('response') or 'late response'} on the {array} at {point} (bag {POINTS[point]})"
    env.dut._log.info(f"{what}: failed read of positions {first} to {first + count - 1}, bag {POINTS[point]} at "
                      f"{position}; record {Reason(job.record.reason).name} INDEX {job.record.index}, "
                      f"{job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
    if job.record.status != Status.REJECTED:
        env.fail(f"{what}: the job completed with status {job.record.status}, not REJECTED")
    check_in_read(env, job, first, count, what)
    return job


class LaterBeat(StartsIn):
    """A fault from the second beat on, for the first read of two or more beats that lies in the beats of a range."""

    def matches(self, number, address, length):
        first = self.start - self.start % 32
        hit = length >= 64 and first <= address and address + length <= -(-self.end // 32) * 32
        if hit and self.taken is None:
            self.taken = (address, length)
        return hit


async def later_beat_case(env, queue, tags, response, attempts=3):
    """An index read of the first run of short bags answered OKAY on its first beat and with an error after it.

    A read made for one bag gives p its first position in the bag, and a
    stream read of short bags the first position of its failed beats in the
    bag that first takes one of them, so either is accepted. Where no read
    of two beats holds a position of the run, the job runs whole and is
    drawn again.
    """
    rng = env.rng
    for _ in range(attempts):
        bags = fault_bags(rng)
        desc = env.make_job(0, bags, next(tags), idx64=1, dest=queue)
        offsets = offsets_of(bags)
        failing = LaterBeat(desc.indices + 8 * offsets[1], desc.indices + 8 * offsets[SHORT_RUN], response=response,
                            from_beat=1, beat_gap=40)
        env.ctrl_faults.append(failing)
        early = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "bag")
        job = await env.submit(queue, desc, early=early)
        await env.submit(queue, env.make_job(0, bags_of(rng, short_lengths(rng, 8)), next(tags), dest=queue))
        await env.wait_jobs()
        if failing.taken is not None:
            break
        env.ctrl_faults.clear()
        env.dut._log.info("no index read of two beats held a position of the first run, so the job ran whole")
        await env.check()
    else:
        env.fail(f"no index read of two beats held a position of the first run in {attempts} jobs")
    address, length = failing.taken
    first, count = (address - desc.indices) // 8, length // 8
    index = job.record.index
    bag = bag_of_position(offsets, index)
    allowed = {max(first, offsets[bag]), max(first + 4, offsets[bag])} if bag is not None else set()
    what = f"{response} from the second beat of the read of positions {first} to {first + count - 1}"
    env.dut._log.info(f"{what}: record {Reason(job.record.reason).name} INDEX {index} (bag {bag}), "
                      f"{job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
    if job.record.status != Status.REJECTED:
        env.fail(f"{what}: the job completed with status {job.record.status}, not REJECTED")
    if index not in allowed or not first <= index < first + count:
        env.fail(f"{what}: record INDEX {index} is neither the read's first position in bag {bag} nor that of its "
                 f"failed beats")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_bags_read_errors(dut):
    """SLVERR and DECERR on an index or weight read early, in a run of short bags and at each switch of length, and
    from the second beat of a read."""
    env = await short_env(dut, seed=76, max_cycles=150_000, queues=2)
    cost = RunCost(env, "test_short_bags_read_errors")
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    tags = tag_counter(0x7600)
    for number, point in enumerate(POINTS):
        for response in ("slverr", "decerr"):
            idx64 = (number + (response == "decerr")) % 2
            await read_fault_case(env, number % 2, tags, point, idx64, "indices", response=response)
            await env.check()
    # Weight reads at the two switches
    for number, point in enumerate(("to long", "back to short")):
        await read_fault_case(env, number, tags, point, number, "weights", response=("slverr", "decerr")[number])
        await env.check()
    # A later beat of a read fails, after the first beat was answered
    for queue, response in enumerate(("slverr", "decerr")):
        await later_beat_case(env, queue, tags, response)
        await env.check()
    await env.finish()
    await check_idle_resources(env)
    cost.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_bags_read_timeout(dut):
    """An index or weight read answered after the control watchdog retired it, at each point of a job of short bags."""
    env = await short_env(dut, seed=77, max_cycles=150_000, queues=2)
    cost = RunCost(env, "test_short_bags_read_timeout")
    await env.write(regs.WDOG_CTRL, CTRL_WATCHDOG)
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    tags = tag_counter(0x7700)
    cases = [(point, "indices") for point in POINTS] + [("in the run", "weights")]
    for number, (point, array) in enumerate(cases):
        await read_fault_case(env, number % 2, tags, point, number % 2, array, delay=LATE)
        responder = env.ctrl_read.responder
        await wait_until(env, lambda: responder.waiting == 0 and env.ctrl_read.r_channel.idle(), 2 * LATE,
                         "the late response")
        await env.idle(100)
        env.expected_late = (number + 1, number + 1)
        await env.check()
    await env.finish()
    await check_idle_resources(env)
    cost.report()


# Buffer double errors

async def double_error_case(env, queue, tags, point, idx64, weighted, doubles):
    """Hold the index (and weight) reads of a point's first position, arm a double error in RAM 2 once all
    other reads have landed, and release them oldest first, so the first beat of the first held read takes
    the error."""
    rng = env.rng
    responder = env.ctrl_read.responder
    for overlap in (False, True):
        bags = fault_bags(rng)
        desc = env.make_job(0, bags, next(tags), pool=Pool.WSUM if weighted else Pool.SUM, idx64=idx64,
                            dest=queue, weights=True if weighted else None)
        position = offsets_of(bags)[POINTS[point]]
        arrays = {"indices": (desc.indices, 8 if idx64 else 4)}
        if weighted:
            arrays["weights"] = (desc.weights, 4)
        count = offsets_of(bags)[-1]
        for base, element in arrays.values():
            env.ctrl_faults.append(fault_at(base, element, position, overlap, hold=True, uses=1000))
        early = EarlyEnd(Status.REJECTED, Reason.CSR_ECC, "bag")
        held_before = len(env.ctrl_delayed)
        job = await env.submit(queue, desc, early=early)
        await wait_until(env, lambda: len(env.ctrl_delayed) > held_before or job.record is not None, 10_000,
                         f"the first held read at {point}")
        if len(env.ctrl_delayed) > held_before:
            break
        # The job ran whole, as the model gives it
        env.ctrl_faults.clear()
        env.dut._log.info(f"{point}: no read started in the beat of position {position}, so the reads that hold "
                          f"it are held")
        await env.check()
    await wait_until(env, lambda: responder.waiting == len(responder.held) and env.ctrl_read.r_channel.idle(),
                     5_000, "the reads before it answered")
    await ClockCycles(env.dut.clk, 20)

    bit = 2 * rng.randrange(14)
    armed_at = get_sim_time("ns")
    await env.write(regs.ECC_INJECT, Ram.CSRBUF | (1 << 8) | (bit << 16) | (1 << 31))
    env.ctrl_faults.clear()
    held = env.ctrl_delayed[held_before:]
    _, address, beats = held[0]
    held_reads = {(rid, start) for rid, start, _ in held}
    others = [read for read in env.ctrl_reads if read[0] >= armed_at and (read[1], read[2]) not in held_reads]
    responder.release()
    # A read issued while the error was armed lands a control latency later, after the released ones
    if others and env.ctrl_latency[0] < 100:
        env.fail(f"a control read at {others[0][2]:#x} came while the error was armed, so it may have taken it")
    array = next(name for name, (base, element) in arrays.items() if base - 32 < address < base + element * count)
    base, element = arrays[array]
    early.first_position = (address - base) // element
    what = f"double error in the {array} at {point} (bag {POINTS[point]})"
    env.dut._log.info(f"{what}: {len(held)} reads held, the first from position {early.first_position}, bag "
                      f"{POINTS[point]} at {position}")
    await env.submit(queue, env.make_job(0, bags_of(rng, short_lengths(rng, 8)), next(tags), dest=queue))
    await env.wait_jobs()
    offsets = offsets_of(bags)
    clean = job.record.bags_out - job.record.bags_poisoned
    env.dut._log.info(f"{what}: record {Reason(job.record.reason).name} INDEX {job.record.index}, "
                      f"{job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned; offsets from bag "
                      f"{clean}: {offsets[clean:job.record.bags_out + 1]}")
    check_in_read(env, job, early.first_position, 32 // element, what)
    env.expected_ecc[Ram.CSRBUF] = (0, doubles, doubles)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_bags_buffer_double_error(dut):
    """A double error in an index or weight beat early, in a run of short bags and at each switch of length."""
    env = await short_env(dut, seed=78, max_cycles=150_000, queues=2)
    cost = RunCost(env, "test_short_bags_buffer_double_error")
    # The held reads wait for the rest of the job, so the control limit is raised well past that
    await env.write(regs.WDOG_CTRL, 20_000)
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    tags = tag_counter(0x7800)
    cases = [(point, False) for point in POINTS] + [("in the run", True), ("to long", True)]
    # Every case runs, and the failures are listed at the end
    failures = []
    for number, (point, weighted) in enumerate(cases):
        try:
            await double_error_case(env, number % 2, tags, point, number % 2, weighted, number + 1)
            await env.check()
        except TbError as error:
            failures.append(f"{point}{' (weighted)' if weighted else ''}: {error}")
            env.failures.clear()
    await env.finish()
    await check_idle_resources(env)
    cost.report()
    if failures:
        env.fail(f"{len(failures)} of {len(cases)} cases failed: " + "; ".join(failures))


# Abort and queue reset

LONG_JOB = 1000

async def wait_packets(env, queue, count, limit=20_000):
    """Wait until count stream packets of the queue have arrived since the last check."""
    await wait_until(env, lambda: len(env.scoreboard.packets[queue]) >= count, limit,
                     f"{count} packets of queue {queue}", poll=4)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_short_bags_abort_and_reset(dut):
    """ABORT and RESET of a queue in the middle of a job of short bags: every ID and slot free afterwards."""
    env = await short_env(dut, seed=79, max_cycles=200_000, queues=2, latency=(100, 300))
    cost = RunCost(env, "test_short_bags_abort_and_reset")
    env.hbm.set_latency(50, 200)
    await env.write_table(0, env.new_table(TABLE_ROWS, 16, Fmt.FP32))
    tags = tag_counter(0x7900)
    rng = env.rng

    # Abort once 40 bags of a long job have come out, with a short job behind it. The long job has more bags
    # than the gather buffer has slots, so it cannot have issued all its rows by then.
    jobs = []
    for count in (LONG_JOB, 100):
        desc = env.make_job(0, bags_of(rng, short_lengths(rng, count)), next(tags), dest=1)
        jobs.append(await env.submit(0, desc, early=(Status.ABORTED, Reason.ABORTED)))
    other = await env.submit(1, env.make_job(0, bags_of(rng, short_lengths(rng, 200)), next(tags)))
    await wait_packets(env, 0, 40)
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
    await wait_until(env, lambda: jobs[0].record is not None, 20_000, "the aborted job's record")
    for _ in range(2_000):
        if await env.qread(0, regs.QSTATUS) & regs.QSTATUS_PAUSED:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 0 never read PAUSED after the abort")
    record = jobs[0].record
    dut._log.info(f"abort: first job {Status(record.status).name} with {record.bags_out} of {LONG_JOB} bags out, "
                  f"{record.bags_poisoned} poisoned")
    if record.status != Status.ABORTED or not 0 < record.bags_out < LONG_JOB:
        env.fail(f"the abort did not end the first job in its middle: status {record.status}, "
                 f"{record.bags_out} bags out")
    await env.consume_records()
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.submit(0, env.make_job(0, bags_of(rng, short_lengths(rng, 16)), next(tags), dest=1))
    await env.check()
    if other.record.status != Status.OK:
        env.fail("the other queue's job was disturbed by the abort")
    await check_idle_resources(env)

    # Reset queue 0 once 40 bags of a long job have come out, with two short jobs behind it and queue 1 running
    jobs = []
    for count in (LONG_JOB, 100, 100):
        desc = env.make_job(0, bags_of(rng, short_lengths(rng, count)), next(tags), dest=1, idx64=1)
        jobs.append(await env.submit(0, desc, early=(Status.ABORTED, Reason.ABORTED)))
    other = await env.submit(1, env.make_job(0, bags_of(rng, short_lengths(rng, 200)), next(tags)))
    await wait_packets(env, 0, 40)
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
    for _ in range(3_000):
        if not await env.qread(0, regs.QSTATUS) & regs.QSTATUS_RESETTING:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 0 still RESETTING after 24,000 cycles")
    for name, offset in (("RING_HEAD", regs.RING_HEAD), ("RING_TAIL", regs.RING_TAIL), ("CPL_HEAD", regs.CPL_HEAD),
                         ("CPL_TAIL", regs.CPL_TAIL)):
        value = await env.qread(0, offset)
        if value:
            env.fail(f"queue 0 {name} reads {value} after its reset")
    record = jobs[0].record
    if record is None or record.status != Status.ABORTED or not 0 < record.bags_out < LONG_JOB:
        env.fail(f"the reset did not end the first job in its middle: {record}")
    dut._log.info(f"reset: first job ABORTED with {record.bags_out} of {LONG_JOB} bags out, "
                  f"{sum(job.record is not None for job in jobs)} of 3 jobs with records")
    env.scoreboard.drop_waiting(0)
    env.queues[0].update(tail=0, consumed=0)
    await env.submit(0, env.make_job(0, bags_of(rng, short_lengths(rng, 16)), next(tags), dest=1))
    await env.finish()
    if other.record.status != Status.OK:
        env.fail("the other queue's job was disturbed by the reset")
    await check_idle_resources(env)
    cost.report()
