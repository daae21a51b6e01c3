"""Mean pooling against independent arithmetic, and the cost of a cache double error."""

import random
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.utils import get_sim_time

from nh_model import ErrorRecord, Fmt, JobDesc, Pool, Ram, Reason
from nhtb import regs
from nhtb.env import Env, ns_to_cycles

DIM = 16
POWER_LENGTHS = [1 << k for k in range(13)]
NEAR_LENGTHS = [3, 5, 255, 257]
MIN_SUBNORMAL = Fraction(1, 1 << 149)


# FP32 helpers

def bits32(value):
    return int(np.float32(value).view(np.uint32))


def value32(bits):
    return np.uint32(bits).view(np.float32)


def exact32(bits):
    """Exact value of a finite FP32 pattern."""
    sign = -1 if bits >> 31 else 1
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0:
        return sign * mantissa * MIN_SUBNORMAL
    return sign * (mantissa | 0x800000) * MIN_SUBNORMAL * (1 << (exponent - 1))


def ulp32(value):
    """Spacing of FP32 values at the magnitude of an exact value."""
    magnitude = abs(value)
    if magnitude < Fraction(1, 1 << 126):
        return MIN_SUBNORMAL
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    return Fraction(2) ** (exponent - 23)


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF


def scaled(mantissa, exponent):
    """mantissa x 2^exponent as an FP32 pattern, which must be exact."""
    value = Fraction(mantissa) * Fraction(2) ** exponent
    bits = bits32(np.float64(float(value)))
    if exact32(bits) != value:
        raise ValueError(f"{mantissa} x 2^{exponent} is not an FP32 value")
    return bits


# Rows of the mean test

def lane_rows(rng, n):
    """First-row and repeated-row values of the 16 lanes of a bag of n rows."""
    power = n & (n - 1) == 0
    k = n.bit_length() - 1
    first, rest = [0] * DIM, [0] * DIM

    def tie(j):
        # s / n lies halfway between two subnormals for n = 2^k, k >= 1
        return scaled((2 * j + 1) << (k - 1), -149) if power and k else scaled(2 * j + 1, -149)

    # Exact quotient of a normal sum
    first[0] = scaled(rng.randrange(1 << 23, 1 << 24), rng.randint(-40, 20))
    # n copies of a short value: every partial sum is exact and s / n is the value
    x = scaled(rng.randrange(128, 256), rng.randint(-30, 10))
    first[1] = rest[1] = x
    first[2] = rest[2] = scaled(rng.randrange(1, 256), -149)
    # Subnormal ties that round down and up to even, low and high in the range
    first[3] = tie(2 * rng.randrange(100))
    # For n = 2 this is 3 x 2^-149, which must give 2^-148
    first[4] = tie(1) if n == 2 else tie(2 * rng.randrange(100) + 1)
    first[5] = tie(rng.randrange(1 << 21, 1 << 22))
    # 2^-149, which gives +0 for n = 2 because the tie rounds to even
    first[6] = 0x00000001
    first[7] = tie(rng.randrange(1 << 10)) | 0x80000000
    # A normal sum whose quotient is subnormal and inexact
    first[8] = scaled(rng.randrange(1 << 23, 1 << 24), rng.randint(-149, -140)) | (rng.getrandbits(1) << 31)
    first[9] = 0x7F7FFFFF
    first[10], rest[10] = 0x7F800000, bits32(np.float32(rng.uniform(-4, 4)))
    first[11], rest[11] = 0x7F800001, 0x3F800000
    first[12] = rest[12] = 0x80000000
    # Rounded sums of random values
    for lane in (13, 14):
        first[lane] = bits32(np.float32(rng.uniform(-1000, 1000)))
        rest[lane] = bits32(np.float32(rng.uniform(-2, 2)))
    # Copies of a short value that bring the sum close to the top of the range
    first[15] = rest[15] = scaled(rng.randrange(128, 256), 127 - 8 - n.bit_length())
    return first, rest


def fp32_sum(rows):
    """The bag's FP32 sum in index order, from +0, with NumPy's float32 arithmetic."""
    acc = np.zeros(DIM, dtype=np.float32)
    with np.errstate(invalid="ignore", over="ignore"):
        for row in rows:
            acc = acc + np.array(row, dtype=np.uint32).view(np.float32)
    return [int(v) for v in acc.view(np.uint32)]


def mean_problems(sum_bits, n, result):
    """Problems of one mean result against the float64 quotient of the FP32 sum."""
    if is_nan(sum_bits):
        return [] if result == 0x7FC00000 else [f"NaN sum gave {result:#010x}"]
    if (sum_bits & 0x7FFFFFFF) in (0, 0x7F800000):
        return [] if result == sum_bits else [f"sum {sum_bits:#010x} gave {result:#010x}"]
    quotient = np.float64(value32(sum_bits)) / n
    if n & (n - 1) == 0:
        # s / 2^k is exact in float64, so one rounding to FP32 is the correct result
        expected = bits32(np.float32(quotient))
        if result != expected:
            return [f"sum {sum_bits:#010x} / {n} gave {result:#010x}, correctly rounded {expected:#010x}"]
        return []
    if is_nan(result) or (result & 0x7FFFFFFF) == 0x7F800000:
        return [f"sum {sum_bits:#010x} / {n} gave {result:#010x}"]
    error = abs(exact32(result) - Fraction(float(quotient)))
    if error > ulp32(Fraction(float(quotient))):
        return [f"sum {sum_bits:#010x} / {n} gave {result:#010x}, {float(error / ulp32(Fraction(float(quotient)))):.2f} "
                f"ulp from the float64 quotient {float(quotient)!r}"]
    return []


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_mean_power_of_two(dut):
    """Mean of bags of 1 to 4096 rows and a few lengths near powers of two: exact, subnormal and tie quotients."""
    env = await Env.create(dut, seed=31, max_cycles=80_000)
    rng = random.Random(31)
    await env.setup_queue(0)
    lengths = POWER_LENGTHS + NEAR_LENGTHS
    rows = []
    for n in lengths:
        rows += lane_rows(rng, n)
    # A bag of four rows and three skipped indices, which the mean must not count
    rows += lane_rows(rng, 4)
    table = env.new_table(len(rows), DIM, Fmt.FP32, stride=64, base=env.alloc(64 * len(rows), 64),
                          fill=lambda row: b"".join(v.to_bytes(4, "little") for v in rows[row]))
    await env.write_table(0, table)

    bags = [[2 * b] + [2 * b + 1] * (n - 1) for b, n in enumerate(lengths)]
    last = 2 * len(lengths)
    bags.append([last, -1, last + 1, len(rows), last + 1, (1 << 31) - 1, last + 1])
    desc = env.make_job(0, bags, 0x4D45, pool=Pool.MEAN, skip=1)
    await env.submit(0, desc)
    await env.finish()

    problems = []
    counts = lengths + [4]
    for bag, n in enumerate(counts):
        sums = fp32_sum([rows[2 * bag]] + [rows[2 * bag + 1]] * (n - 1))
        data = env.mem.read(desc.out_base + bag * desc.out_stride, 4 * DIM)
        results = [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(DIM)]
        for lane in range(DIM):
            problems += [f"bag {bag} (n = {n}) lane {lane}: {p}" for p in mean_problems(sums[lane], n, results[lane])]
    dut._log.info(f"mean of {sum(counts)} rows in {len(counts)} bags, {env.cycle} cycles")
    if problems:
        for problem in problems[:20]:
            dut._log.error(problem)
        env.fail(f"{len(problems)} mean results disagree with the float64 quotient, first: {problems[0]}")


# Cache double error

LATENCY = 200
ECC_BIT = 4


async def timed_job(env, queue, bags):
    """Run one job alone; returns its cycles from the doorbell to its completion record and the sectors read."""
    reads = len(env.hbm.log)
    desc = env.make_job(0, bags, env.rng.randrange(1 << 16))
    job = await env.submit(queue, desc)
    doorbell = get_sim_time("ns")
    await env.check()
    return ns_to_cycles(job.record_time - doorbell), [read.address // 64 for read in env.hbm.log[reads:]]


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_double_error_round_trip(dut):
    """A double error in a cached tag or data word costs its bag at most one memory round trip."""
    env = await Env.create(dut, seed=32, max_cycles=40_000)
    queue = 3
    await env.setup_queue(queue)
    table = env.new_table(64, DIM, Fmt.FP32, stride=64, base=env.alloc(64 * 64, 64))
    await env.write_table(0, table)
    env.hbm.set_fixed_latency(LATENCY)

    # Round trip: an all-miss bag of one row against the same bag all hits. We
    # take the largest of three rows, so that a cycle of jitter counts for the design.
    trips = []
    for row in range(3):
        miss, _ = await timed_job(env, queue, [[row]])
        hit, reads = await timed_job(env, queue, [[row]])
        if reads or miss - hit < LATENCY:
            env.fail(f"the all-hit bag of row {row} read {len(reads)} sectors and took {miss - hit:.0f} cycles "
                     f"less than the all-miss one, with {LATENCY} cycles of memory latency")
        trips.append((miss, hit))
    round_trip = max(miss - hit for miss, hit in trips)
    dut._log.info(f"one-row bags (all miss, all hit): {[(int(m), int(h)) for m, h in trips]} cycles, so a round "
                  f"trip is {round_trip:.0f} cycles ({LATENCY} of memory latency and {round_trip - LATENCY:.0f} "
                  f"from issue to fill)")

    failures = []
    for ram, reason, first_row in ((Ram.TAG, Reason.CACHE_TAG_ECC, 8), (Ram.DATA, Reason.CACHE_DATA_ECC, 24)):
        rows = list(range(first_row, first_row + 4))
        target = table.row_address(rows[0]) // 64

        # The bag with every line cached and clean
        await timed_job(env, queue, [rows])
        cleans = []
        for _ in range(2):
            cycles, reads = await timed_job(env, queue, [rows])
            if reads:
                env.fail(f"RAM {ram.name}: a run of the cached bag read sectors {[hex(s) for s in reads]}")
            cleans.append(cycles)
        clean = max(cleans)

        # The first line leaves the cache and comes back with a corrupted word
        await env.submit(queue, JobDesc(opcode=2, tag=env.rng.randrange(1 << 16), inv_start=64 * target,
                                        inv_end=64 * target + 64))
        await env.check()
        await env.write(regs.ECC_INJECT, ram | (1 << 8) | (ECC_BIT << 16) | (1 << 31))
        _, reads = await timed_job(env, queue, [[rows[0]]])
        if reads != [target] or await env.read(regs.ECC_INJECT) >> 31:
            env.fail(f"RAM {ram.name}: the line was not filled again with the error armed (reads "
                     f"{[hex(s) for s in reads]})")

        # The same bag with the error
        env.expected_errors.append(ErrorRecord(reason, 0, 0, 0, 0, None))
        low, double, high = env.expected_ecc.get(ram, (0, 0, 0))
        env.expected_ecc[ram] = (low, double + 1, high + 1)
        faulty, refetched = await timed_job(env, queue, [rows])
        indices = [record.index for record, _ in env.records if record.reason == reason]
        after = [await timed_job(env, queue, [rows]) for _ in range(2)]
        extra = faulty - clean
        dut._log.info(f"RAM {ram.name}: bag of four cached rows in {[int(c) for c in cleans]} cycles clean and {faulty:.0f} with "
                      f"the double error, {extra:.0f} more against a round trip of {round_trip:.0f}; sectors read "
                      f"again {[hex(s) for s in refetched]}, record INDEX {[hex(i) for i in indices]}; the next two "
                      f"runs took {[int(c) for c, _ in after]} cycles and read {[[hex(s) for s in r] for _, r in after]}")
        if extra > round_trip:
            failures.append(f"{ram.name}: the double error added {extra:.0f} cycles to its bag, more than the "
                            f"{round_trip:.0f}-cycle round trip")
        if refetched != [target]:
            failures.append(f"{ram.name}: sectors {[hex(s) for s in refetched]} read during the faulty run, "
                            f"expected {target:#x}")
        if indices != [target]:
            failures.append(f"{ram.name}: record INDEX {[hex(i) for i in indices]}, expected {target:#x}")
    await env.finish()
    if failures:
        env.fail(f"{len(failures)} problems: " + "; ".join(failures))
