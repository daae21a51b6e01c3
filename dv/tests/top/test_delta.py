"""Top-level tests of delta-encoded index jobs against the reference model."""

import cocotb
from cocotb.triggers import ClockCycles

from nh_model import VERSION, EarlyEnd, Fmt, Pool, Ram, Reason, Status, TableDesc
from nhtb import perf, regs
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.resources import check_idle_resources

CODE_BITS = {0: 8, 1: 16, 2: 32}
ROW_NUMBERS = 1 << 32


# Helpers

def tag_counter(start=0xD00):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


async def setup_queues(env, queues, log2_entries=6):
    for queue in queues:
        await env.setup_queue(queue, log2_entries)


def sparse_table(env, rows, dim, fmt, stride, base, last_row):
    """A table of LAST_ROW + 1 rows of which only the listed ones are written, with random data."""
    table = TableDesc(base=base, last_row=last_row, stride=stride, dim=dim, fmt=fmt)
    for row in rows:
        env.mem.write(table.row_address(row), env.random_row(fmt, dim))
    return table


def encode_rows(rows, code_w, first_code=0):
    """Base and codes that decode to the given row numbers; every step must fit a code of that width."""
    bits = CODE_BITS[code_w]
    codes = []
    previous = (rows[0] - first_code) % ROW_NUMBERS if rows else 0
    base = previous
    for row in rows:
        step = (row - previous) % ROW_NUMBERS
        code = step - ROW_NUMBERS if step >= ROW_NUMBERS // 2 else step
        if not -(1 << (bits - 1)) <= code < 1 << (bits - 1):
            raise ValueError(f"row step {code} does not fit a {bits}-bit code")
        codes.append(code)
        previous = row
    return base, codes


def walk_bag(rng, length, rows, code_w):
    """Base and codes of a random walk that stays within rows 0 to rows - 1."""
    reach = min(rows - 1, (1 << (CODE_BITS[code_w] - 1)) - 1)
    row = rng.randrange(rows)
    path = []
    for _ in range(length):
        row = min(max(row + rng.randint(-reach, reach), 0), rows - 1)
        path.append(row)
    return encode_rows(path, code_w, rng.randint(-reach, reach)) if path else (rng.getrandbits(32), [])


def delta_job(env, table_number, bags, tag, code_w, **fields):
    """A delta job from (base, codes) pairs."""
    return env.make_job(table_number, [codes for _, codes in bags], tag, bases=[base for base, _ in bags],
                        code_w=code_w, **fields)


# Full 32-bit row numbers

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_delta_full_table(dut):
    """Rows 0x7FFF_FFFF, 0x8000_0000 and 0xFFFF_FFFF of a 2^32-row table, SKIP on and off, and a wrap."""
    env = await Env.create(dut, seed=301, max_cycles=200_000)
    await setup_queues(env, range(2))
    tags = tag_counter()

    # Rows of 16 bytes at a stride of 64 reach 2^38 bytes past the base, within 2^48
    base = 0x8000_0000_0000
    used = [0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0xFFFF_FFFC, 0, 1, 0x80, 0x7FFF_FFFE]
    await env.write_table(0, sparse_table(env, used, 4, Fmt.FP32, 64, base, 0xFFFF_FFFF))
    # The same rows with LAST_ROW 0x7FFF_FFFF, where the upper half is out of range
    await env.write_table(1, sparse_table(env, [], 4, Fmt.FP32, 64, base, 0x7FFF_FFFF))

    wide = [
        encode_rows([0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF], 2),
        (0, [-1, 1, 0x7FFF_FFFF]),
        (0x8000_0000, [-1, 0, 1, 0x7FFF_FFFF]),
        (0xFFFF_FFFF, [-0x8000_0000, 1]),
    ]
    # The example of the specification: 8-bit codes that wrap past 2^32
    wrap = [(0xFFFF_FFFE, [1, -3, 5, 0x7F]), (0xFFFF_FFFF, [1, 1, -2, -1])]
    for table_number in (0, 1):
        for skip in (0, 1):
            for idx64 in (0, 1):
                await env.submit(0, delta_job(env, table_number, wide, next(tags), 2, skip=skip, idx64=idx64,
                                              dest=skip))
                await env.submit(1, delta_job(env, table_number, wrap, next(tags), 0, skip=skip, idx64=idx64,
                                              pool=Pool.MEAN, dest=1 - skip))
    await env.finish()


def stray_bag(rng, length, rows, code_w):
    """Random codes from a row near the bottom, one of which steps below row 0 (a wrap to the top)."""
    reach = min(rows - 1, (1 << (CODE_BITS[code_w] - 1)) - 1)
    row = rng.randrange(min(rows, reach))
    base = row
    place = rng.randrange(length) if length else -1
    codes = []
    for position in range(length):
        if position == place:
            code = -(row + 1) - rng.randrange(max(1, reach - row)) if row < reach else -reach
        else:
            code = rng.randint(-reach, reach)
        codes.append(code)
        row = (row + code) % ROW_NUMBERS
    return base, codes


def random_delta_bags(rng, count, rows, code_w, longest=8, empty=0.1, stray=0.0):
    bags = []
    for _ in range(count):
        length = 0 if rng.random() < empty else rng.randint(1, longest)
        bags.append(stray_bag(rng, length, rows, code_w) if rng.random() < stray else
                    walk_bag(rng, length, rows, code_w))
    return bags


# Code widths, index widths, pooling modes

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_code_widths(dut):
    """Every code width with int32 and int64 offsets, negative codes, empty bags, each pooling mode, SKIP."""
    env = await Env.create(dut, seed=302, max_cycles=400_000)
    await setup_queues(env, range(4))
    await env.write_table(0, env.new_table(300, 16, Fmt.FP32, stride=68))
    await env.write_table(1, env.new_table(100, 128, Fmt.INT8))
    await env.write_table(2, env.new_table(40, 12, Fmt.BF16))
    tags = tag_counter()
    rng = env.rng
    for code_w in (0, 1, 2):
        for idx64 in (0, 1):
            for pool in (Pool.SUM, Pool.WSUM, Pool.MEAN, Pool.MAX):
                for table_number, rows in ((0, 300), (1, 100), (2, 40)):
                    queue = rng.randrange(4)
                    bags = random_delta_bags(rng, 6, rows, code_w, longest=6, empty=0.2, stray=0.15)
                    weights = True if pool == Pool.WSUM else None
                    await env.submit(queue, delta_job(env, table_number, bags, next(tags), code_w, idx64=idx64,
                                                      pool=pool, weights=weights, skip=rng.randrange(2),
                                                      dest=rng.randrange(2), out_fmt=rng.randrange(3)))
                # Error records of a check stay below the 32 the log holds
                await env.check()
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_out_of_range(dut):
    """Decoded rows past LAST_ROW poison or are skipped; records carry the row number, zero-extended."""
    env = await Env.create(dut, seed=303, max_cycles=200_000)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(100, 8, Fmt.FP32))
    tags = tag_counter()
    # The example of the specification on a table of 100 rows, then walks past either end
    example = [(0xFFFF_FFFE, [1, -3, 5, 0x7F])]
    below = [(3, [-1, -4, 10, 1]), (99, [1, -1, -99, -1])]
    above = [(0, [0x7FFF_FFFF, -0x7FFF_FFFF, 2]), (98, [1, 1, -2])]
    for code_w, bags in ((0, example), (1, below), (2, above), (2, below + above)):
        for skip in (0, 1):
            for idx64 in (0, 1):
                await env.submit(skip, delta_job(env, 0, bags, next(tags), code_w, skip=skip, idx64=idx64,
                                                 pool=Pool.MEAN, dest=idx64))
        await env.check()
    await env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_mean_long_bag(dut):
    """One bag of 65,535 8-bit codes under mean pooling, then a short one."""
    env = await Env.create(dut, seed=304, max_cycles=700_000)
    await setup_queues(env, range(1))
    await env.write_table(0, env.new_table(16, 4, Fmt.FP32))
    long_bag = walk_bag(env.rng, 65535, 16, 0)
    await env.submit(0, delta_job(env, 0, [long_bag, (3, [0])], 0x6554, 0, pool=Pool.MEAN, dest=1))
    await env.finish(max_cycles=650_000)


# Delta and absolute jobs together

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_mixed_with_absolute(dut):
    """Delta and absolute jobs back to back in one queue and across queues, on shared tables."""
    env = await Env.create(dut, seed=305, max_cycles=300_000)
    await setup_queues(env, range(4))
    await env.write_table(0, env.new_table(200, 32, Fmt.FP32))
    await env.write_table(1, env.new_table(200, 64, Fmt.INT4))
    tags = tag_counter()
    rng = env.rng
    for round_number in range(3):
        for queue in range(4):
            for _ in range(4):
                table_number = rng.randrange(2)
                pool = rng.choice(list(Pool))
                fields = dict(pool=pool, weights=True if pool == Pool.WSUM else None, idx64=rng.randrange(2),
                              dest=rng.randrange(2), skip=rng.randrange(2))
                if rng.random() < 0.5:
                    code_w = rng.randrange(3)
                    desc = delta_job(env, table_number, random_delta_bags(rng, 8, 200, code_w, longest=10,
                                                                          stray=0.05), next(tags), code_w, **fields)
                else:
                    bags = [[rng.randrange(200) for _ in range(rng.randint(0, 10))] for _ in range(8)]
                    desc = env.make_job(table_number, bags, next(tags), **fields)
                await env.submit(queue, desc, ring=False)
        await env.ring_doorbells()
        await env.check()
    await env.finish()


# Base read faults

def first_read(env, start, end, after):
    """(address, beats) of the first control read from number after on that overlaps [start, end)."""
    for _, _, address, beats in env.ctrl_reads[after:]:
        if address < end and start < address + 32 * beats:
            return address, beats
    env.fail(f"no control read overlapped [{start:#x}, {end:#x})")


def many_bags(env, count=40, length=4, rows=64, code_w=0):
    return [walk_bag(env.rng, length, rows, code_w) for _ in range(count)]


async def wait_control_quiet(env, quiet=300, limit=40_000):
    """Wait until no control read has been issued for quiet cycles and only held reads are unanswered."""
    start = env.cycle
    while env.cycle - start < limit:
        issued = len(env.ctrl_reads)
        await env.idle(quiet)
        if len(env.ctrl_reads) == issued and env.ctrl_read.responder.waiting == len(env.ctrl_read.responder.held) \
                and env.ctrl_read.r_channel.idle():
            return
    env.fail(f"control reads still under way {limit} cycles on")


async def inject_into_held_base_read(env, delayed, failed_base, inject):
    """Arm ECC_INJECT with inject once the held read of base failed_base has been issued and every other
    control read has landed, then release the read, so that its first beat takes the error. delayed is the
    count of held reads before the job was submitted. Returns the read's address and beats."""
    for _ in range(2000):
        if len(env.ctrl_delayed) > delayed:
            break
        await env.idle(16)
    else:
        env.fail(f"the read of base {failed_base} was never issued")
    await wait_control_quiet(env)
    issued = len(env.ctrl_reads)
    await env.write(regs.ECC_INJECT, inject)
    _, address, beats = env.ctrl_delayed[-1]
    if len(env.ctrl_reads) != issued:
        env.fail("a control read came while the error was armed, so it may have taken it")
    if env.ctrl_read.responder.release() != 1:
        env.fail("the held base read was not waiting")
    return address, beats


# The first base read of a job covers at most 16 beats (128 bases), so base 300 of a job of 400 bags is read
# in mid-job, once bags of earlier reads have opened. Base 8 is in the job's first base read.
MID_JOB_BASE = 300
MID_JOB_BAGS = 400


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_base_read_errors(dut):
    """SLVERR, DECERR and a late response on a base read, in the first base read and in mid-job: k <= p."""
    env = await Env.create(dut, seed=306, max_cycles=600_000)
    await setup_queues(env, range(2))
    watchdog = 300
    await env.write(regs.WDOG_CTRL, watchdog)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter()
    late = 0
    cases = [(action, base) for action in ("slverr", "decerr", "late") for base in (8, MID_JOB_BASE)]
    for number, (action, failed_base) in enumerate(cases):
        queue = number % 2
        code_w = number % 3
        bags = many_bags(env, count=MID_JOB_BAGS, length=2, code_w=code_w)
        desc = delta_job(env, 0, bags, next(tags), code_w, dest=number % 2, skip=1, idx64=number // 3 % 2)
        start = desc.bases + 4 * failed_base
        if action == "late":
            env.ctrl_faults.append(Fault(start, start + 4, delay=3 * watchdog))
            early = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "base")
        else:
            env.ctrl_faults.append((start, start + 4, action))
            early = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "base")
        reads_before = len(env.ctrl_reads)
        job = await env.submit(queue, desc, early=early)
        job.cover_points = {f"cp_delta_base_{'timeout' if action == 'late' else action}"}
        await env.submit(queue, delta_job(env, 0, many_bags(env, 3), next(tags), 0, dest=1))
        await env.wait_jobs()
        address, beats = first_read(env, start, start + 4, reads_before)
        early.first_position = (address - desc.bases) // 4
        dut._log.info(f"{action} on the read of base {failed_base}, {beats} beats from position "
                      f"{early.first_position}: record INDEX {job.record.index}, {job.record.bags_out} bags out, "
                      f"{job.record.bags_poisoned} poisoned")
        if job.record.status != Status.REJECTED:
            env.fail(f"job with a failed base read completed with status {job.record.status}")
        if failed_base == MID_JOB_BASE and early.first_position <= 0:
            env.fail(f"base {failed_base} was read from position {early.first_position}, not in mid-job")
        if action == "late":
            late += 1
            await env.idle(4 * watchdog)
            env.expected_late = (late, late)
        await env.check()
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_base_error_in_later_beat(dut):
    """A base read whose first beats are OKAY and a later beat SLVERR or DECERR: INDEX the read's first base, k <= p."""
    env = await Env.create(dut, seed=312, max_cycles=600_000)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter()
    cases = [("slverr", 0, 1, 40), ("decerr", 0, 2, 0), ("slverr", MID_JOB_BASE, 3, 40), ("decerr", 8, 1, 200)]
    for number, (action, failed_base, from_beat, gap) in enumerate(cases):
        queue = number % 2
        code_w = number % 3
        bags = many_bags(env, count=MID_JOB_BAGS, length=2, code_w=code_w)
        desc = delta_job(env, 0, bags, next(tags), code_w, dest=number % 2, idx64=number % 2)
        start = desc.bases + 4 * failed_base
        env.ctrl_faults.append(Fault(start, start + 4, response=action, from_beat=from_beat, beat_gap=gap))
        early = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "base")
        reads_before = len(env.ctrl_reads)
        job = await env.submit(queue, desc, early=early)
        await env.submit(queue, delta_job(env, 0, many_bags(env, 3), next(tags), 0, dest=1))
        await env.wait_jobs()
        address, beats = first_read(env, start, start + 4, reads_before)
        early.first_position = (address - desc.bases) // 4
        dut._log.info(f"{action} from beat {from_beat} of {beats} ({gap} cycles after the beats before it) on the "
                      f"read of base {failed_base} from position {early.first_position}: record INDEX "
                      f"{job.record.index}, {job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
        if beats <= from_beat:
            env.fail(f"the read of base {failed_base} has {beats} beats, so no beat failed after an OKAY one")
        await env.check()
    await env.finish()
    await check_idle_resources(env)


class LaterRead(Fault):
    """A fault on the read that overlaps its range after skip earlier ones did."""

    def __init__(self, start, end, skip, **fields):
        super().__init__(start, end, **fields)
        self.skip = skip

    def matches(self, number, address, length):
        if not super().matches(number, address, length):
            return False
        self.skip -= 1
        return self.skip < 0


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_offsets_error_in_later_beat(dut):
    """A second-pass offsets read whose first beats are OKAY and a later beat fails: k <= max(p - 1, 0)."""
    env = await Env.create(dut, seed=313, max_cycles=600_000)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter()
    cases = [("slverr", 300, 1, 40), ("decerr", 0, 2, 0), ("slverr", 200, 3, 200), ("decerr", 350, 1, 40)]
    for number, (action, position, from_beat, gap) in enumerate(cases):
        queue = number % 2
        code_w = number % 3
        idx64 = number % 2
        bags = many_bags(env, count=MID_JOB_BAGS, length=2, code_w=code_w)
        desc = delta_job(env, 0, bags, next(tags), code_w, dest=number % 2, idx64=idx64)
        element = 8 if idx64 else 4
        start = desc.offsets + element * position
        # The first pass reads the position once, so the second pass makes the second read of it
        env.ctrl_faults.append(LaterRead(start, start + element, 1, response=action, from_beat=from_beat,
                                         beat_gap=gap))
        early = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "offsets")
        reads_before = len(env.ctrl_reads)
        job = await env.submit(queue, desc, early=early)
        await env.submit(queue, delta_job(env, 0, many_bags(env, 3), next(tags), 0, dest=1))
        await env.wait_jobs()
        overlapping = [(address, beats) for _, _, address, beats in env.ctrl_reads[reads_before:]
                       if address < start + element and start < address + 32 * beats]
        if len(overlapping) < 2:
            env.fail(f"offset {position} was read {len(overlapping)} times, not in both passes")
        address, beats = overlapping[1]
        early.first_position = (address - desc.offsets) // element
        dut._log.info(f"{action} from beat {from_beat} of {beats} ({gap} cycles after the beats before it) on the "
                      f"second-pass read of offset {position} from position {early.first_position}: record INDEX "
                      f"{job.record.index}, {job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
        if beats <= from_beat:
            env.fail(f"the read of offset {position} has {beats} beats, so no beat failed after an OKAY one")
        await env.check()
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_base_double_error(dut):
    """A double error injected into a base beat of the offset, base, index and weight buffer: CSR_ECC, k <= p."""
    env = await Env.create(dut, seed=307, max_cycles=600_000)
    await setup_queues(env, range(1))
    # The held read waits for the rest of the job, so the control limit is raised well past that
    await env.write(regs.WDOG_CTRL, 200_000)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    tags = tag_counter()
    doubles = 0
    for number, failed_base in enumerate((0, MID_JOB_BASE, 200)):
        code_w = number % 3
        bags = many_bags(env, count=MID_JOB_BAGS, length=2, code_w=code_w)
        desc = delta_job(env, 0, bags, next(tags), code_w, dest=number % 2, idx64=number % 2)
        # Hold the read of this base, and arm the injection once every other read of the job has landed, so
        # the next write into the buffer is the first beat of the held read
        start = desc.bases + 4 * failed_base
        env.ctrl_faults.append(Fault(start, start + 4, hold=True))
        early = EarlyEnd(Status.REJECTED, Reason.CSR_ECC, "base")
        delayed = len(env.ctrl_delayed)
        job = await env.submit(0, desc, early=early)
        job.cover_points = {"cp_delta_base_double"}
        address, beats = await inject_into_held_base_read(env, delayed, failed_base,
                                                          Ram.CSRBUF | (1 << 8) | (2 << 16) | (1 << 31))
        early.first_position = (address - desc.bases) // 4
        await env.submit(0, delta_job(env, 0, many_bags(env, 3), next(tags), 0, dest=1))
        await env.wait_jobs()
        doubles += 1
        env.expected_ecc[Ram.CSRBUF] = (0, doubles, doubles)
        dut._log.info(f"double error in the first beat of a base read of {beats} beats from position "
                      f"{early.first_position}: record {Reason(job.record.reason).name} INDEX {job.record.index}, "
                      f"{job.record.bags_out} bags out")
        if failed_base == MID_JOB_BASE and early.first_position <= 0:
            env.fail(f"base {failed_base} was read from position {early.first_position}, not in mid-job")
        await env.check()
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_delta_base_single_error(dut):
    """A single-bit error injected into a base beat: the job completes as without it, ECC_SINGLE of RAM 2 counts one."""
    env = await Env.create(dut, seed=314, max_cycles=600_000)
    await setup_queues(env, range(1))
    await env.write(regs.WDOG_CTRL, 200_000)
    await env.write_table(0, env.new_table(64, 8, Fmt.FP32))
    env.exact_single.add(Ram.CSRBUF)
    tags = tag_counter(0xE00)
    singles = 0
    # Data bits only (below 28 in every RAM)
    for number, (failed_base, bit) in enumerate(((0, 2), (MID_JOB_BASE, 17), (200, 27))):
        code_w = number % 3
        bags = many_bags(env, count=MID_JOB_BAGS, length=2, code_w=code_w)
        desc = delta_job(env, 0, bags, next(tags), code_w, dest=number % 2, idx64=number % 2)
        # Same way in as the double error: hold the read, arm once the rest of the job is quiet, release
        start = desc.bases + 4 * failed_base
        env.ctrl_faults.append(Fault(start, start + 4, hold=True))
        delayed = len(env.ctrl_delayed)
        job = await env.submit(0, desc)
        address, beats = await inject_into_held_base_read(env, delayed, failed_base,
                                                          Ram.CSRBUF | (bit << 16) | (1 << 31))
        await env.submit(0, delta_job(env, 0, many_bags(env, 3), next(tags), 0, dest=1))
        await env.wait_jobs()
        singles += 1
        env.expected_ecc[Ram.CSRBUF] = (singles, 0, 0)
        dut._log.info(f"single error at bit {bit} of the first beat of a base read of {beats} beats from position "
                      f"{(address - desc.bases) // 4}: record status {job.record.status}, "
                      f"{job.record.bags_out} bags out")
        if failed_base == MID_JOB_BASE and address <= desc.bases:
            env.fail(f"base {failed_base} was read from the start of the array, not in mid-job")
        await env.check()
    await env.finish()
    await check_idle_resources(env)


# Dispatch checks

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_dispatch_checks(dut):
    """INDICES and BASES alignment for every code size, CODE_W 3, and DELTA clear with garbage in its fields."""
    env = await Env.create(dut, seed=308, max_cycles=300_000)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(32, 8, Fmt.FP32))
    await env.write_table(2, env.new_table(8, 8, Fmt.FP32))
    await env.write_table(2, env.tables[2], disable=True)
    tags = tag_counter()
    cases = []
    for code_w in (0, 1, 2):
        for shift in (0, 1, 2, 3, 4):
            cases.append(dict(code_w=code_w, indices_shift=shift))
        for shift in (1, 2, 3, 4):
            cases.append(dict(code_w=code_w, bases_shift=shift))
    cases += [
        dict(code_w=3), dict(code_w=3, pool=Pool.WSUM), dict(code_w=3, table=2), dict(code_w=3, idx64=1),
        dict(bases_shift=2, table=2), dict(bases_shift=1, pool=Pool.WSUM), dict(indices_shift=1, code_w=1, table=9),
        dict(pool=Pool.WSUM), dict(table=2), dict(out_stride=16), dict(offsets_shift=2, bases_shift=2),
        # Without DELTA the other two fields are not looked at
        dict(delta=0, code_w=3, bases_shift=1), dict(delta=0, code_w=1, bases_shift=3, idx64=1),
        dict(delta=0, code_w=2, bases=0xFFFF_FFFF_FFFF),
        # NO_WEIGHTS (check 2) comes before the output stride (check 4)
        dict(out_stride=16, pool=Pool.WSUM), dict(out_stride=16, pool=Pool.WSUM, code_w=3),
    ]
    rejected = 0
    for number, fields in enumerate(cases):
        queue = number % 2
        code_w = fields.get("code_w", 0)
        dest = 0 if "out_stride" in fields else number % 2
        common = dict(pool=fields.get("pool", Pool.SUM), idx64=fields.get("idx64", 0), dest=dest)
        if fields.get("delta", 1):
            desc = delta_job(env, 0, [walk_bag(env.rng, 3, 32, code_w & 1), (5, [1, -2])], next(tags), code_w,
                             **common)
        else:
            desc = env.make_job(0, [[1, 2, 3], [4]], next(tags), **common)
            desc.code_w = code_w
            desc.bases = env.alloc(8, 64)
        desc.table = fields.get("table", 0)
        desc.indices += fields.get("indices_shift", 0)
        desc.bases += fields.get("bases_shift", 0)
        desc.offsets += fields.get("offsets_shift", 0)
        if "bases" in fields:
            desc.bases = fields["bases"]
        if "out_stride" in fields:
            desc.out_stride = fields["out_stride"]
        job = await env.submit(queue, desc)
        rejected += job.results[0].completion.status == Status.REJECTED
        await env.submit(queue, delta_job(env, 0, [walk_bag(env.rng, 2, 32, 0)], next(tags), 0))
        if number % 8 == 7:
            await env.check()
    dut._log.info(f"{rejected} of {len(cases)} cases rejected in the model")
    await env.finish()


# Registers

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_delta_version(dut):
    """VERSION reads the value of the release and ignores writes."""
    env = await Env.create(dut, seed=309, max_cycles=20_000)
    for _ in range(2):
        value = await env.read(regs.VERSION)
        if value != VERSION:
            env.fail(f"VERSION reads {value:#010x}, expected {VERSION:#010x}")
        await env.write(regs.VERSION, 0x00010000)
    await env.finish()


# Abort and queue reset

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_abort(dut):
    """Abort in the middle of a long delta job: ABORTED, an early end, and every resource free afterwards."""
    env = await Env.create(dut, seed=310, max_cycles=300_000)
    env.hbm.set_latency(300, 500)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(256, 32, Fmt.FP32))
    tags = tag_counter()
    for _ in range(2):
        bags = [walk_bag(env.rng, 8, 256, 1) for _ in range(40)]
        await env.submit(0, delta_job(env, 0, bags, next(tags), 1, dest=1), early=(Status.ABORTED, Reason.ABORTED))
    other = await env.submit(1, delta_job(env, 0, random_delta_bags(env.rng, 20, 256, 0), next(tags), 0))
    await ClockCycles(dut.clk, 1500)
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
    for _ in range(3000):
        if await env.qread(0, regs.QSTATUS) & regs.QSTATUS_PAUSED:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 0 never read PAUSED after the abort")
    await env.consume_records()
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.submit(0, delta_job(env, 0, random_delta_bags(env.rng, 3, 256, 2), next(tags), 2))
    await env.finish()
    if other.record.status != Status.OK:
        env.fail("the other queue's job was disturbed by the abort")
    await check_idle_resources(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_delta_queue_reset(dut):
    """Queue reset in the middle of delta jobs: counts clear, other queues run on, resources free afterwards."""
    env = await Env.create(dut, seed=311, max_cycles=300_000)
    env.hbm.set_latency(100, 400)
    await setup_queues(env, range(3))
    await env.write_table(0, env.new_table(256, 32, Fmt.FP32))
    tags = tag_counter()
    for queue in range(3):
        for _ in range(3):
            bags = [walk_bag(env.rng, 6, 256, queue) for _ in range(12)]
            await env.submit(queue, delta_job(env, 0, bags, next(tags), queue, dest=queue % 2),
                             early=(Status.ABORTED, Reason.ABORTED) if queue == 1 else None)
    await ClockCycles(dut.clk, 800)
    await env.qwrite(1, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
    for _ in range(3000):
        if not await env.qread(1, regs.QSTATUS) & regs.QSTATUS_RESETTING:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 1 still RESETTING after 24,000 cycles")
    for name, offset in (("RING_HEAD", regs.RING_HEAD), ("RING_TAIL", regs.RING_TAIL), ("CPL_TAIL", regs.CPL_TAIL)):
        value = await env.qread(1, offset)
        if value:
            env.fail(f"queue 1 {name} reads {value} after its reset")
    completed = [job for job in env.scoreboard.jobs[1] if job.record is not None]
    dut._log.info(f"queue 1 reset after {len(completed)} of its 3 jobs had records")
    env.scoreboard.drop_waiting(1)
    env.queues[1].update(tail=0, consumed=0)
    await env.submit(1, delta_job(env, 0, random_delta_bags(env.rng, 4, 256, 1), next(tags), 1))
    await env.finish()
    for queue in (0, 2):
        if any(job.record.status != Status.OK for job in env.scoreboard.jobs[queue]):
            env.fail(f"queue {queue} was disturbed by the reset of queue 1")
    await check_idle_resources(env)


# Performance

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_lane_occupancy_delta(dut):
    """INT8 rows, 8-bit delta codes, D = 128, bags of 40, all hits, 200 bags, stream output: at least 85%."""
    env = await Env.create(dut, seed=323, max_cycles=400_000)
    await setup_queues(env, range(1))
    table = env.new_table(400, 128, Fmt.INT8, stride=192, base=env.alloc(400 * 192, 64))
    await env.write_table(0, table)
    bags = [walk_bag(env.rng, 40, 400, 0) for _ in range(200)]
    tags = tag_counter()

    # Warm the cache, then measure the same job from its doorbell to its completion record
    await env.submit(0, delta_job(env, 0, bags, next(tags), 0, dest=1))
    await env.check(max_cycles=200_000)
    reads = len(env.hbm.log)
    env.doorbell_cycles.clear()
    start = perf.Snapshot(env)
    job = await env.submit(0, delta_job(env, 0, bags, next(tags), 0, dest=1))
    await env.wait_jobs(max_cycles=200_000)
    end = perf.Snapshot(env)
    cycles = job.record_cycle - env.doorbell_cycles[0]

    # Each row of 128 elements takes four beats of all 32 lanes
    beats = sum(len(codes) for _, codes in bags) * 128 // 32
    occupancy = beats / cycles
    counted = (end.lanes_busy - start.lanes_busy) / 32 / cycles
    dut._log.info(perf.perf_line(
        "lane_occupancy_delta", occupancy, 0.85,
        f"{beats} beats of 32 lanes in {cycles} cycles from the first doorbell to the last completion, "
        f"{100 * counted:.1f}% counted at the reducer input, test_perf_lane_occupancy_delta"))
    perf.report(env, start, end)
    await env.finish()
    if len(env.hbm.log) != reads:
        env.fail(f"the measured run was not all hits: {len(env.hbm.log) - reads} reads")
    if occupancy < 0.85:
        env.fail(f"lane occupancy {100 * occupancy:.1f}% with 8-bit delta codes is below the 85% target")
