"""Unit tests of the FP32 datapath against softfloatpy and exact integer arithmetic."""

import itertools
import os
import random
import subprocess
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import fp_model as model

LANES = 8
RANDOM_VECTORS = int(os.environ.get("FP_RANDOM_VECTORS", "100000"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
REPO = Path(__file__).resolve().parents[3]

# Edge operands: zeros, subnormals, the normal range's ends, ones, infinities, NaNs
EDGE32 = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000002, 0x007FFFFF, 0x807FFFFF,
    0x00400000, 0x00800000, 0x80800000, 0x00800001, 0x01000000, 0x3F800000, 0xBF800000,
    0x3F800001, 0x3F7FFFFF, 0x40000000, 0xC0000000, 0x3FFFFFFF, 0x33800000, 0x34000000,
    0x4B800000, 0x5F800000, 0x7F000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF, 0x1F800000, 0x20000000, 0x0D800000,
]


def pack(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * width)
    return word


def unpack(word, width):
    mask = (1 << width) - 1
    return [(word >> (lane * width)) & mask for lane in range(LANES)]


def random_exponent_operand(rng, exponents):
    return rng.getrandbits(32) & 0x807FFFFF | (rng.choice(exponents) << 23)


def random32(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice(EDGE32)
    if pick < 0.35:
        return random_exponent_operand(rng, [0, 1, 2, 3, 20, 60, 100, 126, 127, 128, 150, 200, 252, 253, 254])
    return rng.getrandbits(32)


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    dut.i_rst_n.value = 0
    dut.i_hold.value = 0
    for name in ("i_fma_valid", "i_fma_max", "i_deq_valid", "i_mean_valid", "i_recip_valid"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)


async def run_pipeline(dut, prefix, inputs, expected, fields, outputs, hold_rate=0.1, gap_rate=0.1):
    """Drive batches of LANES vectors through one pipelined module.

    inputs is a list of per-field lists of lane values, fields names the input
    ports and their lane widths, outputs the output ports and widths; expected
    holds one tuple of output lists per batch. i_hold and idle cycles are
    random, and an output counts only on a cycle that the pipeline advances.
    """
    rng = random.Random(SEED ^ hash(prefix) & 0xFFFF)
    valid = getattr(dut, f"i_{prefix}_valid")
    out_valid = getattr(dut, f"o_{prefix}_valid")
    next_batch = 0
    checked = 0
    failures = []
    pending = []
    idle = 0
    while checked < len(expected):
        hold = rng.random() < hold_rate
        dut.i_hold.value = int(hold)
        if not hold and int(out_valid.value):
            got = tuple(unpack(getattr(dut, name).value.to_unsigned(), width) for name, width in outputs)
            batch = pending.pop(0)
            if got != expected[batch]:
                failures.append((batch, got, expected[batch]))
            checked += 1
        send = next_batch < len(expected) and rng.random() >= gap_rate
        if hold:
            # Held cycles must ignore whatever is on the inputs
            valid.value = 1
            for (name, width) in fields:
                getattr(dut, name).value = rng.getrandbits(width * LANES)
        elif send:
            valid.value = 1
            for (name, width), lanes in zip(fields, inputs):
                getattr(dut, name).value = pack(lanes[next_batch], width)
            pending.append(next_batch)
            next_batch += 1
        else:
            valid.value = 0
        await FallingEdge(dut.i_clk)
        idle = idle + 1 if not pending else 0
        assert idle < 1000, "pipeline stopped"
    valid.value = 0
    return failures


def report(dut, name, failures, total, describe):
    for batch, got, want in failures[:8]:
        dut._log.error("%s batch %d: %s", name, batch, describe(batch, got, want))
    dut._log.info("%s: %d vectors, %d batches failed", name, total, len(failures))
    assert not failures, f"{name}: {len(failures)} of {total // LANES} batches differ"


def batches(vectors):
    """Split a list of equal-length tuples into per-field lists of LANES-wide batches."""
    while len(vectors) % LANES:
        vectors.append(vectors[-1])
    fields = list(zip(*vectors))
    return [[list(field[i:i + LANES]) for i in range(0, len(field), LANES)] for field in fields]


def lane_diff(inputs, names):
    def describe(batch, got, want):
        text = []
        for lane in range(LANES):
            values = tuple(field[batch][lane] for field in inputs)
            got_lane = tuple(g[lane] for g in got)
            want_lane = tuple(w[lane] for w in want)
            if got_lane != want_lane:
                operands = " ".join(f"{n}={v:#x}" for n, v in zip(names, values))
                text.append(f"[{lane}] {operands} got {[hex(g) for g in got_lane]} want {[hex(w) for w in want_lane]}")
        return "; ".join(text)

    return describe


async def check_fma(dut, vectors, name, maximum=False):
    inputs = batches(vectors)
    function = (lambda a, b, c: model.maximum_number(a, c)) if maximum else model.fma
    expected = [([function(a, b, c) for a, b, c in zip(*(field[i] for field in inputs))],) for i in range(len(inputs[0]))]
    dut.i_fma_max.value = int(maximum)
    fields = [("i_fma_a", 32), ("i_fma_b", 32), ("i_fma_c", 32)]
    failures = await run_pipeline(dut, "fma", inputs, expected, fields, [("o_fma_result", 32)])
    report(dut, name, failures, len(vectors), lane_diff(inputs, "abc"))


@cocotb.test()
async def fma_edges(dut):
    """Every combination of the edge operands, then each against random c."""
    await start(dut)
    rng = random.Random(SEED)
    vectors = list(itertools.product(EDGE32, EDGE32, EDGE32))
    vectors += [(a, b, random32(rng)) for a in EDGE32 for b in EDGE32]
    await check_fma(dut, vectors, "fma edges")


@cocotb.test()
async def fma_random(dut):
    """Random operands, with cancellation, near-ties and subnormal results weighted in."""
    await start(dut)
    rng = random.Random(SEED + 1)
    vectors = []
    for _ in range(RANDOM_VECTORS):
        pick = rng.random()
        a, b = random32(rng), random32(rng)
        if pick < 0.25:
            # c within a few ulps of -a*b: massive cancellation
            product = model.fma(a, b, 0)
            c = ((product ^ 0x80000000) + rng.randint(-4, 4)) & model.MASK32
        elif pick < 0.35:
            # Products and sums near the subnormal range
            a = random_exponent_operand(rng, list(range(0, 70)))
            b = random_exponent_operand(rng, list(range(40, 140)))
            c = random_exponent_operand(rng, [0, 0, 1, 2, 3, 10])
        elif pick < 0.45:
            # Exponents close together
            exponent = rng.randint(1, 254)
            a = random_exponent_operand(rng, [rng.randint(100, 154)])
            b = random_exponent_operand(rng, [max(1, min(254, exponent - ((a >> 23) & 0xFF) + 127))])
            c = random_exponent_operand(rng, [max(1, min(254, exponent + rng.randint(-2, 2)))])
        elif pick < 0.5:
            # Few significant bits, so ties and exact results are common
            a = rng.getrandbits(32) & 0xFFF00000
            b = rng.getrandbits(32) & 0xFFF00000
            c = rng.getrandbits(32) & 0xFFFC0000
        else:
            c = random32(rng)
        vectors.append((a, b, c))
    await check_fma(dut, vectors, "fma random")


@cocotb.test()
async def fma_max_mode(dut):
    """With i_max the FMA returns maximumNumber(a, c) at the same latency, whatever b is."""
    await start(dut)
    rng = random.Random(SEED + 8)
    vectors = [(a, random32(rng), c) for a in EDGE32 for c in EDGE32]
    for _ in range(RANDOM_VECTORS // 4):
        a = random32(rng)
        pick = rng.random()
        c = a ^ 0x80000000 if pick < 0.1 else (a + rng.randint(-2, 2)) & model.MASK32 if pick < 0.3 else random32(rng)
        vectors.append((a, random32(rng), c))
    await check_fma(dut, vectors, "fma max mode", maximum=True)


# Long carry and borrow chains
#
# The addend is built from the bits of the exact product that it lines up
# with. A copy of them cancels them in a subtraction and their complement
# fills them with ones in an addition, so a step of an ulp or two starts a
# carry or a borrow that runs across the whole overlap and on into the runs
# of ones or zeros of the product beyond it.

# Significand pairs whose exact product has long runs of ones or zeros, or is
# exact, a tie or a power of two
CHAIN_PAIRS = [
    (0xFFFFFF, 0xFFFFFF),  # 0xFFFFFE000001
    (0xFFFFFF, 0xFFFFFE),
    (0xFFFFFF, 0x800001),  # 2^47 + 2^23 - 1, just below a tie
    (0xFFFFFF, 0x800000),
    (0xFFF000, 0xFFF000),
    (0xC00000, 0x800001),  # a tie
    (0x800001, 0x800001),
    (0x800000, 0x800000),
]


def chain_variants(steps):
    """Addend patterns at one alignment: (pattern, ulp step, opposite sign), None for a random step of one."""
    variants = [(pattern, step, flip) for pattern in ("copy", "complement") for step in steps for flip in (0, 1)]
    return variants + [(pattern, step, flip) for pattern in ("ones", "one") for step in (0, None) for flip in (0, 1)]


CHAIN_VARIANTS = chain_variants((-2, -1, 0, 1, 2))
SUBNORMAL_VARIANTS = chain_variants((-1, 0, 1))
CHAIN_CANDIDATES = 6


def fp32(sign, exponent, significand):
    return sign << 31 | exponent << 23 | significand & 0x7FFFFF


def split(bits):
    """Sign, integer significand and exponent of the LSB of a finite FP32 value."""
    exponent = (bits >> 23) & 0xFF
    return bits >> 31, bits & 0x7FFFFF | (exponent != 0) << 23, max(exponent, 1) - 150


def fma_product(a, b):
    """Sign, exact significand, LSB exponent and exponent field of a*b for normal a and b."""
    sign_a, significand_a, lsb_a = split(a)
    sign_b, significand_b, lsb_b = split(b)
    return sign_a ^ sign_b, significand_a * significand_b, lsb_a + lsb_b, ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127


def chain_addend(rng, product, product_sign, shift, exponent, variant):
    """An addend with the given exponent field whose LSB lines up with bit shift of the product."""
    pattern, step, flip = variant
    lined_up = (product >> shift if shift >= 0 else product << -shift) & 0xFFFFFF
    significand = {"copy": lined_up, "complement": ~lined_up, "ones": 0xFFFFFF, "one": 0}[pattern]
    step = rng.choice((-1, 1)) if step is None else step
    magnitude = min(max(fp32(0, exponent, significand) + step, 0), 0x7F7FFFFF)
    return (product_sign ^ flip) << 31 | magnitude


def near_negation(rounded, step):
    """The rounded product with its sign flipped and its magnitude moved by step ulps."""
    return ~rounded & 0x80000000 | max((rounded & 0x7FFFFFFF) + step, 0)


def chain_pair(rng):
    pick = rng.random()
    if pick < 0.4:
        pair = rng.choice(CHAIN_PAIRS)
    elif pick < 0.6:
        # Just below or just above 2^47
        first = rng.randrange(0x800001, 0x1000000)
        pair = (first, (1 << 47) // first if pick < 0.5 else -(-(1 << 47) // first))
    elif pick < 0.8:
        # Ones at the top
        pair = (0x1000000 - rng.randint(1, 64), 0x1000000 - rng.randint(1, 64))
    elif pick < 0.9:
        # Runs of ones and zeros that end at a chosen bit
        step = 1 << rng.randrange(23)
        pair = (0xFFFFFF, 0x800000 + step if rng.random() < 0.5 else 0x1000000 - step)
    else:
        pair = (0xFFFFFF, rng.randrange(0x800000, 0x1000000))
    return pair if rng.random() < 0.5 else pair[::-1]


def propagate_run(product_sign, product, product_lsb, addend):
    """Longest run of product bits that pass a carry or a borrow on when the addend is summed in."""
    sign, significand, lsb = split(addend)
    width = product.bit_length()
    shift = lsb - product_lsb
    lined_up = (significand << shift if shift >= 0 else significand >> -shift) & ((1 << width) - 1)
    passing = product ^ lined_up if sign == product_sign else ~(product ^ lined_up) & ((1 << width) - 1)
    run = 0
    while passing:
        passing &= passing << 1
        run += 1
    return run


class ChainStimulus:
    """Vectors with the exponent differences and operations they reach, and their propagate runs."""

    def __init__(self, product_of):
        self.product_of = product_of
        self.vectors = []
        self.reached = set()
        self.chains = []

    def run(self, operands, addend):
        sign, product, lsb, _ = self.product_of(*operands)
        return propagate_run(sign, product, lsb, addend)

    def add(self, operands, addend):
        sign, _, _, exponent = self.product_of(*operands)
        exponent_addend = (addend >> 23) & 0xFF
        operation = "add" if addend >> 31 == sign else "sub"
        self.reached.add((max(exponent_addend, 1) - exponent, operation, exponent_addend == 0))
        self.chains.append(self.run(operands, addend))
        self.vectors.append((*operands, addend))

    def add_longest(self, candidates):
        """Of several (operands, addend) candidates, keep the one with the longest run."""
        self.add(*max(candidates, key=lambda candidate: self.run(*candidate)))

    def require(self, differences, name, subnormal=False):
        missing = [(d, op) for d in differences for op in ("add", "sub") if (d, op, subnormal) not in self.reached]
        assert not missing, f"{name}: exponent differences not reached: {missing[:8]}"

    def log(self, dut, name, results):
        chains = sorted(self.chains)
        dut._log.info(
            "%s: %d vectors, %d exact zeros, longest propagate run %d bits at the median and %d at most, "
            "24 bits or more in %d vectors",
            name, len(self.vectors), sum(result & 0x7FFFFFFF == 0 for result in results),
            chains[len(chains) // 2], chains[-1], sum(run >= 24 for run in chains),
        )


@cocotb.test()
async def fma_carry_chains(dut):
    """c lined up with the exact product so that carries and borrows run far, at every exponent difference."""
    await start(dut)
    rng = random.Random(SEED + 9)
    stimulus = ChainStimulus(fma_product)

    def operands(pair, product_exponent):
        exponent_a = rng.randint(max(1, product_exponent - 127), min(254, product_exponent + 126))
        a = fp32(rng.getrandbits(1), exponent_a, pair[0])
        b = fp32(rng.getrandbits(1), product_exponent + 127 - exponent_a, pair[1])
        return a, b

    def lined_up(product_exponent, difference, exponent_c, variant):
        candidates = []
        for _ in range(CHAIN_CANDIDATES):
            a, b = operands(chain_pair(rng), product_exponent)
            sign, product, _, _ = fma_product(a, b)
            candidates.append(((a, b), chain_addend(rng, product, sign, difference + 23, exponent_c, variant)))
        return candidates

    # d = max(ec, 1) - (ea + eb - 127). The bits of c and of the exact
    # product overlap for d from -46 to +24, and a few steps past either end
    # the lower one reaches only the sticky bit. With c normal, every d from
    # -60 to +40 is taken, then a few far values, and with c subnormal every
    # d from -50 to +30. Each d gets every variant with both signs of c, and
    # each vector keeps the best of six products.
    normal_sweep = range(-60, 41)
    for difference in [*normal_sweep, -150, -100, -80, 50, 64, 100, 150]:
        for variant in CHAIN_VARIANTS:
            product_exponent = rng.randint(max(40, 1 - difference), min(214, 254 - difference))
            stimulus.add_longest(lined_up(product_exponent, difference, product_exponent + difference, variant))
    subnormal_sweep = range(-50, 31)
    for difference in subnormal_sweep:
        for variant in SUBNORMAL_VARIANTS:
            stimulus.add_longest(lined_up(1 - difference, difference, 0, variant))
    stimulus.require(normal_sweep, "fma carry chains")
    stimulus.require(subnormal_sweep, "fma carry chains, subnormal c", subnormal=True)

    # c within four ulps of -(a*b) rounded: exact cancellation, borrows from
    # the top of the product, and results near the subnormal range
    for index in range(48):
        if index % 3 == 0:
            pair = (rng.randrange(0x800, 0x1000) << 12, rng.randrange(0x800, 0x1000) << 12)
        else:
            pair = chain_pair(rng)
        a, b = operands(pair, rng.randint(-10, 3) if index % 4 == 0 else rng.randint(40, 214))
        rounded = model.fma(a, b, 0x80000000)
        for step in range(-4, 5):
            stimulus.add((a, b), near_negation(rounded, step))

    # Random significands with the leading bit of c inside the product or next to it
    for index in range(8 * 51):
        product_exponent = rng.randint(60, 200)
        a, b = operands((rng.randrange(0x800000, 0x1000000), rng.randrange(0x800000, 0x1000000)), product_exponent)
        stimulus.add((a, b), fp32(rng.getrandbits(1), product_exponent - 48 + index % 51, rng.getrandbits(23)))

    stimulus.log(dut, "fma carry chains", [model.fma(*vector) for vector in stimulus.vectors])
    await check_fma(dut, stimulus.vectors, "fma carry chains")


async def check_dequant(dut, vectors, name):
    inputs = batches(vectors)
    expected = [([model.dequant(s, q, c) for s, q, c in zip(*(field[i] for field in inputs))],) for i in range(len(inputs[0]))]
    fields = [("i_deq_scale", 32), ("i_deq_q", 8), ("i_deq_bias", 32)]
    failures = await run_pipeline(dut, "deq", inputs, expected, fields, [("o_deq_result", 32)])
    report(dut, name, failures, len(vectors), lane_diff(inputs, ("scale", "q", "bias")))


@cocotb.test()
async def dequant_edges(dut):
    """Edge scales and biases with q at its ends and middle."""
    await start(dut)
    qs = [0, 1, 2, 3, 15, 127, 128, 254, 255]
    await check_dequant(dut, list(itertools.product(EDGE32, qs, EDGE32)), "dequant edges")


@cocotb.test()
async def dequant_random(dut):
    """Random scales, q and biases, with cancellation against the bias weighted in."""
    await start(dut)
    rng = random.Random(SEED + 2)
    vectors = []
    for _ in range(RANDOM_VECTORS):
        scale, q = random32(rng), rng.choice([0, 1, 255, rng.randrange(256), rng.randrange(256)])
        pick = rng.random()
        if pick < 0.3:
            product = model.dequant(scale, q, 0)
            bias = ((product ^ 0x80000000) + rng.randint(-4, 4)) & model.MASK32
        elif pick < 0.4:
            scale = random_exponent_operand(rng, list(range(0, 12)))
            bias = random_exponent_operand(rng, list(range(0, 12)))
        else:
            bias = random32(rng)
        vectors.append((scale, q, bias))
    await check_dequant(dut, vectors, "dequant random")


DEQUANT_SCALES = [0xFFFFFF, 0xFFFFFE, 0xFFFF00, 0x800000, 0x800001, 0xC00000]
DEQUANT_CODES = [255, 128, 1, 254, 129, 127, 3, 2, 85, 170, 192, 63]


def chain_scale(rng):
    pick = rng.random()
    if pick < 0.4:
        return 0xFFFFFF
    if pick < 0.6:
        return rng.choice(DEQUANT_SCALES)
    if pick < 0.8:
        return 0x1000000 - rng.randint(1, 256)
    return rng.randrange(0x800000, 0x1000000)


def chain_code(rng, largest=255):
    code = rng.choice(DEQUANT_CODES) if rng.random() < 0.75 else rng.randint(1, 255)
    return code if code <= largest else rng.randint(1, largest)


def dequant_product(scale, q):
    """Sign, exact significand, LSB exponent and exponent field of scale*q for a normal scale."""
    sign, significand, lsb = split(scale)
    return sign, significand * q, lsb, ((scale >> 23) & 0xFF) + q.bit_length() - 1


@cocotb.test()
async def dequant_carry_chains(dut):
    """The bias lined up with scale*q so that carries and borrows run far, at every exponent difference."""
    await start(dut)
    rng = random.Random(SEED + 10)
    stimulus = ChainStimulus(dequant_product)

    def operands(code, product_exponent, significand=None):
        significand = chain_scale(rng) if significand is None else significand
        return fp32(rng.getrandbits(1), product_exponent - code.bit_length() + 1, significand), code

    def lined_up(product_exponent, difference, exponent_bias, variant, largest_code=255):
        candidates = []
        for _ in range(CHAIN_CANDIDATES):
            code = chain_code(rng, largest_code)
            scale, q = operands(code, product_exponent)
            sign, product, _, _ = dequant_product(scale, q)
            shift = difference + code.bit_length() - 1
            candidates.append(((scale, q), chain_addend(rng, product, sign, shift, exponent_bias, variant)))
        return candidates

    # d = max(eb, 1) - (es + m), with m the position of the leading one of q.
    # The bits of the bias and of scale*q overlap for d from -23 - m to +24.
    # With the bias normal, every d from -44 to +36 is taken, then a few far
    # values, and with the bias subnormal every d from -40 to 0, where q is
    # kept below 2^(1 - d) so that the scale stays normal. Each d gets every
    # variant with both signs of the bias, and each vector keeps the best of
    # six draws of scale and q.
    normal_sweep = range(-44, 37)
    for difference in [*normal_sweep, -100, -60, 50, 100]:
        for variant in CHAIN_VARIANTS:
            product_exponent = rng.randint(max(40, 1 - difference), min(214, 254 - difference))
            stimulus.add_longest(lined_up(product_exponent, difference, product_exponent + difference, variant))
    subnormal_sweep = range(-40, 1)
    for difference in subnormal_sweep:
        for variant in SUBNORMAL_VARIANTS:
            stimulus.add_longest(lined_up(1 - difference, difference, 0, variant, min(255, (2 << -difference) - 1)))
    stimulus.require(normal_sweep, "dequant carry chains")
    stimulus.require(subnormal_sweep, "dequant carry chains, subnormal bias", subnormal=True)

    # Bias within four ulps of -(scale*q) rounded
    for index in range(48):
        code = (255, 128, 1, rng.randint(1, 255))[index % 4]
        scale, q = operands(code, rng.randint(40, 214), (DEQUANT_SCALES + [chain_scale(rng)] * 2)[index % 8])
        rounded = model.dequant(scale, q, 0x80000000)
        for step in range(-4, 5):
            stimulus.add((scale, q), near_negation(rounded, step))

    # Random scales and codes with the leading bit of the bias inside the product
    for _ in range(512):
        code = rng.randint(1, 255)
        product_exponent = rng.randint(60, 200)
        scale, q = operands(code, product_exponent, rng.randrange(0x800000, 0x1000000))
        difference = rng.randint(-22 - code.bit_length(), 1)
        stimulus.add((scale, q), fp32(rng.getrandbits(1), product_exponent + difference, rng.getrandbits(23)))

    stimulus.log(dut, "dequant carry chains", [model.dequant(*vector) for vector in stimulus.vectors])
    await check_dequant(dut, stimulus.vectors, "dequant carry chains")


@cocotb.test()
async def recip_every_count(dut):
    """R and e for every count from 1 to 65,535, and the table against its generator."""
    generator = REPO / "rtl" / "fin" / "gen_recip_table.py"
    check = subprocess.run([sys.executable, str(generator), "--check"], capture_output=True, text=True)
    assert check.returncode == 0, f"reciprocal table is not what its generator writes: {check.stderr}"
    await start(dut)
    counts = list(range(1, 65536))
    inputs = batches([(n,) for n in counts])
    expected = []
    for batch in inputs[0]:
        results = [model.recip(n) for n in batch]
        expected.append(([r for r, _ in results], [e for _, e in results]))
    failures = await run_pipeline(
        dut, "recip", inputs, expected, [("i_recip_count", 16)], [("o_recip_value", 34), ("o_recip_shift", 4)]
    )
    report(dut, "recip", failures, len(counts), lane_diff(inputs, ("n",)))


async def check_mean(dut, vectors, name, hold_rate=0.1, gap_rate=0.1):
    inputs = batches(vectors)
    expected = []
    for i in range(len(inputs[0])):
        expected.append(([model.mean_scale(s, r, e) for s, r, e in zip(*(field[i] for field in inputs))],))
    fields = [("i_mean_sum", 32), ("i_mean_recip", 34), ("i_mean_shift", 4)]
    failures = await run_pipeline(
        dut, "mean", inputs, expected, fields, [("o_mean_result", 32)], hold_rate=hold_rate, gap_rate=gap_rate
    )
    report(dut, name, failures, len(vectors), lane_diff(inputs, ("s", "R", "e")))


def sweep_sums(rng, count):
    """Worst-case sums for one count: significands near 1 and 2, exact multiples, random."""
    sums = [0x3F800000, 0x3FFFFFFF, 0x3F800001, 0x3FFFFFFE]
    exponent = rng.choice([1, 2, 20, 100, 127, 150, 200, 254])
    sums += [(exponent << 23) | rng.randrange(16), (exponent << 23) | (0x7FFFFF - rng.randrange(16))]
    sums.append(model.from_float(float(count)) if count < (1 << 24) else 0x3F800000)
    sums.append(rng.getrandbits(31) | (rng.getrandbits(1) << 31))
    return [s if (s >> 23) & 0xFF != 0xFF else 0x3F800000 for s in sums]


@cocotb.test()
async def mean_every_count(dut):
    """Every count with eight worst-case sums: RTL equals the exact model, model within 1 ulp of float64."""
    await start(dut)
    rng = random.Random(SEED + 3)
    vectors = []
    worst = (0.0, None)
    outside = []
    for count in range(1, 65536):
        recip_value, shift = model.recip(count)
        for total in sweep_sums(rng, count):
            result = model.mean_scale(total, recip_value, shift)
            quotient = model.to_float(total) / count
            distance = abs(model.to_float(result) - quotient) / model.ulp32(quotient)
            if distance > worst[0]:
                worst = (distance, (total, count))
            if distance > 1.0:
                outside.append((count, total, result))
            vectors.append((total, recip_value, shift))
    dut._log.info(
        "1-ulp sweep: %d counts x 8 sums, largest distance %.6f ulp at s=%#x n=%d, %d outside 1 ulp",
        65535, worst[0], worst[1][0], worst[1][1], len(outside),
    )
    for count, total, result in outside[:16]:
        dut._log.error("n=%d s=%#x result %#x is more than 1 ulp from the float64 quotient", count, total, result)
    await check_mean(dut, vectors, "mean every count", hold_rate=0.02, gap_rate=0.02)
    assert not outside, f"{len(outside)} results more than 1 ulp from the float64 quotient"


@cocotb.test()
async def mean_cases(dut):
    """Specification examples, special sums, subnormal quotients and random sums."""
    await start(dut)
    rng = random.Random(SEED + 4)
    directed = [
        (0x00000001, 2, 0x00000000),  # 2^-149 / 2 ties to +0
        (0x00000003, 2, 0x00000002),  # 3 x 2^-149 / 2 gives 2^-148
        (0x80000001, 2, 0x80000000),
        (0x7F800000, 3, 0x7F800000),
        (0xFF800000, 3, 0xFF800000),
        (0x7F800001, 5, model.FP32_QNAN),
        (0x80000000, 7, 0x80000000),
        (0x00000000, 7, 0x00000000),
        (0x47400000, 49152, 0x3F800000),  # 49,152 / 49,152 is exactly 1
    ]
    for total, count, want in directed:
        got = model.mean(total, count)
        assert got == want, f"model: s={total:#x} n={count} gives {got:#x}, the specification {want:#x}"
    vectors = [(total, *model.recip(count)) for total, count, _ in directed]
    for _ in range(RANDOM_VECTORS):
        count = rng.choice([rng.randint(1, 65535), rng.randint(1, 64), 1 << rng.randint(0, 15)])
        vectors.append((random32(rng), *model.recip(count)))
    await check_mean(dut, vectors, "mean cases")


def rounding_self_check(rng, count):
    """The exact rounding of the mean model agrees with softfloatpy on products."""
    for _ in range(count):
        a, b = random32(rng), random32(rng)
        if (a >> 23) & 0xFF == 0xFF or (b >> 23) & 0xFF == 0xFF:
            continue
        sig_a = (a & 0x7FFFFF) | (((a >> 23) & 0xFF != 0) << 23)
        sig_b = (b & 0x7FFFFF) | (((b >> 23) & 0xFF != 0) << 23)
        exponent = max((a >> 23) & 0xFF, 1) + max((b >> 23) & 0xFF, 1) - 254 - 46
        mine = model.round_scaled((a ^ b) >> 31, sig_a * sig_b, exponent)
        theirs = model.fma(a, b, 0x80000000)
        assert mine == theirs, f"model rounding of {a:#x} x {b:#x}: {mine:#x}, softfloat {theirs:#x}"


@cocotb.test()
async def model_rounding(dut):
    """The mean model's own rounding against softfloatpy's multiply."""
    rounding_self_check(random.Random(SEED + 5), 50000)


async def check_combinational(dut, name, inputs, outputs, function):
    """Drive LANES inputs at a time and compare every output port.

    inputs is a list of (port, width, batches) and outputs of (port, width).
    """
    failures = []
    count = 0
    for batch in range(len(inputs[0][2])):
        for port, width, lanes in inputs:
            getattr(dut, port).value = pack(lanes[batch], width)
        await FallingEdge(dut.i_clk)
        got_ports = [unpack(getattr(dut, port).value.to_unsigned(), width) for port, width in outputs]
        for lane in range(LANES):
            operands = tuple(lanes[batch][lane] for _, _, lanes in inputs)
            want = function(*operands)
            got = tuple(port_values[lane] for port_values in got_ports)
            if got != want:
                failures.append((operands, got, want))
            count += 1
    for operands, got, want in failures[:8]:
        dut._log.error("%s %s: got %s want %s", name, [hex(o) for o in operands], [hex(g) for g in got], [hex(w) for w in want])
    dut._log.info("%s: %d vectors, %d failed", name, count, len(failures))
    assert not failures, f"{name}: {len(failures)} of {count} differ"


def lanes_of(values):
    values = list(values)
    while len(values) % LANES:
        values.append(values[-1])
    return [values[i:i + LANES] for i in range(0, len(values), LANES)]


@cocotb.test()
async def max_cases(dut):
    """maximumNumber on edge pairs and random pairs, equal magnitudes weighted in."""
    await start(dut)
    rng = random.Random(SEED + 6)
    pairs = list(itertools.product(EDGE32, EDGE32))
    for _ in range(RANDOM_VECTORS):
        a = random32(rng)
        pick = rng.random()
        b = a ^ 0x80000000 if pick < 0.1 else (a + rng.randint(-2, 2)) & model.MASK32 if pick < 0.3 else random32(rng)
        pairs.append((a, b))
    a_lanes = lanes_of(a for a, _ in pairs)
    b_lanes = lanes_of(b for _, b in pairs)
    await check_combinational(
        dut, "max", [("i_max_a", 32, a_lanes), ("i_max_b", 32, b_lanes)], [("o_max", 32)],
        lambda a, b: (model.maximum_number(a, b),),
    )


@cocotb.test()
async def widen_every_value(dut):
    """Every FP16 and every BF16 value widened to FP32."""
    await start(dut)
    values = lanes_of(range(65536))
    await check_combinational(
        dut, "widen", [("i_half", 16, values), ("i_brain", 16, values)], [("o_half_wide", 32), ("o_brain_wide", 32)],
        lambda half, brain: (model.fp16_to_fp32(half), model.bf16_to_fp32(brain)),
    )


@cocotb.test()
async def widen_fp8_every_code(dut):
    """Every E4M3 and every E5M2 code widened to FP32, the two formats mixed across lanes."""
    await start(dut)
    vectors = [(code, e5m2) for e5m2 in (0, 1) for code in range(256)]
    random.Random(SEED + 8).shuffle(vectors)
    codes = lanes_of(code for code, _ in vectors)
    formats = lanes_of(e5m2 for _, e5m2 in vectors)
    await check_combinational(
        dut, "widen_fp8", [("i_fp8", 8, codes), ("i_fp8_e5m2", 1, formats)], [("o_fp8_wide", 32)],
        lambda code, e5m2: (model.fp8_to_fp32(code, e5m2),),
    )


@cocotb.test()
async def narrow_cases(dut):
    """FP32 to FP16 and BF16 on edges, every exponent near the FP16 range, ties and random values."""
    await start(dut)
    rng = random.Random(SEED + 7)
    values = list(EDGE32)
    for _ in range(RANDOM_VECTORS):
        pick = rng.random()
        if pick < 0.4:
            # FP16 subnormal, normal and overflow range
            value = random_exponent_operand(rng, list(range(96, 145)))
        elif pick < 0.6:
            # Exact ties for both formats
            value = random_exponent_operand(rng, list(range(96, 145))) & ~0x1FFF | rng.choice([0x1000, 0x0000, 0x3000])
            value = value & ~0xFFFF | rng.choice([0x8000, 0x18000, 0x0000, 0x7FFF, 0x8001])
        else:
            value = random32(rng)
        values.append(value)
    await check_combinational(
        dut, "narrow", [("i_narrow", 32, lanes_of(values))], [("o_narrow_half", 16), ("o_narrow_brain", 16)],
        lambda value: (model.fp32_to_fp16(value), model.fp32_to_bf16(value)),
    )
