"""FP8 E4M3 and E5M2 rows at the top level, against the reference model."""

import cocotb

from nh_model import ADDR_LIMIT, Fmt, OutFmt, Pool, TableDesc, sectors
from nhtb import perf, regs
from nhtb.env import Env

FP8 = (Fmt.FP8_E4M3, Fmt.FP8_E5M2)
DIMS = (4, 12, 128, 512)

# Codes by kind: +-0, subnormals, the largest, NaN and (E5M2) infinity
SPECIALS = {
    Fmt.FP8_E4M3: [0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x04, 0x7E, 0xFE, 0x7F, 0xFF, 0x38, 0xB8, 0x08],
    Fmt.FP8_E5M2: [0x00, 0x80, 0x01, 0x81, 0x03, 0x83, 0x02, 0x7B, 0xFB, 0x7C, 0xFC, 0x7D, 0x7E, 0x7F, 0xFD,
                   0xFE, 0xFF, 0x3C, 0xBC, 0x04],
}
WEIGHTS = [0x3F800000, 0xBF800000, 0x40490FDB, 0x3E800000, 0x00000000, 0x80000000, 0x00000001, 0x7F7FFFFF]


def tag_counter(start):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


def random_bags(rng, count, rows, longest=8, empty=0.1):
    return [[] if rng.random() < empty else [rng.randrange(rows) for _ in range(rng.randint(1, longest))]
            for _ in range(count)]


def special_fill(fmt, dim, shift=0):
    """Rows that go through the special codes of the format, in a different order per row."""
    codes = SPECIALS[fmt]

    def fill(row):
        return bytes(codes[(row * 5 + k * 3 + shift) % len(codes)] for k in range(dim))
    return fill


def weights_for(env, bags, specials=False):
    count = sum(len(bag) for bag in bags)
    if specials:
        return [env.rng.choice(WEIGHTS) for _ in range(count)]
    return [((env.rng.getrandbits(1) << 31) | (env.rng.randint(118, 130) << 23) | env.rng.getrandbits(23))
            for _ in range(count)]


async def setup_queues(env, queues, weight=1):
    for queue in queues:
        await env.setup_queue(queue, 6, weight=weight)


def fp8_seen_line(env):
    return ", ".join(f"{fmt.name} {name} {count}" for (fmt, name), count in sorted(env.fp8_seen.items()))


# Pooling and output

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_fp8_pool_modes_and_formats(dut):
    """Both FP8 formats, D = 4, 12, 128 and 512, under every pooling mode and output format."""
    env = await Env.create(dut, seed=81, max_cycles=600_000, backpressure=0.1)
    env.hbm.set_latency(10, 120)
    await setup_queues(env, range(8))
    tables = []
    for fmt in FP8:
        for dim in DIMS:
            number = len(tables)
            stride = dim + 4 * env.rng.choice([0, 1, 3, 16])
            await env.write_table(number, env.new_table(32, dim, fmt, stride=stride))
            tables.append(number)
    tags = tag_counter(0x800)
    number = 0
    for table in tables:
        for pool in Pool:
            for out_fmt in OutFmt:
                bags = random_bags(env.rng, env.rng.randint(1, 4), 32, longest=6)
                weights = weights_for(env, bags) if pool == Pool.WSUM else None
                desc = env.make_job(table, bags, next(tags), pool=pool, out_fmt=out_fmt, dest=number % 2,
                                    idx64=(number // 2) % 2, weights=weights)
                await env.submit(number % 8, desc)
                number += 1
        await env.check()
    await env.finish()
    dut._log.info(f"{number} FP8 jobs; elements {fp8_seen_line(env)}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fp8_special_values(dut):
    """Rows of NaN, infinity (E5M2), -0, subnormals and the largest values under sum and max, and the others."""
    env = await Env.create(dut, seed=82, max_cycles=300_000)
    await setup_queues(env, range(2))
    for number, fmt in enumerate(FP8):
        await env.write_table(2 * number, env.new_table(24, 16, fmt, fill=special_fill(fmt, 16)))
        # D = 128 so that one row of specials spans the FP32 lanes of several beats
        await env.write_table(2 * number + 1, env.new_table(8, 128, fmt, stride=132,
                                                            fill=special_fill(fmt, 128, shift=1)))

    # Rows of one code each, so a bag gives NaN + x, inf - inf, max of -0 and +0, and the largest summed
    rows = {}
    for number, fmt in enumerate(FP8):
        codes = SPECIALS[fmt]
        table = env.new_table(len(codes), 8, fmt, fill=lambda row, codes=codes: bytes([codes[row]]) * 8)
        await env.write_table(4 + number, table)
        rows[fmt] = {code: row for row, code in enumerate(codes)}

    tags = tag_counter(0x900)
    count = 0
    for number in range(4):
        for pool in (Pool.SUM, Pool.MAX):
            for out_fmt in OutFmt:
                bags = random_bags(env.rng, 4, 24 if number % 2 == 0 else 8, longest=6, empty=0.0)
                await env.submit(count % 2, env.make_job(number, bags, next(tags), pool=pool, out_fmt=out_fmt,
                                                         dest=count % 2))
                count += 1
        for pool in (Pool.WSUM, Pool.MEAN):
            bags = random_bags(env.rng, 3, 24 if number % 2 == 0 else 8, longest=5, empty=0.0)
            weights = weights_for(env, bags, specials=True) if pool == Pool.WSUM else None
            await env.submit(count % 2, env.make_job(number, bags, next(tags), pool=pool, weights=weights,
                                                     dest=count % 2))
            count += 1
        await env.check()

    for number, fmt in enumerate(FP8):
        row = rows[fmt]
        largest, nan = (0x7E, 0x7F) if fmt == Fmt.FP8_E4M3 else (0x7B, 0x7D)
        zero, negative_zero, largest, negative_largest, nan = (row[0x00], row[0x80], row[largest],
                                                               row[largest | 0x80], row[nan])
        bags = [[negative_zero], [negative_zero, zero], [zero, negative_zero], [largest] * 40,
                [negative_largest] * 3, [nan, largest], [largest, nan], [nan], [row[0x01]] * 7,
                [row[0x81], row[0x01]], [negative_largest, largest]]
        if fmt == Fmt.FP8_E5M2:
            bags += [[row[0x7C]], [row[0x7C], row[0xFC]], [row[0xFC], nan], [row[0x7C], largest], [row[0xFC]] * 2]
        for pool in (Pool.SUM, Pool.MAX, Pool.MEAN):
            for out_fmt in OutFmt:
                await env.submit(number, env.make_job(4 + number, bags, next(tags), pool=pool, out_fmt=out_fmt,
                                                      dest=out_fmt % 2))
    await env.finish()
    missing = [f"{fmt.name} {name}" for fmt in FP8 for name in ("zero", "subnormal", "normal", "largest", "nan")
               + (("infinity",) if fmt == Fmt.FP8_E5M2 else ()) if not env.fp8_seen[(fmt, name)]]
    dut._log.info(f"elements {fp8_seen_line(env)}")
    if missing:
        env.fail(f"no checked job pooled {missing}")


# Addresses

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fp8_rows_across_sectors_and_4k(dut):
    """FP8 rows at unaligned starts that straddle sectors and a 4 KiB boundary, under sum and max."""
    env = await Env.create(dut, seed=83, max_cycles=300_000)
    await setup_queues(env, range(2))
    page = env.alloc(16 * 4096, 4096)
    tables = []
    for fmt in FP8:
        for dim, gap in ((128, 20), (512, 4), (12, 8), (4, 4)):
            # Row 1 starts gap bytes before a page boundary, and the stride keeps later rows unaligned
            stride = dim + 4 * env.rng.choice([1, 3, 5])
            number = len(tables)
            base = page + 4096 * (number + 1) - gap - stride
            await env.write_table(number, env.new_table(12, dim, fmt, stride=stride, base=base))
            tables.append(number)
        # Unaligned base, row starts on every multiple of 4 within a sector
        number = len(tables)
        await env.write_table(number, env.new_table(48, 60, fmt, stride=68, base=env.alloc(48 * 68, 64, 36)))
        tables.append(number)
    tags = tag_counter(0xA00)
    touched = set()
    for number in tables:
        table = env.tables[number]
        for pool in (Pool.SUM, Pool.MAX):
            bags = [[1], [1, 0, 2], [3, 1]] + random_bags(env.rng, 3, table.last_row + 1, longest=6, empty=0.0)
            for index in {index for bag in bags for index in bag}:
                touched.update(sectors(table.row_address(index), table.row_size))
            desc = env.make_job(number, bags, next(tags), pool=pool, dest=number % 2)
            if number % 2 == 0:
                # Output rows across a page boundary too
                desc.out_base = env.alloc(4096 * 4, 4096, 4096 - 100)
                desc.out_stride = 4 * table.dim + 4
                env.output_area(desc, table)
            await env.submit(number % 2, desc)
    await env.finish()

    # A row of D bytes is read as the sectors it touches and no others
    read = {read.address // 64 for read in env.hbm.log}
    if read != touched:
        env.fail(f"{len(read - touched)} sectors read outside the rows, first "
                 f"{[hex(s) for s in sorted(read - touched)[:4]]}, and {len(touched - read)} sectors of rows not read")
    if not any((sector + 1) % 64 == 0 and sector + 1 in read for sector in read):
        env.fail("no row read took the last sector of a page and the first of the next")


# Mixed traffic

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_fp8_mixed_with_other_formats(dut):
    """FP8 jobs between INT8, INT4 and FP32 jobs, in one queue with one doorbell and across eight queues."""
    env = await Env.create(dut, seed=84, max_cycles=600_000, backpressure=0.1)
    env.hbm.set_latency(10, 100)
    await setup_queues(env, range(8), weight=2)
    formats = [(Fmt.FP8_E4M3, 128), (Fmt.INT8, 128), (Fmt.FP8_E5M2, 64), (Fmt.INT4, 128), (Fmt.FP32, 64),
               (Fmt.FP8_E4M3, 12), (Fmt.FP8_E5M2, 512), (Fmt.INT8, 12)]
    for number, (fmt, dim) in enumerate(formats):
        size = TableDesc(fmt=fmt, dim=dim).row_size
        await env.write_table(number, env.new_table(32, dim, fmt, stride=size + 4 * env.rng.choice([0, 1, 2])))
    tags = tag_counter(0xB00)

    # One queue, one doorbell, the formats alternating job by job
    for _ in range(2):
        for number in range(len(formats)):
            pool = env.rng.choice(list(Pool))
            bags = random_bags(env.rng, env.rng.randint(1, 4), 32, longest=6)
            weights = weights_for(env, bags) if pool == Pool.WSUM else None
            desc = env.make_job(number, bags, next(tags), pool=pool, out_fmt=env.rng.choice(list(OutFmt)),
                                dest=env.rng.getrandbits(1), weights=weights)
            await env.submit(0, desc, ring=False)
    await env.ring_doorbells()
    await env.check()

    # Eight queues, each with its own mix, rung together
    for round_number in range(3):
        for queue in range(8):
            for _ in range(2):
                number = env.rng.randrange(len(formats))
                pool = env.rng.choice(list(Pool))
                bags = random_bags(env.rng, env.rng.randint(1, 4), 32, longest=6)
                weights = weights_for(env, bags) if pool == Pool.WSUM else None
                desc = env.make_job(number, bags, next(tags), pool=pool, out_fmt=env.rng.choice(list(OutFmt)),
                                    dest=env.rng.getrandbits(1), idx64=env.rng.getrandbits(1), weights=weights)
                await env.submit(queue, desc, ring=False)
        await env.ring_doorbells()
        await env.check()
    await env.finish()


# Table commit

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fp8_table_commit(dut):
    """Formats 5 and 6 commit with a row of D bytes, STRIDE below D and an end past 2^48 are refused, 7 is too."""
    env = await Env.create(dut, seed=85, max_cycles=200_000)
    await setup_queues(env, range(1))
    tags = tag_counter(0xC00)
    top = ADDR_LIMIT
    widest = 0xFFFC * 0xFFFF_FFFF

    def low(last_row, stride, dim, fmt):
        base = env.alloc(last_row * stride + max(stride, dim), 64, 4 * env.rng.randrange(16))
        return TableDesc(base=base, last_row=last_row, stride=stride, dim=dim, fmt=fmt)

    # (descriptor, valid)
    cases = []
    for fmt in FP8:
        cases += [
            (low(99, 64, 64, fmt), True),
            (low(99, 4, 4, fmt), True),
            (low(0, 512, 512, fmt), True),
            (low(20, 12, 12, fmt), True),
            (low(99, 60, 64, fmt), False),
            (low(9, 508, 512, fmt), False),
            (low(9, 8, 12, fmt), False),
            (TableDesc(base=top - 99 * 128 - 128, last_row=99, stride=128, dim=128, fmt=fmt), True),
            (TableDesc(base=top - 99 * 128 - 124, last_row=99, stride=128, dim=128, fmt=fmt), False),
            (TableDesc(base=top - 512, last_row=0, stride=512, dim=512, fmt=fmt), True),
            (TableDesc(base=top - 508, last_row=0, stride=512, dim=512, fmt=fmt), False),
            (TableDesc(base=top - widest - 4, last_row=0xFFFF_FFFF, stride=0xFFFC, dim=4, fmt=fmt), True),
            (TableDesc(base=top - widest, last_row=0xFFFF_FFFF, stride=0xFFFC, dim=4, fmt=fmt), False),
        ]
    cases += [(low(99, 64, 64, 7), False), (low(99, 512, 128, 7), False)]
    for number, (table, valid) in enumerate(cases):
        if table.is_valid() != valid:
            env.fail(f"the model takes case {number} ({table}) as {'valid' if table.is_valid() else 'invalid'}")
        # write_table compares TD_COMMIT and the valid bit with the model
        await env.write_table(number, table)
        fmt = (await env.read(regs.TD_CFG)) >> 28
        if fmt != table.fmt:
            env.fail(f"TD_CFG FORMAT reads {fmt} after staging {table.fmt}")

    # The tables at the top share their last rows, so every row is written before the first job
    jobs = []
    for number, (table, valid) in enumerate(cases):
        bags = [[0]]
        if valid:
            for row in (0, table.last_row):
                env.mem.write(table.row_address(row), env.random_row(table.fmt, table.dim))
            bags = [[table.last_row, 0], [table.last_row]]
        jobs.append((number, bags))
    # A valid table reads its first and last rows, an invalid one is rejected
    for number, bags in jobs:
        await env.submit(0, env.make_job(number, bags, next(tags), pool=Pool.SUM if number % 2 else Pool.MAX,
                                         dest=number % 2, idx64=1))
    await env.submit(0, env.make_job(0, [[1, 2]], next(tags)))
    await env.finish()


# Performance

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_lane_occupancy_fp8(dut):
    """FP8 E4M3, D = 128, bags of 40, all hits, 200 bags, stream output: lanes busy at least 85% of the cycles."""
    env = await Env.create(dut, seed=86, max_cycles=400_000)
    await setup_queues(env, range(1))
    table = env.new_table(400, 128, Fmt.FP8_E4M3, stride=128, base=env.alloc(400 * 128, 64))
    await env.write_table(0, table)
    bags = [[env.rng.randrange(400) for _ in range(40)] for _ in range(200)]
    occupancy = await perf.lane_occupancy(env, 0, bags, 128, tag_counter(0xD00), "lane_occupancy_fp8",
                                          "test_perf_lane_occupancy_fp8")
    if occupancy < 0.85:
        env.fail(f"lane occupancy {100 * occupancy:.1f}% is below the 85% target")
