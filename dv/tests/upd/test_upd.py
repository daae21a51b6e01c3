"""Unit tests of the update unit's square root and division against softfloatpy and exact integers."""

import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import upd_model as model

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
RANDOM_VECTORS = int(os.environ.get("UPD_RANDOM_VECTORS", "100000"))
# Walked results also checked one by one against softfloatpy
WALK_SAMPLE = 20000

MODE_SQRT_WALK = 0
MODE_SQRT_LIST = 1
MODE_DIV_LIST = 2

# Edge operands: zeros, subnormals, the normal range's ends, ones, runs of ones, infinities, NaNs
EDGE32 = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000002, 0x00000003, 0x007FFFFF, 0x807FFFFF,
    0x00400000, 0x00400001, 0x00800000, 0x80800000, 0x00800001, 0x00FFFFFF, 0x01000000, 0x3F800000,
    0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x40000000, 0xC0000000, 0x3FFFFFFF, 0x407FFFFF, 0x40800000,
    0x33800000, 0x34000000, 0x4B800000, 0x5F800000, 0x7F000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFE,
    0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF, 0x7FFFFFFF, 0x1F800000,
    0x20000000, 0x0D800000, 0x3FAAAAAB, 0x3EAAAAAB, 0x00155555,
]


def folder():
    return Path(cocotb.plusargs["upd_dir"])


def operand(rng):
    """A random FP32 code, with edge values and the exponents at the range's ends weighted in."""
    pick = rng.random()
    if pick < 0.05:
        return rng.choice(EDGE32)
    if pick < 0.35:
        exponent = rng.choice([0, 0, 1, 2, 3, 20, 60, 100, 126, 127, 128, 150, 200, 252, 253, 254, 255])
        return rng.getrandbits(32) & 0x807FFFFF | (exponent << 23)
    if pick < 0.45:
        # Long runs of ones or zeros in the significand
        run = rng.randint(1, 23)
        fraction = ((1 << run) - 1) << rng.randint(0, 23 - run)
        if rng.random() < 0.5:
            fraction ^= 0x7FFFFF
        return rng.getrandbits(9) << 23 | fraction
    return rng.getrandbits(32)


async def reset(dut):
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    dut.i_mode.value = 0
    dut.i_base.value = 0
    dut.i_stride.value = 1
    dut.i_count.value = 0
    dut.i_gaps.value = 0
    await ClockCycles(dut.o_clk, 3)
    dut.i_rst_n.value = 1
    await ClockCycles(dut.o_clk, 2)
    folder().mkdir(parents=True, exist_ok=True)


async def run(dut, mode, operands=(), count=None, base=0, stride=1, gaps=False):
    """Stream one run through a unit and return its results and the driver's cycle counts."""
    if count is None:
        count = len(operands) // 2 if mode == MODE_DIV_LIST else len(operands)
    if mode != MODE_SQRT_WALK:
        np.asarray(operands, dtype=">u4").tofile(folder() / "operands.bin")
    dut.i_mode.value = mode
    dut.i_base.value = base
    dut.i_stride.value = stride
    dut.i_count.value = count
    dut.i_gaps.value = int(gaps)
    dut.i_start.value = 1
    await RisingEdge(dut.o_done)
    stats = {
        name: int(getattr(dut, f"o_{name}").value)
        for name in ("sent", "received", "first_latency", "input_cycles", "output_cycles")
    }
    stalled = int(dut.o_stalled.value)
    dut.i_start.value = 0
    await FallingEdge(dut.o_done)
    assert not stalled, f"watchdog: {stats['received']} of {stats['sent']} results after a long silence"
    results = np.fromfile(folder() / "results.bin", dtype="<u4")
    assert len(results) == count == stats["received"], f"{len(results)} results for {count} operands"
    return results, stats


def check_rate(dut, name, stats, latency, lanes=1):
    """With no idle cycle every unit takes one operand per cycle and delivers one result per cycle."""
    count = stats["sent"] // lanes
    dut._log.info("%s: %d operands per unit in %d cycles, results over %d cycles, first after %d",
                  name, count, stats["input_cycles"], stats["output_cycles"], stats["first_latency"])
    assert stats["input_cycles"] == count, f"{name}: {count} operands took {stats['input_cycles']} cycles"
    assert stats["output_cycles"] == count, f"{name}: {count} results spread over {stats['output_cycles']} cycles"
    assert stats["first_latency"] == latency, f"{name}: latency {stats['first_latency']}, want {latency}"


def compare(dut, name, operands, results, reference, arity=1):
    """Check every result against reference(*operands) and log the first differences."""
    failures = []
    for index, got in enumerate(results.tolist()):
        args = operands[index * arity:(index + 1) * arity]
        want = reference(*args)
        if got != want:
            failures.append((args, got, want))
    for args, got, want in failures[:8]:
        dut._log.error("%s: %s got %#010x want %#010x", name, " ".join(f"{a:#010x}" for a in args), got, want)
    dut._log.info("%s: %d results, %d differ", name, len(results), len(failures))
    assert not failures, f"{name}: {len(failures)} of {len(results)} results differ"


async def sqrt_walk(dut, name, base, count, stride=1):
    """Walk operands base + i x stride through the roots of every lane; check each exactly, a sample by softfloatpy."""
    results, stats = await run(dut, MODE_SQRT_WALK, count=count, base=base, stride=stride)
    check_rate(dut, name, stats, int(dut.o_sqrt_latency.value), int(dut.o_lanes.value))
    operands = (base + np.arange(count, dtype=np.uint64) * stride).astype(np.uint32)
    bad = model.sqrt_bracket_errors(operands, results)
    for index in bad[:8]:
        dut._log.error("%s: sqrt(%#010x) gave %#010x, softfloatpy %#010x", name, int(operands[index]),
                       int(results[index]), model.sqrt(int(operands[index])))
    dut._log.info("%s: %d roots checked exactly, %d wrong", name, count, len(bad))
    assert len(bad) == 0, f"{name}: {len(bad)} of {count} roots are not correctly rounded"

    rng = random.Random(SEED ^ base)
    picks = sorted(rng.sample(range(count), min(WALK_SAMPLE, count)))
    compare(dut, f"{name} sample", [int(operands[i]) for i in picks], results[picks], model.sqrt)


@cocotb.test()
async def sqrt_every_significand_odd_exponent(dut):
    """All 2^23 significands at biased exponent 127, the operands [1, 2)."""
    await reset(dut)
    await sqrt_walk(dut, "sqrt exponent 127", 127 << 23, 1 << 23)


@cocotb.test()
async def sqrt_every_significand_even_exponent(dut):
    """All 2^23 significands at biased exponent 128, the operands [2, 4)."""
    await reset(dut)
    await sqrt_walk(dut, "sqrt exponent 128", 128 << 23, 1 << 23)


@cocotb.test()
async def sqrt_subnormal_sweep(dut):
    """Every 61st subnormal code, then the 4,096 smallest and the 4,096 largest."""
    await reset(dut)
    await sqrt_walk(dut, "sqrt subnormals by 61", 1, (0x7FFFFF - 1) // 61 // 8 * 8, stride=61)
    await sqrt_walk(dut, "sqrt smallest subnormals", 1, 4096)
    await sqrt_walk(dut, "sqrt largest subnormals", 0x800000 - 4096, 4096)


@cocotb.test()
async def sqrt_cases(dut):
    """Edge operands, negatives, NaNs, exact squares and their neighbours, and random operands, with idle cycles."""
    await reset(dut)
    rng = random.Random(SEED + 1)
    operands = list(EDGE32)
    # Every exponent with a few significands, and each negative
    for exponent in range(256):
        for fraction in (0, 1, 0x400000, 0x7FFFFF, rng.getrandbits(23)):
            operands += [exponent << 23 | fraction, 0x80000000 | exponent << 23 | fraction]
    # Squares of roots of 12 significant bits are exact, and their neighbours come closest to a halfway root
    for _ in range(5000):
        root = rng.getrandbits(11) << 12 | rng.randint(100, 150) << 23
        square = model.mul(root & 0x7FFFFFFF, root & 0x7FFFFFFF)
        operands += [square, (square + 1) & model.MASK32, (square - 1) & model.MASK32]
    for _ in range(RANDOM_VECTORS):
        operands.append(operand(rng))
    # Random subnormals and NaN payloads
    operands += [rng.getrandbits(23) | rng.getrandbits(1) << 31 for _ in range(5000)]
    operands += [0x7F800000 | rng.getrandbits(23) | rng.getrandbits(1) << 31 for _ in range(1000)]
    results, _ = await run(dut, MODE_SQRT_LIST, operands, gaps=True)
    compare(dut, "sqrt cases", operands, results, model.sqrt)


def near_grid_pair(rng):
    """Significands a, b whose quotient lies within 2^-46 of a point of the 2^-24 grid.

    With a 2^k = b N + r for a small r, a / b is N 2^-k plus r / (b 2^k). For
    k = 24 and N in [2^24, 2^25) the grid points alternate between FP32 values
    and halfway points, and so do they for k = 25 and N in [2^24, 2^25). N is
    fixed modulo 2^k by b and r.
    """
    while True:
        b = rng.getrandbits(23) | 1 << 23 | 1
        shift = rng.choice((24, 25))
        remainder = rng.choice((1, 2, -1, -2))
        grid = (-remainder * pow(b, -1, 1 << shift)) % (1 << shift)
        if shift == 24:
            grid += 1 << 24
        elif grid < 1 << 24:
            continue
        dividend, rest = divmod(b * grid + remainder, 1 << shift)
        if rest == 0 and 1 << 23 <= dividend < 1 << 24:
            return dividend & 0x7FFFFF, b & 0x7FFFFF


def hard_division_pairs(rng):
    pairs = []
    # Quotients within a hair of a halfway point or of an FP32 value, normal and subnormal
    for _ in range(30000):
        a_fraction, b_fraction = near_grid_pair(rng)
        b_exponent = rng.randint(1, 254)
        if rng.random() < 0.8:
            a_exponent = max(1, min(254, b_exponent + rng.randint(-100, 100)))
        else:
            a_exponent = max(1, b_exponent - 126 - rng.randint(0, 25))
        sign = rng.getrandbits(2)
        pairs.append((sign >> 1 << 31 | a_exponent << 23 | a_fraction, (sign & 1) << 31 | b_exponent << 23 | b_fraction))
    # a = round(b x q) and its neighbours, so the quotient is near q
    for _ in range(10000):
        b = rng.getrandbits(23) | rng.randint(64, 190) << 23
        q = rng.getrandbits(23) | rng.randint(64, 190) << 23
        a = model.mul(b, q)
        pairs += [(a, b), ((a + 1) & model.MASK32, b), ((a - 1) & model.MASK32, b)]
    # Exact quotients of short significands
    for _ in range(5000):
        b = (rng.getrandbits(8) << 15) | rng.randint(60, 190) << 23
        q = (rng.getrandbits(8) << 15) | rng.randint(60, 190) << 23
        pairs.append((model.mul(b, q), b))
    # Subnormal quotients, and ties there: a subnormal over 2 and 4
    for _ in range(20000):
        a = rng.getrandbits(23) | rng.randint(0, 40) << 23 | rng.getrandbits(1) << 31
        b = rng.getrandbits(23) | rng.randint(100, 170) << 23 | rng.getrandbits(1) << 31
        pairs.append((a, b))
    for _ in range(2000):
        a = rng.getrandbits(23) | rng.getrandbits(1) << 31
        pairs += [(a, 0x40000000), (a, 0x40800000), (a | 0x00800000, 0x40800000)]
    # Quotients around 2^-126, the smallest subnormal and half of it
    for target in (0x00800000, 0x007FFFFF, 0x00000001, 0x00000002):
        for _ in range(1000):
            b = rng.getrandbits(23) | rng.randint(110, 150) << 23
            a = model.mul(target, b)
            pairs += [(a, b), ((a + 1) & model.MASK32, b), ((a - 1) & model.MASK32, b)]
    for _ in range(2000):
        a_exponent = rng.randint(1, 100)
        fraction = rng.getrandbits(23)
        b = min(254, a_exponent + rng.choice((148, 149, 150, 151))) << 23 | fraction
        a = a_exponent << 23 | fraction
        pairs += [(a, b), (a + 1, b), (a - 1, b)]
    # Overflowing quotients and those around the largest finite value
    for _ in range(10000):
        a = rng.getrandbits(23) | rng.randint(200, 254) << 23 | rng.getrandbits(1) << 31
        b = rng.getrandbits(23) | rng.randint(0, 80) << 23
        pairs.append((a, b))
    for _ in range(2000):
        b = rng.getrandbits(23) | rng.randint(60, 126) << 23
        a = model.mul(0x7F7FFFFF, b)
        pairs += [(a, b), ((a + 1) & model.MASK32, b), ((a - 1) & model.MASK32, b)]
    # Long runs of ones, a / a, a / 1, powers of two
    ones = [0x7FFFFF, 0x7FFFFE, 0x3FFFFF, 0x7FFF00, 0x7C0000, 0x000FFF, 0x7FF7FF, 0x555555]
    for _ in range(5000):
        a = rng.choice(ones) | rng.randint(0, 254) << 23 | rng.getrandbits(1) << 31
        b = rng.choice(ones) | rng.randint(0, 254) << 23 | rng.getrandbits(1) << 31
        pairs.append((a, b))
    for _ in range(5000):
        a = operand(rng)
        power = rng.randint(0, 254) << 23 | rng.getrandbits(1) << 31
        pairs += [(a, a), (a, 0x3F800000), (a, 0xBF800000), (a, power), (power, a)]
    for exponent in range(0, 255):
        pairs += [(exponent << 23, 0x3F800000), (0x3F800000, exponent << 23), (1 << 22, exponent << 23)]
    return pairs


async def check_div(dut, name, pairs, gaps=False):
    operands = [word for pair in pairs for word in pair]
    results, stats = await run(dut, MODE_DIV_LIST, operands, gaps=gaps)
    if not gaps:
        check_rate(dut, name, stats, int(dut.o_div_latency.value))
    compare(dut, name, operands, results, model.div, arity=2)


@cocotb.test()
async def div_edges(dut):
    """Every pair of edge operands, each against random operands too."""
    await reset(dut)
    rng = random.Random(SEED + 2)
    pairs = [(a, b) for a in EDGE32 for b in EDGE32]
    pairs += [(a, operand(rng)) for a in EDGE32 for _ in range(20)]
    pairs += [(operand(rng), b) for b in EDGE32 for _ in range(20)]
    await check_div(dut, "div edges", pairs, gaps=True)


@cocotb.test()
async def div_random(dut):
    """Random operands of every class."""
    await reset(dut)
    rng = random.Random(SEED + 3)
    await check_div(dut, "div random", [(operand(rng), operand(rng)) for _ in range(RANDOM_VECTORS)])


@cocotb.test()
async def div_hard_cases(dut):
    """Quotients near halfway, subnormal and overflowing quotients, runs of ones, a / a, a / 1, powers of two."""
    await reset(dut)
    await check_div(dut, "div hard cases", hard_division_pairs(random.Random(SEED + 4)))


@cocotb.test()
async def reset_clears_pipeline(dut):
    """A reset with both pipelines full leaves no valid result behind."""
    await reset(dut)
    rng = random.Random(SEED + 5)
    operands = [operand(rng) for _ in range(2000)]
    dut.i_mode.value = MODE_DIV_LIST
    np.asarray(operands, dtype=">u4").tofile(folder() / "operands.bin")
    dut.i_count.value = len(operands) // 2
    dut.i_start.value = 1
    await ClockCycles(dut.o_clk, 40)
    dut.i_rst_n.value = 0
    dut.i_start.value = 0
    await ClockCycles(dut.o_clk, 2)
    dut.i_rst_n.value = 1
    for _ in range(40):
        await RisingEdge(dut.o_clk)
        assert not int(dut.o_div_valid.value) and not int(dut.o_sqrt_valid.value), "valid after reset"
    # The pipelines work again after it
    pairs = [(operand(rng), operand(rng)) for _ in range(1000)]
    await check_div(dut, "div after reset", pairs)
