"""UPDATE jobs against the model: every row written, every record and count, and the jobs around them."""

import cocotb

from nh_model import Fmt, Reason, TableDesc
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.env import Env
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


async def start(dut, seed, queues=(0,), max_cycles=200_000):
    """A bench with the queues set up. CACHE_HIT + CACHE_MISS of every queue is checked against the sectors of
    G(u) and W(u) from here on."""
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in queues:
        await env.setup_queue(queue)
    await env.count_lookups()
    return env, Trainer(env)


async def finish(env, trainer):
    await env.finish()
    trainer.check_tables()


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
    await trainer.submit(0, trainer.make_update(4, rows, contributions(env, 14, 6), (*grad, 6), next(tags)),
                         ring=False)
    after = env.make_job(4, bags, next(tags))
    await env.submit(0, after, ring=False)
    await env.ring_doorbells()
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
        # The next entry runs
        await trainer.submit(0, trainer.make_update(7, some_rows(env, table, 3), [[0], [1], [2, 3]], (*grad, 4),
                                                    next(tags)))
    # GRAD + B x GRAD_STRIDE exactly at 2^48 passes
    desc = trainer.make_update(7, [2], [[]], ((1 << 48) - 2 * 32, 32, 2), next(tags))
    await trainer.submit(0, desc)
    await finish(env, trainer)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_malformed_rows(dut):
    """ROWS equal, decreasing, past LAST_ROW and negative, int32 and int64, and malformed offsets at, before and
    after the bad row: REJECTED with the lower position, no row written, and the next entry runs."""
    env, trainer = await start(dut, 313)
    table = await trainer.table(12, 40, 4)
    grad = trainer.gradients(4, 4)
    tags = tag_counter(0xD00)
    lists = [[0], [1], [2], [3], [0, 1]]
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
            await trainer.submit(0, trainer.make_update(12, some_rows(env, table, 5), lists, (*grad, 4),
                                                        next(tags), idx64=idx64))
    await finish(env, trainer)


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
