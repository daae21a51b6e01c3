"""UPDATE jobs against the model: every row written, every record and count, and the jobs around them."""

import cocotb

from nh_model import Fmt, Reason, Status, TableDesc
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.hbm import DECERR, SLVERR
from nhtb.prefetch import make_prefetch
from nhtb.update import Trainer

PAGE = 4096


def contributions(env, entries, grad_rows, most=3, empty=0.0):
    """Random contribution lists of 0 to most gradient rows, empty ones with the given chance."""
    lists = []
    for _ in range(entries):
        count = 0 if env.rng.random() < empty else env.rng.randint(1, most)
        lists.append([env.rng.randrange(grad_rows) for _ in range(count)])
    return lists


def some_rows(env, table, entries):
    """entries distinct row numbers of the table in increasing order."""
    return sorted(env.rng.sample(range(table.last_row + 1), entries))


async def start(dut, seed, queues=(0,), max_cycles=200_000, lookups=True):
    """A bench with the queues set up. With lookups, CACHE_HIT + CACHE_MISS of every queue is checked against the
    sectors of G(u) and W(u) from here on (not known for an UPDATE ended early)."""
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in queues:
        await env.setup_queue(queue)
    if lookups:
        await env.count_lookups()
    return env, Trainer(env)


async def finish(env, trainer):
    await env.finish()
    trainer.check_tables()


def check_rejected_reads(env, jobs, sectors, arrays=True):
    """A rejected UPDATE reads no row, and one rejected at dispatch nothing past its descriptor.

    jobs run one after another in one queue, so a row read accepted between the record of the job before and a
    rejected job's own record is that job's. With arrays, no control read may touch its OFFSETS, CONTRIB or ROWS.
    """
    previous = 0
    for job in jobs:
        if job.results[0].rejected:
            rows = [read for read in env.hbm.log if previous < read.accepted <= job.record_cycle
                    and read.address // 64 in sectors]
            if rows:
                env.fail(f"{job.label}, rejected, read the row sector at {rows[0].address:#x}")
            desc = job.desc
            size = desc.elem_bytes
            spans = [(desc.offsets, size * (desc.entries + 1)), (desc.contrib, 16 * size), (desc.rows, size * 3)]
            for _, _, address, beats in env.ctrl_reads if arrays else []:
                if any(address < start + length and start < address + 32 * beats for start, length in spans):
                    env.fail(f"{job.label}, rejected at dispatch, read {beats} beats at {address:#x}")
        previous = job.record_cycle


async def run_shape(dut, seed, dim, stride, idx64, weights, rows=64, entries=12, grad_rows=16, offset=0, **fields):
    env, trainer = await start(dut, seed)
    table = await trainer.table(2, rows, dim, stride=stride, align=PAGE if offset else 64, offset=offset)
    grad = trainer.gradients(grad_rows, dim, stride=4 * dim + 4 * env.rng.randint(0, 3))
    tags = tag_counter(seed << 4)
    for _ in range(2):
        row_list = some_rows(env, table, entries)
        desc = trainer.make_update(2, row_list, contributions(env, entries, grad_rows), (*grad, grad_rows),
                                   next(tags), weights=weights, idx64=idx64, **fields)
        await trainer.submit(0, desc)
    await finish(env, trainer)
    return env, table


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_d4_shared_sectors(dut):
    """D = 4 with STRIDE = 4D + 4, so neighbouring rows share sectors, int32 and sum; two UPDATEs back to back."""
    await run_shape(dut, 301, 4, 20, 0, None, rows=40, entries=24)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_d100_int64_weights(dut):
    """D = 100, int64 arrays and weighted sums, with OUT_FMT, DEST and CODE_W set, which an UPDATE ignores."""
    await run_shape(dut, 302, 100, 404, 1, True, out_fmt=2, dest=1, code_w=3)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_d128_across_4k(dut):
    """D = 128 with STRIDE = 4D + 4 from a base just below a 4 KiB boundary, so rows and their writes cross
    4 KiB boundaries, int32 and weighted sums."""
    env, table = await run_shape(dut, 303, 128, 516, 0, True, rows=40, offset=PAGE - 260)
    crossing = [r for r in range(40) if table.row_address(r) // PAGE != (table.row_address(r) + 515) // PAGE]
    dut._log.info(f"{len(crossing)} of the table's 40 rows cross a 4 KiB boundary")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_d512(dut):
    """D = 512, rows of 2,052 bytes written in several bursts, int64 and sum."""
    await run_shape(dut, 304, 512, 2052, 1, None, rows=24, entries=8)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_empty_lists_and_hot_row(dut):
    """Entries with no contribution, and one gradient row that nearly every entry reads, several times in some."""
    env, trainer = await start(dut, 305)
    table = await trainer.table(1, 200, 16, stride=96)
    grad = trainer.gradients(8, 16)
    tags = tag_counter(0x500)
    rows = some_rows(env, table, 60)
    lists = [[] if u % 7 == 3 else [5] * (1 + u % 3) + [env.rng.randrange(8)] for u in range(60)]
    await trainer.submit(0, trainer.make_update(1, rows, lists, (*grad, 8), next(tags)))
    # Every list empty, weighted: G = +0 for every entry
    rows = some_rows(env, table, 10)
    await trainer.submit(0, trainer.make_update(1, rows, [[]] * 10, (*grad, 8), next(tags), weights=True))
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_contributions_out_of_range(dut):
    """Contributions below 0 and at B or above, skipped (SKIP) and poisoning their entry (no SKIP), with B = 0."""
    env, trainer = await start(dut, 306)
    table = await trainer.table(3, 50, 8)
    grad = trainer.gradients(10, 8)
    tags = tag_counter(0x600)
    for skip in (1, 0):
        for idx64 in (0, 1):
            rows = some_rows(env, table, 12)
            lists = [[env.rng.choice([-1, 10, 11, -(1 << 31), 3, 4, 9]) for _ in range(env.rng.randint(0, 3))]
                     for _ in rows]
            await trainer.submit(0, trainer.make_update(3, rows, lists, (*grad, 10), next(tags), skip=skip,
                                                        idx64=idx64))
    # No gradient rows at all: every contribution is out of range
    rows = some_rows(env, table, 4)
    await trainer.submit(0, trainer.make_update(3, rows, [[0], [1, 2], [], [0]], (grad[0], grad[1], 0), next(tags),
                                                skip=1))
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_zero_and_one_entry(dut):
    """U = 0 completes OK and writes nothing, U = 1 writes its one row."""
    env, trainer = await start(dut, 307)
    table = await trainer.table(0, 16, 32)
    grad = trainer.gradients(4, 32)
    tags = tag_counter(0x700)
    await trainer.submit(0, trainer.make_update(0, [], [], (*grad, 4), next(tags)))
    await trainer.submit(0, trainer.make_update(0, [15], [[1, 3]], (*grad, 4), next(tags)))
    await trainer.submit(0, trainer.make_update(0, [], [], (*grad, 4), next(tags), weights=True))
    await trainer.submit(0, trainer.make_update(0, [0], [[]], (*grad, 4), next(tags), weights=True))
    await finish(env, trainer)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_update_65535_entries(dut):
    """U = 65,535 at D = 4 with one contribution each: the largest list, every row of a 65,536-row table but one."""
    env, trainer = await start(dut, 308, max_cycles=3_000_000)
    table = await trainer.table(0, 65_536, 4, stride=20)
    grad = trainer.gradients(16, 4)
    skipped = env.rng.randrange(65_536)
    rows = [r for r in range(65_536) if r != skipped]
    desc = trainer.make_update(0, rows, [[u % 16] for u in range(65_535)], (*grad, 16), 0xFFFF)
    job = await trainer.submit(0, desc)
    doorbell = env.cycle
    await env.wait_jobs(max_cycles=2_900_000, poll=1024)
    dut._log.info(f"U = 65,535 at D = 4: {job.record_cycle - doorbell} cycles from the doorbell to the record, "
                  f"{(job.record_cycle - doorbell) / 65_535:.2f} a row")
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_forward_jobs_same_queue(dut):
    """A forward job before the UPDATE in its queue sees the old rows and caches them, one after sees the new rows."""
    env, trainer = await start(dut, 309)
    table = await trainer.table(4, 30, 12, stride=64)
    grad = trainer.gradients(6, 12)
    tags = tag_counter(0x900)
    rows = some_rows(env, table, 14)
    bags = [[r] for r in range(30)] + [rows[:5], rows[5:]]
    before = env.make_job(4, bags, next(tags), dest=1)
    await env.submit(0, before, ring=False)
    update = await trainer.submit(0, trainer.make_update(4, rows, contributions(env, 14, 6), (*grad, 6),
                                                         next(tags)), ring=False)
    after = env.make_job(4, bags, next(tags))
    after_job = await env.submit(0, after, ring=False)
    await env.ring_doorbells()
    await env.wait_jobs()
    if after_job.writes and min(t for t, _, _ in after_job.writes) < update.record_time:
        env.fail("the job behind the UPDATE wrote an output row before the UPDATE's completion record")
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_beside_other_queues(dut):
    """Forward jobs and a PREFETCH of the trained table in other queues while the UPDATE runs, which see old or new
    rows, then a forward job after its completion, which must see every new row, also those the others cached."""
    env, trainer = await start(dut, 310, queues=(0, 1, 2, 3))
    table = await trainer.table(5, 64, 12, stride=64)
    grad = trainer.gradients(12, 12)
    tags = tag_counter(0xA00)
    env.out_write.latency = 200
    rows = some_rows(env, table, 40)
    update = await trainer.submit(0, trainer.make_update(5, rows, contributions(env, 40, 12), (*grad, 12),
                                                         next(tags)), ring=False)

    # One row a bag, each row in one sector, so every bag is the old or the new row
    for queue in (1, 2):
        order = list(range(64))
        env.rng.shuffle(order)
        desc = env.make_job(5, [[r] for r in order], next(tags), dest=queue - 1)
        job = await env.submit(queue, desc, results=trainer.old_and_new(queue, desc), ring=False)
        job.any_bag_result = True
    await env.submit(3, make_prefetch(env, 5, list(range(64)), next(tags)), ring=False)
    await env.ring_doorbells()
    await wait_until(env, lambda: update.record is not None, 150_000, "the UPDATE's completion record")

    # After the record every lookup sees the new rows
    desc = env.make_job(5, [[r] for r in range(64)] + [rows[::2]], next(tags), dest=1)
    await env.submit(1, desc)
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_two_queues_one_table(dut):
    """Two UPDATEs of overlapping rows of one table in queues 0 and 1, the second rung while the first writes:
    the second waits for the first and starts from its rows."""
    env, trainer = await start(dut, 311, queues=(0, 1))
    table = await trainer.table(6, 80, 24, stride=100)
    grad = trainer.gradients(10, 24)
    tags = tag_counter(0xB00)
    env.out_write.latency = 100
    first_rows = some_rows(env, table, 50)
    first = await trainer.submit(0, trainer.make_update(6, first_rows, contributions(env, 50, 10), (*grad, 10),
                                                        next(tags)))
    await wait_until(env, lambda: first.writes, 50_000, "the first UPDATE's first row write", poll=4)
    second_rows = sorted(set(first_rows[::2]) | set(some_rows(env, table, 20)))
    second = await trainer.submit(1, trainer.make_update(6, second_rows, contributions(env, len(second_rows), 10),
                                                         (*grad, 10), next(tags), weights=True))
    await env.wait_jobs()
    if second.writes and first.bresp_times and min(t for t, _, _ in second.writes) < max(first.bresp_times):
        env.fail("the second UPDATE wrote a row before every row write of the first had been answered")
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_dispatch_rejections(dut):
    """Each BAD_FIELD cause, NO_WEIGHTS and TABLE_INVALID reject the UPDATE with its record and no row written,
    and the next entry of the queue runs."""
    env, trainer = await start(dut, 312)
    table = await trainer.table(7, 20, 8)
    grad = trainer.gradients(4, 8)
    tags = tag_counter(0xC00)
    # A table valid for forward jobs whose rows are too short for the momentum, and one of FP16 rows
    await env.write_table(8, TableDesc(base=table.base, last_row=19, stride=32, dim=8, fmt=Fmt.FP32))
    await env.write_table(9, TableDesc(base=table.base, last_row=19, stride=36, dim=8, fmt=Fmt.FP16))
    # A table that ends exactly at 2^48 for a forward job, 4 bytes past it for an UPDATE
    top = TableDesc(base=(1 << 48) - 32 - 19 * 36, last_row=19, stride=36, dim=8, fmt=Fmt.FP32)
    await env.write_table(10, top)
    await env.write_table(11, table, disable=True)

    jobs = []
    cases = [
        dict(pool=2), dict(pool=3), dict(delta=1), dict(offsets_shift=2), dict(contrib_shift=4, idx64=1),
        dict(rows_shift=2), dict(weights=True, weights_shift=2), dict(grad_shift=2), dict(grad_stride=34),
        dict(pool=1), dict(table=11), dict(table=9), dict(table=8), dict(grad_stride=28),
        dict(grad_base=(1 << 48) - 3 * 32, grad_stride=32), dict(table=10),
    ]
    for case in cases:
        number = case.pop("table", 7)
        weights = case.pop("weights", None)
        idx64 = case.pop("idx64", 0)
        rows = [1, 4, 9]
        desc = trainer.make_update(number, rows, [[0], [1, 2], [3]], (*grad, 4), next(tags), weights=weights,
                                   idx64=idx64)
        for name in ("offsets", "contrib", "rows", "weights", "grad"):
            shift = case.pop(f"{name}_shift", 0)
            setattr(desc, name, getattr(desc, name) + shift)
        if "grad_base" in case:
            desc.grad = case.pop("grad_base")
        for name, value in case.items():
            setattr(desc, name, value)
        job = await trainer.submit(0, desc)
        if not job.results[0].rejected:
            env.fail(f"the model does not reject the case {case} of table {number}")
        jobs.append(job)
        # The next entry runs
        jobs.append(await trainer.submit(0, trainer.make_update(7, some_rows(env, table, 3), [[0], [1], [2, 3]],
                                                                (*grad, 4), next(tags))))
    # GRAD + B x GRAD_STRIDE exactly at 2^48 passes
    desc = trainer.make_update(7, [2], [[]], ((1 << 48) - 2 * 32, 32, 2), next(tags))
    await trainer.submit(0, desc)
    await finish(env, trainer)
    sectors = set(range(table.base // 64, (table.base + 20 * 36 + 63) // 64))
    sectors |= set(range(grad[0] // 64, (grad[0] + 4 * grad[1] + 63) // 64))
    check_rejected_reads(env, jobs, sectors)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_malformed_rows(dut):
    """ROWS equal, decreasing, past LAST_ROW and negative, int32 and int64, and malformed offsets at, before and
    after the bad row: REJECTED with the lower position, no row written, and the next entry runs."""
    env, trainer = await start(dut, 313)
    table = await trainer.table(12, 40, 4)
    grad = trainer.gradients(4, 4)
    tags = tag_counter(0xD00)
    lists = [[0], [1], [2], [3], [0, 1]]
    jobs = []
    cases = [
        ([3, 3, 5, 7, 9], None), ([3, 5, 4, 7, 9], None), ([3, 5, 7, 9, 40], None), ([-1, 5, 7, 9, 11], None),
        ([3, 5, 7, 9, -(1 << 31)], None), ([3, 5, 7, 9, 1 << 32], None),
        ([3, 5, 5, 7, 9], [0, 1, 0, 3, 4, 6]), ([3, 5, 5, 7, 9], [0, 1, 2, 1, 4, 6]),
        ([3, 5, 7, 7, 9], [0, 1, 2, -1, 4, 6]),
    ]
    for idx64 in (0, 1):
        for rows, offsets in cases:
            if not idx64 and rows[-1] == 1 << 32:
                continue
            desc = trainer.make_update(12, rows, lists, (*grad, 4), next(tags), idx64=idx64, offsets=offsets)
            job = await trainer.submit(0, desc)
            record = job.results[0].completion
            dut._log.info(f"ROWS {rows} offsets {offsets}: {Reason(record.reason).name} at {record.index}")
            jobs.append(job)
            jobs.append(await trainer.submit(0, trainer.make_update(12, some_rows(env, table, 5), lists, (*grad, 4),
                                                                    next(tags), idx64=idx64)))
    await finish(env, trainer)
    sectors = set(range(table.base // 64, (table.base + 40 * 20 + 63) // 64))
    sectors |= set(range(grad[0] // 64, (grad[0] + 4 * grad[1] + 63) // 64))
    check_rejected_reads(env, jobs, sectors, arrays=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_failed_write_marks_table_bad(dut):
    """A row write answered SLVERR: ERROR with OUT_WRITE and ROW_BAG, the table marked bad, every job, UPDATE and
    PREFETCH on it REJECTED with TABLE_BAD until a commit, another table unaffected."""
    env, trainer = await start(dut, 314, queues=(0, 1))
    table = await trainer.table(13, 16, 8, stride=64)
    other = await trainer.table(14, 16, 8, stride=64)
    grad = trainer.gradients(4, 8)
    tags = tag_counter(0xE00)
    rows = [2, 5, 6, 11]
    env.out_write.faults.append((table.row_address(6), table.row_address(6) + 36, "slverr"))
    await trainer.submit(0, trainer.make_update(13, rows, [[0], [1], [2], [3]], (*grad, 4), next(tags)),
                         write_failures={2: Reason.OUT_WRITE})
    await env.check()
    bad = await env.read(regs.TD_BAD_LO)
    if bad != 1 << 13:
        env.fail(f"TD_BAD_LO reads {bad:#x} after the failed row write, expected {1 << 13:#x}")
    await trainer.submit(1, trainer.make_update(13, [1], [[0]], (*grad, 4), next(tags)))
    await env.submit(1, env.make_job(13, [[1, 2]], next(tags)))
    await env.submit(1, make_prefetch(env, 13, [1, 2], next(tags)))
    await trainer.submit(1, trainer.make_update(14, [1], [[0]], (*grad, 4), next(tags)))
    await env.check()
    await env.write_table(13, table)
    bad = await env.read(regs.TD_BAD_LO)
    if bad:
        env.fail(f"TD_BAD_LO reads {bad:#x} after the table was committed again")
    await trainer.submit(1, trainer.make_update(13, [1, 3], [[0], [2]], (*grad, 4), next(tags)))
    await finish(env, trainer)


def f32_words(*values):
    return b"".join((v & 0xFFFF_FFFF).to_bytes(4, "little") for v in values)


# The worked examples of the update step as (D, G, w, m, LR, EPS, w' and m' written)
ONE = 0x3F800000
QNAN = 0x7FC00000
EXAMPLES = [
    (4, [ONE, 0x40000000, 0x40000000, 0x40800000], [ONE] * 4, 0, 0x3F000000, 0,
     [0x3F4CCCCD, 0x3F19999A, 0x3F19999A, 0x3E4CCCCC, 0x40C80000]),
    (12, [ONE] * 12, [0x3E800000] * 12, 0x40000000, 0x3DCCCCCD, 0x322BCC77, [0x3E44E11C] * 12 + [0x40400000]),
    (4, None, [ONE] * 4, 0, 0x3C23D70A, 0, [QNAN] * 4 + [0]),
    (4, None, [ONE] * 4, ONE, 0x3C23D70A, 0, [ONE] * 4 + [ONE]),
    (4, [0x7F800001, ONE, ONE, ONE], [ONE] * 4, 0, 0x3F000000, 0, [QNAN] * 5),
    (4, [ONE] * 4, [0x7F800000, ONE, 0x80000000, 0x40400000], ONE, ONE, 0,
     [0x7F800000, 0x3E95F61A, 0xBF3504F3, 0x4012BEC3, 0x40000000]),
    (4, [0x1C800000] * 4, [0x00800000] * 4, 0, 0x35800000, 0, [0xB5800000] * 4 + [0x00000200]),
    (4, [ONE] * 4, [0x00080000] * 4, 0, 0x00000200, 0, [0x0007FE00] * 4 + [ONE]),
]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_worked_examples(dut):
    """The worked examples of the update step, one UPDATE each, with G a single gradient row (or none) and the rows
    written compared with the examples' values as well as with the model."""
    env, trainer = await start(dut, 315)
    tags = tag_counter(0xF00)
    for number, (dim, grad, w, m, lr, eps, written) in enumerate(EXAMPLES):
        table = await trainer.table(16 + number, 4, dim, stride=4 * dim + 4)
        env.mem.write(table.row_address(2), f32_words(*w, m))
        address, stride = trainer.gradients(1, dim)
        if grad is not None:
            env.mem.write(address, f32_words(*grad))
        desc = trainer.make_update(16 + number, [2], [[0] if grad is not None else []], (address, stride, 1),
                                   next(tags), lr=lr, eps=eps)
        job = await trainer.submit(0, desc)
        if job.results[0].writes != [(table.row_address(2), f32_words(*written))]:
            env.fail(f"the model's row for example {number} differs from the example's values")
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_row_read_errors(dut):
    """SLVERR on a trained row and DECERR on a gradient row: those entries write no row, their records carry
    ROW_BAG for the trained row only, and the first error is the lowest such entry's."""
    env, trainer = await start(dut, 316)
    table = await trainer.table(24, 32, 8, stride=64)
    grad = trainer.gradients(6, 8, stride=64)
    tags = tag_counter(0x1000)
    rows = [1, 3, 4, 8, 9, 12, 20, 31]
    lists = [[0], [1, 4], [2], [3], [5, 0], [2], [], [3, 3]]
    trained = table.row_address(3) // 64
    gradient = (grad[0] + 2 * grad[1]) // 64
    env.hbm.errors[trained] = SLVERR
    env.model.row_faults[trained] = Reason.ROW_SLVERR
    env.hbm.errors[gradient] = DECERR
    env.model.row_faults[gradient] = Reason.ROW_DECERR
    job = await trainer.submit(0, trainer.make_update(24, rows, lists, (*grad, 6), next(tags)))
    await trainer.submit(0, trainer.make_update(24, [5, 6], [[0], [1]], (*grad, 6), next(tags)))
    await env.check()
    record = job.results[0].completion
    dut._log.info(f"first error {Reason(record.reason).name} entry {record.bag} ROW_BAG {record.row_bag}")
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_gradients_read_anew(dut):
    """Gradients cached by a forward job and an UPDATE are rewritten by the host with no invalidate: the next UPDATE
    and a forward job after it read the new ones, then an UPDATE with B = 2^32 - 1 reads rows far past the
    matrix."""
    env, trainer = await start(dut, 317)
    table = await trainer.table(25, 20, 16, stride=128)
    grad = trainer.gradients(8, 16, stride=64)
    # The gradient matrix is also a table that forward jobs read
    await env.write_table(26, TableDesc(base=grad[0], last_row=7, stride=64, dim=16, fmt=Fmt.FP32))
    tags = tag_counter(0x1100)
    await env.submit(0, env.make_job(26, [[r] for r in range(8)], next(tags), dest=1))
    await trainer.submit(0, trainer.make_update(25, some_rows(env, table, 6), contributions(env, 6, 8), (*grad, 8),
                                                next(tags)))
    await env.check()

    env.mem.write(grad[0], b"".join(env.random_row(Fmt.FP32, 16) for _ in range(8)))
    await trainer.submit(0, trainer.make_update(25, some_rows(env, table, 6), contributions(env, 6, 8), (*grad, 8),
                                                next(tags)))
    await env.submit(0, env.make_job(26, [[r] for r in range(8)], next(tags), dest=1))
    far = [1 << 31, (1 << 32) - 2, 7]
    await trainer.submit(0, trainer.make_update(25, [0, 19], [far, [3, 1 << 20]], (grad[0], 64, (1 << 32) - 1),
                                                next(tags), idx64=1))
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_abort(dut):
    """ABORT while an UPDATE writes its rows: it ends on an entry boundary, entries 0 to j-1 as in a full run and
    j to k-1 with no row, k - j <= 9, every write answered before the record. The queue resumes and a forward job
    reads the rows as written. Then a queue reset in mid-UPDATE, which must write the record before it ends."""
    env, trainer = await start(dut, 318, lookups=False)
    table = await trainer.table(27, 400, 16, stride=68)
    grad = trainer.gradients(16, 16)
    tags = tag_counter(0x1200)
    env.hbm.set_latency(100, 200)
    for round_number, writes in enumerate((5, 60)):
        rows = some_rows(env, table, 200)
        lists = [[env.rng.choice([16, 17] + list(range(16))) for _ in range(env.rng.randint(0, 3))] for _ in rows]
        job = await trainer.submit(0, trainer.make_update(27, rows, lists, (*grad, 16), next(tags), skip=1),
                                   early=(Status.ABORTED, Reason.ABORTED))
        await wait_until(env, lambda: len(job.writes) >= writes, 100_000, f"{writes} row writes", poll=2)
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
        await env.check()
        record = job.record
        dut._log.info(f"round {round_number}: abort after {writes} row writes, ENTRIES_OUT {record.bags_out}, "
                      f"ROWS_NOT_WRITTEN {record.bags_poisoned}, status {Status(record.status).name}")
        trainer.resync()
        await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
        await env.submit(0, env.make_job(27, [[r] for r in rows[:50]], next(tags), dest=1))
        await env.check()

    # A queue reset ends the UPDATE the same way and completes only after its record
    rows = some_rows(env, table, 200)
    job = await trainer.submit(0, trainer.make_update(27, rows, contributions(env, 200, 16), (*grad, 16), next(tags)),
                               early=(Status.ABORTED, Reason.ABORTED))
    await wait_until(env, lambda: len(job.writes) >= 20, 100_000, "20 row writes", poll=2)
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
    for _ in range(5_000):
        if not await env.qread(0, regs.QSTATUS) & regs.QSTATUS_RESETTING:
            break
    else:
        env.fail("queue 0 still RESETTING after 5,000 reads of QSTATUS")
    if job.record is None:
        env.fail("the queue reset ended before the UPDATE's completion record was written")
    env.scoreboard.drop_waiting(0)
    env.queues[0].update(tail=0, consumed=0)
    await env.check()
    trainer.resync()
    await env.submit(0, env.make_job(27, [[r] for r in rows[:50]], next(tags), dest=1))
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_retired_write_marks_table_bad(dut):
    """A row write whose response is held past the output watchdog: ERROR with OUT_TIMEOUT and ROW_BAG, the table
    marked bad, and the response released afterwards counted as late."""
    env, trainer = await start(dut, 319)
    await env.write(regs.WDOG_OUT, 64)
    table = await trainer.table(28, 16, 8, stride=64)
    grad = trainer.gradients(4, 8)
    tags = tag_counter(0x1300)
    env.out_write.faults.append(Fault(table.row_address(9), table.row_address(9) + 36, hold=True))
    await trainer.submit(0, trainer.make_update(28, [3, 9, 10], [[0], [1], [2]], (*grad, 4), next(tags)),
                         write_failures={1: Reason.OUT_TIMEOUT})
    await wait_until(env, lambda: len(env.out_write.faulted) == 1, 20_000, "the held row write")
    env.scoreboard.retired_writes.add(env.out_write.faulted[0][0])
    await env.wait_jobs()
    bad = await env.read(regs.TD_BAD_LO)
    if bad != 1 << 28:
        env.fail(f"TD_BAD_LO reads {bad:#x} after the retired row write, expected {1 << 28:#x}")
    if env.out_write.responder.release() != 1:
        env.fail("the held row write response was not waiting")
    await env.idle(100)
    env.expected_late = (1, 1)
    await trainer.submit(0, trainer.make_update(28, [4], [[3]], (*grad, 4), next(tags)))
    await finish(env, trainer)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_update_buffer_ecc(dut):
    """A single-bit error in the update buffer is corrected and counted once. A double error in the first beat
    written there, one of entry 0's, gives one ACC_ECC (ROW_BAG set when the beat is of W(0)), entry 0 writes no
    row and the others run."""
    env, trainer = await start(dut, 320)
    table = await trainer.table(29, 16, 16, stride=68)
    grad = trainer.gradients(4, 16)
    tags = tag_counter(0x1400)
    ram = 9
    await env.write(regs.ECC_INJECT, ram | (6 << 16) | (1 << 31))
    await trainer.submit(0, trainer.make_update(29, [1, 2, 3], [[0], [1, 2], [3]], (*grad, 4), next(tags)))
    env.expected_ecc[ram] = (1, 0, 0)
    env.exact_single.add(ram)
    await env.check()

    await env.write(regs.ECC_INJECT, ram | (1 << 8) | (6 << 16) | (1 << 31))
    desc = trainer.make_update(29, [4, 7, 8], [[0], [1, 2], []], (*grad, 4), next(tags), weights=True)
    job = await trainer.submit_either(0, desc, [{0: {"grad_buffer"}}, {0: {"row_buffer"}}])
    env.expected_ecc[ram] = (1, 1, 1)
    await env.check()
    dut._log.info(f"the double error was found with ROW_BAG {job.record.row_bag}")
    if await env.read(regs.ECC_INJECT) >> 31:
        env.fail("ECC_INJECT is still armed after the UPDATE")
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_three_queues_at_once(dut):
    """Three UPDATEs rung together in three queues, two on disjoint rows of one table and one on another table:
    whatever the dispatch order, they run one at a time, each writing nothing until the one before has every row
    write answered."""
    env, trainer = await start(dut, 321, queues=(0, 1, 2))
    table = await trainer.table(30, 120, 8)
    other = await trainer.table(31, 40, 32, stride=132)
    grad = trainer.gradients(8, 32)
    tags = tag_counter(0x1500)
    env.out_write.latency = 60
    rows = list(range(120))
    env.rng.shuffle(rows)
    jobs = []
    for queue, number, chosen in ((0, 30, sorted(rows[:50])), (1, 30, sorted(rows[50:])),
                                  (2, 31, some_rows(env, other, 30))):
        desc = trainer.make_update(number, chosen, contributions(env, len(chosen), 8), (*grad, 8), next(tags))
        jobs.append(await trainer.submit(queue, desc, ring=False))
    await env.ring_doorbells()
    await env.wait_jobs()
    spans = sorted((min(t for t, _, _ in job.writes), max([t for t, _, _ in job.writes] + job.bresp_times), job.label)
                   for job in jobs)
    for (_, end, label), (start_next, _, label_next) in zip(spans, spans[1:]):
        if start_next < end:
            env.fail(f"{label_next} wrote a row at {start_next} ns before {label} had every row write answered "
                     f"({end} ns)")
    dut._log.info("UPDATEs in the order " + ", ".join(label for _, _, label in spans))
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_backpressure(dut):
    """UPDATEs of D = 4, 36 and 132 with random stalls on every channel the bench drives and random read latency,
    beside forward jobs of the same tables in another queue once each UPDATE has completed."""
    env, trainer = await start(dut, 322, queues=(0, 1))
    env.set_backpressure(0.3)
    env.hbm.set_latency(10, 150)
    tags = tag_counter(0x1600)
    for number, dim, stride in ((32, 4, 20), (33, 36, 148), (34, 132, 532)):
        table = await trainer.table(number, 48, dim, stride=stride)
        grad = trainer.gradients(12, dim)
        rows = some_rows(env, table, 30)
        update = await trainer.submit(0, trainer.make_update(number, rows, contributions(env, 30, 12, empty=0.1),
                                                             (*grad, 12), next(tags), weights=dim == 36,
                                                             idx64=dim == 132))
        await wait_until(env, lambda: update.record is not None, 100_000, "the UPDATE's completion record")
        await env.submit(1, env.make_job(number, [rows[k:k + 3] for k in range(0, 30, 3)], next(tags),
                                         dest=number % 2))
    await finish(env, trainer)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_update_random(dut):
    """Random UPDATEs and forward jobs on four tables, each table's jobs in a queue of its own so that their order
    is fixed, rung together: random D, STRIDE, widths, pooling, SKIP, out-of-range and empty lists. SEED picks
    the draw."""
    # cocotb's seed of a running test follows SEED and the test's name
    draw = 322 + cocotb.RANDOM_SEED
    dut._log.info(f"random draw {draw}")
    env, trainer = await start(dut, draw, queues=(0, 1, 2, 3), max_cycles=400_000)
    rng = env.rng
    env.hbm.set_latency(20, 120)
    tags = tag_counter(0x1700)
    shapes = []
    for queue in range(4):
        dim = 4 * rng.randint(1, 40)
        stride = 4 * dim + 4 + 4 * rng.choice([0, 0, 1, 7, 15])
        rows = rng.randint(20, 120)
        table = await trainer.table(40 + queue, rows, dim, stride=stride, offset=rng.choice([0, 4, 60]))
        grad_rows = rng.randint(1, 24)
        grad = trainer.gradients(grad_rows, dim, stride=4 * dim + 4 * rng.randint(0, 4))
        shapes.append((queue, table, grad, grad_rows))
    for _ in range(3):
        for queue, table, grad, grad_rows in shapes:
            number = 40 + queue
            if rng.random() < 0.5:
                bags = [[rng.randrange(table.last_row + 1) for _ in range(rng.randint(0, 4))] for _ in range(8)]
                await env.submit(queue, env.make_job(number, bags, next(tags), dest=rng.randint(0, 1)), ring=False)
            entries = rng.randint(0, min(40, table.last_row + 1))
            lists = [[rng.randrange(-2, grad_rows + 2) for _ in range(rng.choice([0, 1, 1, 2, 5]))]
                     for _ in range(entries)]
            desc = trainer.make_update(number, some_rows(env, table, entries), lists, (*grad, grad_rows),
                                       next(tags), weights=True if rng.random() < 0.5 else None,
                                       idx64=rng.randint(0, 1), skip=rng.randint(0, 1))
            await trainer.submit(queue, desc, ring=False)
    await env.ring_doorbells()
    await finish(env, trainer)
