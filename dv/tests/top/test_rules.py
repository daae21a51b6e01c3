"""Top-level tests of the order of error records and of a job's first error among several."""

import cocotb

from nh_model import ErrorRecord, Fmt, JobDesc, Ram, Reason, Status, log_group
from nhtb import regs
from nhtb.ctrl import Fault
from nhtb.env import LOG_ENTRIES, Env
from nhtb.hbm import DECERR, SLVERR

SECTOR = 64
# Cache sets, so a sector's set is its number modulo this
SETS = 512
OUT_WATCHDOG = 200
OUT_ROW_BYTES = 256
OUT_STRIDE = 320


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


async def aligned_table(env, number, rows, failing):
    """An FP32 table of one sector a row, whose rows in failing get SLVERR or DECERR on every read."""
    base = env.alloc(rows * SECTOR, SECTOR, 0)
    table = env.new_table(rows, 16, Fmt.FP32, base=base)
    await env.write_table(number, table)
    for row, response in failing.items():
        sector = table.row_address(row) // SECTOR
        env.hbm.errors[sector] = response
        env.model.row_faults[sector] = Reason.ROW_SLVERR if response == SLVERR else Reason.ROW_DECERR
    return table


# Error log order and overflow

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_error_log_keeps_first_records(dut):
    """Four queues at once cause 96 records with no pop: the log keeps the first of each ordered group."""
    env = await Env.create(dut, seed=81, max_cycles=300_000)
    queues = range(4)
    for queue in queues:
        await env.setup_queue(queue, log2_entries=5)
    # Rows 40 to 63 fail on every read, half with SLVERR and half with DECERR
    failing = {row: SLVERR if row % 2 else DECERR for row in range(40, 64)}
    await aligned_table(env, 0, 64, failing)
    env.hbm.set_latency(20, 200)
    tags = tag_counter(0x3000)

    # Each queue: a bag of skipped indices, a bag of failed rows, a job on a table
    # never written, in turn, so that every group has several records
    caused = 0
    for round_number in range(2):
        for queue in queues:
            skipped = [1000 + 7 * queue + k for k in range(5)]
            # Failed rows in no particular order, so that index order is not address order
            rows = [40 + (6 * queue + 3 * round_number + k) % 24 for k in range(6)]
            env.rng.shuffle(rows)
            bags = [[1, skipped[0], 2, skipped[1], skipped[2], 3, skipped[3], skipped[4]], rows[:3] + [4] + rows[3:],
                    [5, 6]]
            await env.submit(queue, env.make_job(0, bags, next(tags), skip=1), ring=False)
            rejected = env.make_job(0, [[1]], next(tags), dest=1)
            rejected.table = 9
            await env.submit(queue, rejected, ring=False)
            await env.submit(queue, env.make_job(0, [[7, 8]], next(tags)), ring=False)
            caused += 5 + 6 + 1
    await env.ring_doorbells()
    await env.check(max_cycles=200_000)

    held = [record for record, _ in env.records]
    overflow = caused - len(held)
    queues_held = sorted({record.queue for record in held})
    groups = {log_group(record) for record in held} - {None}
    dut._log.info(f"{caused} records caused, {len(held)} held from queues {queues_held} in {len(groups)} groups, "
                  f"{overflow} dropped; {env.open_groups} groups left open")
    if len(held) != LOG_ENTRIES:
        env.fail(f"the log held {len(held)} records after {caused} with no pop, expected {LOG_ENTRIES}")
    if len(queues_held) < 2:
        env.fail(f"the log held records of queue {queues_held} only, so the jobs did not run at once")
    if env.open_groups:
        env.fail(f"{env.open_groups} ordered groups could not be checked")
    await env.finish()


# First error of a bag with an accumulator error and a row error

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_acc_ecc_after_row_error(dut):
    """An accumulator double error found before a failed row of its bag: the row's error is the first error."""
    env = await Env.create(dut, seed=82, max_cycles=200_000)
    await env.setup_queue(0)
    table = await aligned_table(env, 0, 32, {30: SLVERR, 31: DECERR})
    env.hbm.set_latency(20, 60)
    tags = tag_counter(0x3100)

    # The armed write is bag 0's first accumulator word, which rows 1 or 2 read back
    # before row 30 fails, so the bag has ACC_ECC first in index order
    cases = [
        ([[1, 2, 30], [3, 4]], Reason.ROW_SLVERR, 0, 30),
        # The lowest poisoned bag decides, here by its accumulator error alone
        ([[5, 6, 7], [8, 31, 9]], Reason.ACC_ECC, 0, 0),
        ([[10, 11, 31, 12]], Reason.ROW_DECERR, 0, 31),
    ]
    for number, (bags, reason, bag, index) in enumerate(cases):
        await env.write(regs.ECC_INJECT, Ram.ACC | (1 << 8) | (2 << 16) | (1 << 31))
        desc = env.make_job(0, bags, next(tags))
        env.model.failed_bags = {0: Reason.ACC_ECC}
        result = env.expect_result(0, desc)
        env.model.failed_bags = {}
        completion = result.completion
        if (completion.status, completion.reason, completion.bag, completion.index) != (Status.ERROR, reason, bag,
                                                                                      index):
            env.fail(f"case {number}: the model gives {completion}, expected {reason.name} in bag {bag}")
        job = await env.submit(0, desc, results=[result])
        env.expected_ecc[Ram.ACC] = (0, number + 1, number + 1)
        await env.check()
        if await env.read(regs.ECC_INJECT) >> 31:
            env.fail(f"case {number}: ARM still set after the job")
        dut._log.info(f"case {number}: first error {Reason(job.record.reason).name} bag {job.record.bag} "
                      f"index {job.record.index}")
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_acc_ecc_last_write(dut):
    """An accumulator double error in a bag's last write is read by the check pass only if the bag is not poisoned."""
    env = await Env.create(dut, seed=85, max_cycles=200_000)
    await env.setup_queue(0)
    table = await aligned_table(env, 0, 32, {30: SLVERR})
    env.hbm.set_latency(20, 60)
    tags = tag_counter(0x3400)

    # Only rows with data write the accumulator, a failed row among them, and the
    # first of them takes the armed flip: (bags, SKIP, whether the word is read, first error)
    cases = [
        # Row 30 reads row 5's word before it fails
        ([[5, 30]], 0, True, (Reason.ROW_SLVERR, 30)),
        # Row 30's own write is the last one, and the bag is poisoned at its close
        ([[30]], 0, False, (Reason.ROW_SLVERR, 30)),
        # Row 5's write is the last one, since an out-of-range index writes nothing
        ([[5, 1000]], 0, False, (Reason.INDEX_OOR, 1000)),
        # A skipped index writes nothing either, and the bag is not poisoned, so the check pass reads the word
        ([[1000, 5, 1001]], 1, True, (Reason.ACC_ECC, 0)),
    ]
    counted = 0
    for number, (bags, skip, read, (reason, index)) in enumerate(cases):
        await env.write(regs.ECC_INJECT, Ram.ACC | (1 << 8) | (2 << 16) | (1 << 31))
        desc = env.make_job(0, bags, next(tags), skip=skip)
        env.model.failed_bags = {0: Reason.ACC_ECC} if read else {}
        result = env.expect_result(0, desc)
        env.model.failed_bags = {}
        completion = result.completion
        if (completion.status, completion.reason, completion.bag, completion.index) != (Status.ERROR, reason, 0,
                                                                                      index):
            env.fail(f"case {number}: the model gives {completion}, expected {reason.name} in bag 0")
        job = await env.submit(0, desc, results=[result])
        counted += read
        env.expected_ecc[Ram.ACC] = (0, counted, counted)
        await env.check()
        if await env.read(regs.ECC_INJECT) >> 31:
            env.fail(f"case {number}: ARM still set after the job")
        dut._log.info(f"case {number}: first error {Reason(job.record.reason).name} index {job.record.index}, "
                      f"ECC_DOUBLE[7] {counted}")
    await env.finish()


# Several failed output writes of one job

async def note_held_writes(env, count):
    await wait_until(env, lambda: sum(delayed for *_, delayed in env.out_write.faulted) >= count, 20_000,
                     f"{count} held output writes")
    for address, _, _, delayed in env.out_write.faulted:
        if delayed:
            env.scoreboard.retired_writes.add(address)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_writes_fail_in_several_bags(dut):
    """Failed writes in several bags of a job: the lowest bag is the first error, whichever failure came first."""
    env = await Env.create(dut, seed=83, max_cycles=200_000)
    await env.setup_queue(3)
    await env.write(regs.WDOG_OUT, OUT_WATCHDOG)
    await env.write_table(0, env.new_table(32, OUT_ROW_BYTES // 4, Fmt.FP32))
    tags = tag_counter(0x3200)

    def failing_job(bags, faults, **fields):
        desc = env.make_job(0, bags, next(tags), out_stride=OUT_STRIDE, **fields)
        failures = {}
        for bag, fault, reason, part in faults:
            start = desc.out_base + bag * OUT_STRIDE
            fault.start, fault.end = part if part else (start, start + OUT_ROW_BYTES)
            env.out_write.faults.append(fault)
            failures.setdefault(bag, []).append(reason)
        return desc, env.expect_result(3, desc, write_failures=failures)

    # SLVERR on bag 4, DECERR on bag 1 and a held response on bag 3: bag 1 is the first error
    first = failing_job(random_bags(env.rng, 6, 32), [
        (4, Fault(response="slverr"), Reason.OUT_WRITE, None),
        (1, Fault(response="decerr"), Reason.OUT_WRITE, None),
        (3, Fault(hold=True), Reason.OUT_TIMEOUT, None)])
    # A held response on bag 0 is found a watchdog period after the SLVERR of bag 2, and still comes first
    second = failing_job(random_bags(env.rng, 4, 32), [
        (2, Fault(response="slverr"), Reason.OUT_WRITE, None),
        (0, Fault(hold=True), Reason.OUT_TIMEOUT, None)])
    # Bag 1's row crosses a 4 KiB boundary, so it takes two bursts: the first held, the second SLVERR
    area = env.alloc(8192, 4096, 0)
    out_base = area + 4096 - OUT_STRIDE - OUT_ROW_BYTES // 2
    row = out_base + OUT_STRIDE
    third = failing_job(random_bags(env.rng, 3, 32), [
        (1, Fault(hold=True), Reason.OUT_TIMEOUT, (row, area + 4096)),
        (1, Fault(response="slverr"), Reason.OUT_WRITE, (area + 4096, row + OUT_ROW_BYTES))], out_base=out_base)
    expected = [(Reason.OUT_WRITE, 1), (Reason.OUT_TIMEOUT, 0), (Reason.OUT_WRITE, 1)]

    jobs = []
    for (desc, result), (reason, bag) in zip((first, second, third), expected):
        completion = result.completion
        if (completion.status, completion.reason, completion.bag, completion.index) != (Status.ERROR, reason, bag, 0):
            env.fail(f"the model gives {completion}, expected {reason.name} in bag {bag}")
        jobs.append(await env.submit(3, desc, results=[result]))
    await note_held_writes(env, 3)
    await env.wait_jobs()
    if len(env.out_write.faulted) != 7:
        env.fail(f"{len(env.out_write.faulted)} output writes met their fault, expected 7")
    for job in jobs:
        dut._log.info(f"{job.label}: first error {Reason(job.record.reason).name} bag {job.record.bag}")

    # The held responses come after their writes were retired, each one late
    if env.out_write.responder.release() != 3:
        env.fail("the three held output write responses were not all waiting")
    await env.idle(100)
    env.expected_late = (3, 3)
    await env.submit(3, env.make_job(0, random_bags(env.rng, 4, 32), next(tags), out_stride=OUT_STRIDE))
    await env.finish()


# Record of an uncorrectable tag word found by an invalidate walk

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_tag_error_found_by_invalidate(dut):
    """A tag double error that an invalidate-range walk finds first: one record, INDEX the set's lowest sector."""
    env = await Env.create(dut, seed=84, max_cycles=100_000)
    await env.setup_queue(0)
    table = await aligned_table(env, 0, 16, {})
    tags = tag_counter(0x3300)
    row = 9
    sector = table.row_address(row) // SECTOR

    # The row's fill writes the tag with the flips, and nothing reads the set before the walk
    await env.write(regs.ECC_INJECT, Ram.TAG | (1 << 8) | (4 << 16) | (1 << 31))
    await env.submit(0, env.make_job(0, [[row]], next(tags)))
    await env.check()
    if await env.read(regs.ECC_INJECT) >> 31:
        env.fail("ARM still set after the job that filled the row's line")
    start = table.row_address(row)
    await env.submit(0, JobDesc(opcode=2, tag=next(tags), inv_start=start, inv_end=start + SECTOR))
    env.expected_errors.append(ErrorRecord(Reason.CACHE_TAG_ECC, 0, 0, 0, 0, sector % SETS))
    env.expected_ecc[Ram.TAG] = (0, 1, 1)
    await env.check()

    # The set was written back with the way invalid, so the row misses once more with no record
    mark = len(env.hbm.log)
    await env.submit(0, env.make_job(0, [[row], [row]], next(tags)))
    await env.check()
    reads = [read.address // SECTOR for read in env.hbm.log[mark:]]
    if reads != [sector]:
        env.fail(f"the row was read {len(reads)} times after the walk, expected once: {[hex(s) for s in reads]}")
    await env.finish()
