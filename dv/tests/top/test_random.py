"""Constrained-random jobs on all eight queues, every mode and format, against the reference model."""

import hashlib
import random
import time
from contextlib import contextmanager

import cocotb

from nh_model import Fmt, OutFmt, Pool, Reason, TableDesc
from nhtb import regs
from nhtb.env import Env
from nhtb.hbm import DECERR, SLVERR
from nhtb.prefetch import Hints, make_prefetch
from nhtb.resources import check_idle_resources

# Row read watchdog. The floor is 64, and the limit must stay well above the
# slowest answer of the memory model under backpressure, or an answered read
# could time out where the model expects data.
ROW_WATCHDOG = 1024
SLOWEST_ANSWER = 900

LATENCY = (10, 100)
BATCHES = 3
# Error records per batch, below the 32 the log holds, so none is dropped
RECORD_BUDGET = 28

FP32_SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFF800001, 0x00000001, 0x807FFFFF,
                 0x7F7FFFFF, 0x3F800000]
HALF_SPECIALS = {Fmt.FP16: [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E01, 0x0001, 0x83FF, 0x7BFF],
                 Fmt.BF16: [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC1, 0x0001, 0x807F, 0x7F7F]}
FP8_SPECIALS = {Fmt.FP8_E4M3: [0x00, 0x80, 0x7F, 0xFF, 0x01, 0x87, 0x7E, 0xFE],
                Fmt.FP8_E5M2: [0x00, 0x80, 0x7C, 0xFC, 0x7D, 0xFF, 0x01, 0x83, 0x7B, 0xFB]}
# Seeds that draw the FP8 formats with the others
FP8_SEEDS = (4, 5)
WEIGHT_SPECIALS = [0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x00000001]

# Generators of the draws, each seeded from the test's seed. The environment's
# own generator is left to the latency and stall models, whose draws follow the
# engine's timing, so that a seed draws the same run whatever the timing.
TABLES_SEED = 0x5EED_3000
JOBS_SEED = 0x5EED_4000
WAYS_SEED = 0x5EED_0000
# PREFETCH commands, at most one per queue and batch, so that none drops another
PREFETCH_SEED = 0x5EED_1000
PREFETCH_CHANCE = 0.4
# Jobs of mostly short bags, with every choice of their own
SHORT_SEED = 0x5EED_2000
SHORT_CHANCE = 0.2


def random_ways(seed):
    """A CACHE_WAYS value per queue: one queue with none, one with all, the rest at random."""
    rng = random.Random(WAYS_SEED + seed)
    ways = [rng.getrandbits(8) for _ in range(8)]
    none, every = rng.sample(range(8), 2)
    ways[none] = 0
    ways[every] = 0xFF
    return ways


@contextmanager
def lend(env, rng):
    """Let Env's helpers draw from rng for calls that never wait.

    Env places arrays and fills rows from env.rng, which the control read
    model also draws its latencies from, so nothing inside may wait.
    """
    own = env.rng
    env.rng = rng
    try:
        yield
    finally:
        env.rng = own


def special_row(env, rng, fmt, dim):
    """A random row with a few special values among its elements."""
    data = bytearray(env.random_row(fmt, dim))
    if fmt == Fmt.FP32:
        for k in range(dim):
            if rng.random() < 0.02:
                data[4 * k:4 * k + 4] = rng.choice(FP32_SPECIALS).to_bytes(4, "little")
    elif fmt in HALF_SPECIALS:
        for k in range(dim):
            if rng.random() < 0.02:
                data[2 * k:2 * k + 2] = rng.choice(HALF_SPECIALS[fmt]).to_bytes(2, "little")
    elif fmt in FP8_SPECIALS:
        for k in range(dim):
            if rng.random() < 0.02:
                data[k] = rng.choice(FP8_SPECIALS[fmt])
    return bytes(data)


def deck(rng, values):
    """Endless draws that go through every value before any repeats."""
    while True:
        order = list(values)
        rng.shuffle(order)
        yield from order


async def random_tables(env, rng, kinds):
    """Two tables of each row format, one with D = 4 and one with D = 512; returns their faulty rows by reason."""
    formats = list(kinds) * 2
    rng.shuffle(formats)
    dims = [4, 512] + [4 * rng.randint(1, 128) for _ in range(len(formats) - 2)]
    faulty = {}
    for number, (fmt, dim) in enumerate(zip(formats, dims)):
        size = TableDesc(fmt=fmt, dim=dim).row_size
        stride = size + 4 * rng.choice([0, 0, 1, 3, 16])
        rows = rng.randint(24, 48)
        with lend(env, rng):
            table = env.new_table(rows, dim, fmt, stride=stride,
                                  fill=lambda row, f=fmt, d=dim: special_row(env, rng, f, d))
        await env.write_table(number, table)

        # One sector answers SLVERR or DECERR, and in every other table another is never answered
        error_row = rng.randrange(rows)
        first, last = table.row_address(error_row) // 64, (table.row_address(error_row) + size - 1) // 64
        sector = rng.randint(first, last)
        kind = SLVERR if number % 4 < 2 else DECERR
        env.hbm.errors[sector] = kind
        env.model.row_faults[sector] = Reason.ROW_SLVERR if kind == SLVERR else Reason.ROW_DECERR
        if number % 2 == 0:
            for _ in range(8):
                lost = table.row_address(rng.randrange(rows)) // 64
                if lost not in env.model.row_faults:
                    env.hbm.drops[lost] = 1 << 30
                    env.model.row_faults[lost] = Reason.ROW_TIMEOUT
                    break
        faulty[number] = {}
        for row in range(rows):
            reason = env.model.row_fault(table, row)
            if reason is not None:
                faulty[number].setdefault(reason, []).append(row)
    return faulty


def out_of_range(rng, table, idx64):
    last = table.last_row
    values = [-1, last + 1, last + rng.randint(2, 1000), (1 << 31) - 1, -(1 << 31), -rng.randint(2, 1 << 20)]
    if idx64:
        values += [1 << 32, (1 << 32) + rng.randrange(last + 1), (1 << 63) - 1, -(1 << 63), -(1 << 40)]
    return rng.choice(values)


def random_bags(rng, table, faulty, idx64, fault_rate, forced):
    """Bags of healthy rows, with out-of-range indices and faulty rows at fault_rate and where forced."""
    bad_rows = [row for rows in faulty.values() for row in rows]
    healthy = [row for row in range(table.last_row + 1) if row not in bad_rows]
    bags = []
    for _ in range(rng.randint(1, 5)):
        if rng.random() < 0.1:
            bags.append([])
            continue
        bag = [rng.choice(healthy) for _ in range(rng.randint(1, 6))]
        if forced in ("poison", "skip") or rng.random() < fault_rate:
            bag[rng.randrange(len(bag))] = out_of_range(rng, table, idx64)
            # A forced row fault stays for the insert below
            if forced in ("poison", "skip"):
                forced = None
        rows = faulty.get(forced, bad_rows)
        if rows and (forced or rng.random() < fault_rate):
            bag.insert(rng.randrange(len(bag) + 1), rng.choice(rows))
            forced = None
        bags.append(bag)
    if forced:
        bags.append([rng.choice(faulty[forced]) if forced in faulty else out_of_range(rng, table, idx64)])
    return bags


def short_bags(rng, table, faulty, idx64, fault_rate):
    """Mostly one-index bags, some of two or three, a few empty and now and then one of 40."""
    bad_rows = [row for rows in faulty.values() for row in rows]
    healthy = [row for row in range(table.last_row + 1) if row not in bad_rows]
    bags = []
    for _ in range(rng.randint(8, 24)):
        draw = rng.random()
        length = 0 if draw < 0.05 else 40 if draw < 0.07 else 1 if draw < 0.8 else rng.choice([2, 3])
        bag = [rng.choice(healthy) for _ in range(length)]
        # Faults are rarer per bag than in the other jobs, which have a few bags each
        if bag and rng.random() < fault_rate / 6:
            bad = rng.choice(bad_rows) if bad_rows and rng.random() < 0.5 else out_of_range(rng, table, idx64)
            bag[rng.randrange(len(bag))] = bad
        bags.append(bag)
    return bags


def as_delta(rng, bags, code_w):
    """Bases and codes that decode to the bags' indices modulo 2^32, in codes of CODE_W or wider."""
    rows = [[index % (1 << 32) for index in bag] for bag in bags]
    for width in range(code_w, 3):
        half = 1 << (8 << width) - 1
        bases, codes = [], []
        for bag in rows:
            previous = (bag[0] - rng.randint(-half, half - 1)) % (1 << 32) if bag else rng.getrandbits(32)
            bases.append(previous)
            steps = []
            for row in bag:
                step = (row - previous) % (1 << 32)
                steps.append(step - (1 << 32) if step >= 1 << 31 else step)
                previous = row
            codes.append(steps)
        if all(-half <= step < half for steps in codes for step in steps):
            return bases, codes, width
    raise AssertionError("32-bit codes reach every row")


def random_weights(rng, count):
    return [rng.choice(WEIGHT_SPECIALS) if rng.random() < 0.05 else
            ((rng.getrandbits(1) << 31) | (rng.randint(118, 130) << 23) | rng.getrandbits(23))
            for _ in range(count)]


def random_prefetch(env, rng, faulty, tag):
    """A PREFETCH of healthy rows of a random table, some out of range, now and then of COUNT 0."""
    number = rng.randrange(len(faulty))
    table = env.tables[number]
    idx64 = rng.getrandbits(1)
    bad_rows = {row for rows in faulty[number].values() for row in rows}
    healthy = [row for row in range(table.last_row + 1) if row not in bad_rows]
    count = 0 if rng.random() < 0.05 else rng.randint(1, 24)
    rows = [out_of_range(rng, table, idx64) if rng.random() < 0.1 else rng.choice(healthy) for _ in range(count)]
    return make_prefetch(env, number, rows, tag, idx64=idx64, shift=rng.choice([0, 8, 24, 32]))


class JobMaker:
    """Draws jobs so that every choice comes round within a few jobs."""

    def __init__(self, env, rng, faulty, seed):
        self.env = env
        self.rng = rng
        self.faulty = faulty
        self.short_rng = random.Random(SHORT_SEED + seed)
        self.shorts = 0
        self.tables = deck(rng, range(len(faulty)))
        self.pools = deck(rng, list(Pool))
        self.outs = deck(rng, list(OutFmt))
        self.dests = deck(rng, [0, 1])
        self.widths = deck(rng, [0, 1, 0, 1, 1])
        self.skips = deck(rng, [0, 1])
        # Half the jobs without a forced fault carry delta codes of each width
        self.codes = deck(rng, [None, None, None, 0, 1, 2])
        # Faults every run must see, placed in the first jobs
        self.forced = ["poison", Reason.ROW_SLVERR, "skip", Reason.ROW_DECERR, Reason.ROW_TIMEOUT]

    def job(self, tag, fault_rate):
        env, rng = self.env, self.rng
        pool, idx64, skip = next(self.pools), next(self.widths), next(self.skips)
        forced = self.forced[0] if self.forced and fault_rate else None
        if forced in ("poison", "skip"):
            skip = int(forced == "skip")
        number = next(self.tables)
        if forced not in (None, "poison", "skip"):
            number = rng.choice([n for n in range(len(self.faulty)) if forced in self.faulty[n]])
        table = env.tables[number]
        bags = random_bags(rng, table, self.faulty[number], idx64, fault_rate, forced)
        # A short-bag job replaces the bags drawn, so the other jobs draw the same whether it is short or not
        short = forced is None and self.short_rng.random() < SHORT_CHANCE
        draws = self.short_rng if short else rng
        if short:
            bags = short_bags(draws, table, self.faulty[number], idx64, fault_rate)
        weights = None
        if pool == Pool.WSUM or rng.random() < 0.25:
            weights = random_weights(draws, sum(len(bag) for bag in bags))
        delta = {}
        code_w = next(self.codes)
        if code_w is not None and forced is None:
            bases, bags, code_w = as_delta(draws, bags, code_w)
            delta = dict(bases=bases, code_w=code_w)
        with lend(env, rng):
            desc = env.make_job(number, bags, tag, pool=pool, out_fmt=next(self.outs), dest=next(self.dests),
                                idx64=idx64, skip=skip, weights=weights, **delta)
        return desc, forced, short

    def used(self, forced, result):
        """Take a forced fault off the list once the job's expected records hold it."""
        reason = {"poison": Reason.INDEX_OOR, "skip": Reason.INDEX_SKIPPED}.get(forced, forced)
        if (forced is not None and self.forced and self.forced[0] == forced
                and any(record.reason == reason for record in result.errors)):
            self.forced.pop(0)


async def run_seed(dut, seed, backpressure):
    started = time.process_time()
    env = await Env.create(dut, seed=seed, max_cycles=40_000, backpressure=backpressure)
    rng = random.Random(JOBS_SEED + seed)
    env.hbm.set_latency(*LATENCY)
    await env.write(regs.WDOG_RD0, ROW_WATCHDOG)
    await env.write(regs.WDOG_RD1, ROW_WATCHDOG)
    logs = [rng.choice([1, 2, 3, 5]) for _ in range(8)]
    for queue in range(8):
        await env.setup_queue(queue, logs[queue], weight=rng.choice([0, 1, 2, 3, 8]))
    ways = random_ways(seed)
    for queue in range(8):
        await env.set_cache_ways(queue, ways[queue])
    await env.count_lookups()
    kinds = [Fmt.FP32, Fmt.FP16, Fmt.BF16, Fmt.INT8, Fmt.INT4]
    if seed in FP8_SEEDS:
        kinds += [Fmt.FP8_E4M3, Fmt.FP8_E5M2]
    faulty = await random_tables(env, random.Random(TABLES_SEED + seed), kinds)
    maker = JobMaker(env, rng, faulty, seed)
    hints = Hints(env)
    pf_rng = random.Random(PREFETCH_SEED + seed)
    prefetches = 0
    prefetch_skips = 0

    tag = rng.randrange(1 << 16)
    # Digest of every descriptor and its expected records, to compare the draws of two runs
    drawn = hashlib.sha256()
    seen = {name: set() for name in ("pool", "fmt", "out_fmt", "dest", "idx64", "skip", "has_weights", "dim")}
    code_widths = set()
    deltas = 0
    jobs = 0
    for _ in range(BATCHES):
        records = 0
        await hints.start()
        for queue in range(8):
            entries = rng.randint(1, min(2, 1 << logs[queue]))
            # The command takes a ring entry of its own, so a ring of two entries gets none
            hint_at = pf_rng.randint(0, entries) if pf_rng.random() < PREFETCH_CHANCE and logs[queue] > 1 else None
            for entry in range(entries + 1):
                if entry == hint_at:
                    tag = (tag + 1) & 0xFFFF
                    desc = random_prefetch(env, pf_rng, faulty, tag)
                    result = env.expect_result(queue, desc)
                    if records + len(result.errors) <= RECORD_BUDGET:
                        records += len(result.errors)
                        prefetch_skips += len(result.errors)
                        prefetches += 1
                        drawn.update(desc.encode() + repr(result.errors).encode())
                        await hints.submit(queue, desc, ring=False, result=result)
                if entry == entries:
                    break
                tag = (tag + 1) & 0xFFFF
                # Draw again without faults while the batch would overflow the error log
                for fault_rate in (0.15, 0.15, 0.0):
                    desc, forced, short = maker.job(tag, fault_rate)
                    result = env.expect_result(queue, desc)
                    if records + len(result.errors) <= RECORD_BUDGET:
                        break
                maker.used(forced, result)
                maker.shorts += short
                records += len(result.errors)
                drawn.update(desc.encode() + repr(result.errors).encode())
                await env.submit(queue, desc, results=[result], ring=False)
                table = env.tables[desc.table]
                for name in seen:
                    seen[name].add(int(getattr(table if name in ("fmt", "dim") else desc, name)))
                if desc.delta:
                    code_widths.add(desc.code_w)
                    deltas += 1
                jobs += 1
        await env.ring_doorbells()
        await env.check(max_cycles=20_000)
        await hints.check()

        slowest = max(getattr(read, "answered", 0) - read.accepted for read in env.hbm.log)
        if slowest > SLOWEST_ANSWER:
            env.fail(f"the memory model answered a read {slowest} cycles after its address, too close to the "
                     f"row watchdog of {ROW_WATCHDOG} for the check to hold")
    await env.finish()
    await check_idle_resources(env)

    counts = env.counters
    dut._log.info(f"seed {seed}: CACHE_WAYS {[hex(w) for w in ways]}, hits and misses "
                  f"{[env.cache_seen[queue] for queue in range(8)]}")
    dut._log.info(f"seed {seed}: {prefetches} PREFETCH commands with {prefetch_skips} rows skipped")
    dut._log.info(f"seed {seed}: {jobs} jobs ({deltas} delta, {maker.shorts} of short bags), {len(env.hbm.log)} row "
                  f"reads (slowest answer "
                  f"{slowest} cycles), {env.cycle} cycles, events "
                  + ", ".join(f"{reason.name} {counts[reason]}" for reason in Reason if counts[reason]))
    dut._log.info(f"seed {seed}: draws {drawn.hexdigest()[:16]}, {time.process_time() - started:.1f} s of CPU in "
                  f"the test's process")
    wanted = {"pool": 4, "fmt": len(kinds), "out_fmt": 3, "dest": 2, "idx64": 2, "skip": 2, "has_weights": 2}
    missing = [name for name, count in wanted.items() if len(seen[name]) < count]
    if not {4, 512} <= seen["dim"]:
        missing.append("dimensions 4 and 512")
    if not prefetches or not prefetch_skips:
        missing.append(f"PREFETCH commands with skipped rows ({prefetches} commands, {prefetch_skips} skips)")
    if not maker.shorts:
        missing.append("jobs of short bags")
    if code_widths != {0, 1, 2}:
        missing.append(f"delta codes of every width (seen {sorted(code_widths)})")
    missing += [reason.name for reason in (Reason.INDEX_OOR, Reason.INDEX_SKIPPED, Reason.ROW_SLVERR,
                                           Reason.ROW_DECERR, Reason.ROW_TIMEOUT) if not counts[reason]]
    if missing:
        env.fail(f"seed {seed} left out {missing}, so the run does not cover what it should")
    if env.dropped_total:
        env.fail(f"the error log dropped {env.dropped_total} records, so they were only counted, not compared")


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(seed=[1, 2, 3, 4, 5])
async def test_random(dut, seed):
    """Random jobs of every format, mode, output and destination on eight queues, with faults and stalls."""
    await run_seed(dut, seed, backpressure={1: 0.1, 2: 0.2, 3: 0.3, 4: 0.1, 5: 0.3}[seed])
