"""FP32 steps and format conversions against independent values."""

import random
from fractions import Fraction

import pytest
import softfloatpy as sf

from exact import decode, f32, to_bf16, to_f16, to_f32
from nh_model import fp

SPECIAL32 = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000, 0xBF800000,
             0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x33800000, 0x477FF000, 0x477FF001, 0x38800000,
             0x387FC000, 0x33000000, 0x33000001, 0x3F808000, 0x3F818000, 0x3F80C000, 0x7F7F8000, 0x7F7F7FFF]


def fma_exact(a, b, c):
    fa, fb, fc = f32(a), f32(b), f32(c)
    value = fa * fb + fc
    if value == 0:
        product_negative = (a >> 31) != (b >> 31)
        if fa * fb == 0 and fc == 0:
            negative = product_negative and bool(c >> 31)
        else:
            negative = False
        return to_f32(0, negative)
    return to_f32(value)


def random_finite(rng):
    while True:
        bits = rng.getrandbits(32)
        if not (fp.is_nan32(bits) or fp.is_inf32(bits)):
            return bits


# Reduction steps

def test_add_matches_exact_rounding():
    rng = random.Random(1)
    for _ in range(20000):
        a, b = random_finite(rng), random_finite(rng)
        # Bring exponents together so the sums are interesting
        b = (b & 0x807FFFFF) | (min(max(((a >> 23) & 0xFF) + rng.randrange(-30, 31), 0), 254) << 23)
        got = fp.add(a, b)
        exact = f32(a) + f32(b)
        if exact == 0:
            expected = 0x80000000 if (a == 0x80000000 and b == 0x80000000) else 0
        else:
            expected = to_f32(exact)
        assert got == expected, (hex(a), hex(b))


def test_add_zero_signs():
    assert fp.add(fp.POS_ZERO, fp.NEG_ZERO) == fp.POS_ZERO
    assert fp.add(fp.NEG_ZERO, fp.NEG_ZERO) == fp.NEG_ZERO
    assert fp.add(0x3F800000, 0xBF800000) == fp.POS_ZERO


def test_add_special():
    assert fp.add(0x7F800000, 0xFF800000) == fp.QNAN32
    assert fp.add(0x7F800001, 0x3F800000) == fp.QNAN32
    assert fp.add(0x7F7FFFFF, 0x7F7FFFFF) == 0x7F800000


FMA_CASES = [
    # One rounding keeps a result that two roundings lose
    (0x3F800001, 0x3F7FFFFE, 0xBF800000),
    (0x3F800001, 0x3F800001, 0xBF800000),
    # Product far below one ulp of the addend
    (0x00000001, 0x00000001, 0x3F800000),
    (0x20000000, 0x20000000, 0x00000000),
    # Subnormal result
    (0x1A000000, 0x1A000000, 0x00000000),
    (0x00800000, 0x3F000000, 0x00000000),
    # Overflow
    (0x7F7FFFFF, 0x40000000, 0x00000000),
    # Zero signs
    (0x80000000, 0x3F800000, 0x00000000),
    (0x80000000, 0x3F800000, 0x80000000),
    (0x3F800000, 0x3F800000, 0xBF800000),
]


@pytest.mark.parametrize("a,b,c", FMA_CASES)
def test_fma_edges(a, b, c):
    assert fp.fma(a, b, c) == fma_exact(a, b, c)


def test_fma_random():
    rng = random.Random(2)
    for _ in range(20000):
        a, b = random_finite(rng), random_finite(rng)
        # Keep the product in range and near the addend
        a = (a & 0x807FFFFF) | (rng.randrange(100, 155) << 23)
        b = (b & 0x807FFFFF) | (rng.randrange(100, 155) << 23)
        product = f32(a) * f32(b)
        c = to_f32(-product * Fraction(rng.randrange(1, 1 << 20), 1 << 20))
        assert fp.fma(a, b, c) == fma_exact(a, b, c), (hex(a), hex(b), hex(c))


def test_fma_invalid():
    assert fp.fma(0x7F800000, 0x00000000, 0x3F800000) == fp.QNAN32
    assert fp.fma(0x7FC00001, 0x3F800000, 0x3F800000) == fp.QNAN32


MAX_CASES = [
    (0x3F800000, 0x40000000, 0x40000000),
    (0xBF800000, 0xC0000000, 0xBF800000),
    (0x00000000, 0x80000000, 0x00000000),
    (0x80000000, 0x00000000, 0x00000000),
    (0x80000000, 0x80000000, 0x80000000),
    (0x7FC00000, 0x3F800000, 0x3F800000),
    (0xBF800000, 0x7F800001, 0xBF800000),
    (0x7F800001, 0xFFC00000, fp.QNAN32),
    (0xFF800000, 0x80000001, 0x80000001),
    (0x7F800000, 0x7F7FFFFF, 0x7F800000),
    (0x00000001, 0x80000001, 0x00000001),
]


@pytest.mark.parametrize("a,b,expected", MAX_CASES)
def test_maximum_number(a, b, expected):
    assert fp.maximum_number(a, b) == expected
    assert fp.maximum_number(b, a) == expected


def test_maximum_number_random():
    rng = random.Random(3)
    for _ in range(5000):
        a, b = random_finite(rng), random_finite(rng)
        expected = a if f32(a) > f32(b) else b
        if f32(a) == f32(b):
            expected = fp.maximum_number(a, b)
            assert expected in (a, b)
        assert fp.maximum_number(a, b) == expected


# Conversions

def test_widen_fp16_exhaustive():
    for bits in range(1 << 16):
        got = fp.widen_fp16(bits)
        value = decode(bits, 5, 10)
        if value is None and bits & 0x3FF:
            assert got == fp.QNAN32
        elif value is None:
            assert got == (0xFF800000 if bits >> 15 else 0x7F800000)
        else:
            assert got == to_f32(value, negative_zero=bool(bits >> 15)), hex(bits)
        if value is not None or not bits & 0x3FF:
            assert got == fp.from_sf(sf.f16_to_f32(sf.Float16.from_bytes(bits.to_bytes(2, "big"))))


def test_widen_bf16_exhaustive():
    for bits in range(1 << 16):
        got = fp.widen_bf16(bits)
        if (bits & 0x7F80) == 0x7F80 and bits & 0x7F:
            assert got == fp.QNAN32
        else:
            assert got == bits << 16, hex(bits)


def fp8_expected(code, exp_bits, man_bits, nan_codes, inf_codes):
    if code & 0x7F in nan_codes:
        return fp.QNAN32
    if code & 0x7F in inf_codes:
        return 0xFF800000 if code >> 7 else 0x7F800000
    # E4M3 keeps exponent 15 for numbers, so decode it as a wider field would
    sign = -1 if code >> 7 else 1
    exponent = (code >> man_bits) & ((1 << exp_bits) - 1)
    mantissa = code & ((1 << man_bits) - 1)
    bias = (1 << (exp_bits - 1)) - 1
    if exponent == 0:
        value = Fraction(mantissa, 1 << man_bits) * Fraction(2) ** (1 - bias)
    else:
        value = Fraction((1 << man_bits) | mantissa, 1 << man_bits) * Fraction(2) ** (exponent - bias)
    return to_f32(sign * value, negative_zero=bool(code >> 7))


def test_widen_e4m3_exhaustive():
    for code in range(256):
        assert fp.widen_e4m3(code) == fp8_expected(code, 4, 3, {0x7F}, set()), hex(code)


def test_widen_e5m2_exhaustive():
    for code in range(256):
        assert fp.widen_e5m2(code) == fp8_expected(code, 5, 2, {0x7D, 0x7E, 0x7F}, {0x7C}), hex(code)


@pytest.mark.parametrize("widen, code, bits", [
    (fp.widen_e4m3, 0x01, 0x3B000000), (fp.widen_e4m3, 0x7E, 0x43E00000), (fp.widen_e4m3, 0x80, 0x80000000),
    (fp.widen_e4m3, 0x7F, 0x7FC00000), (fp.widen_e4m3, 0xFF, 0x7FC00000), (fp.widen_e5m2, 0x01, 0x37800000),
    (fp.widen_e5m2, 0x7B, 0x47600000), (fp.widen_e5m2, 0x7C, 0x7F800000), (fp.widen_e5m2, 0xFC, 0xFF800000),
    (fp.widen_e5m2, 0x7D, 0x7FC00000), (fp.widen_e5m2, 0xFF, 0x7FC00000), (fp.widen_e5m2, 0xFD, 0x7FC00000),
])
def test_widen_fp8_examples(widen, code, bits):
    assert widen(code) == bits


def narrow_cases():
    rng = random.Random(4)
    cases = list(SPECIAL32)
    for _ in range(20000):
        bits = rng.getrandbits(32)
        # Many near the FP16 range, where rounding and subnormals happen
        if rng.getrandbits(1):
            bits = (bits & 0x807FFFFF) | (rng.randrange(96, 145) << 23)
        cases.append(bits)
    return cases


def test_narrow_fp16():
    for bits in narrow_cases():
        got = fp.narrow_fp16(bits)
        if fp.is_nan32(bits):
            assert got == fp.QNAN16
            continue
        value = f32(bits)
        if value is None:
            assert got == (0xFC00 if bits >> 31 else 0x7C00)
            continue
        assert got == to_f16(value, negative_zero=bool(bits >> 31)), hex(bits)
        soft = int.from_bytes(sf.f32_to_f16(fp.to_sf(bits)).to_bytes(), "big")
        assert got == soft, hex(bits)


def test_narrow_bf16():
    for bits in narrow_cases():
        got = fp.narrow_bf16(bits)
        if fp.is_nan32(bits):
            assert got == fp.QNAN_BF16
            continue
        value = f32(bits)
        if value is None:
            assert got == (0xFF80 if bits >> 31 else 0x7F80)
            continue
        assert got == to_bf16(value, negative_zero=bool(bits >> 31)), hex(bits)
        soft = int.from_bytes(sf.f32_to_bf16(fp.to_sf(bits)).to_bytes(), "big")
        assert got == soft, hex(bits)


def test_narrow_examples():
    # Ties to even, overflow to infinity, smallest subnormals
    assert fp.narrow_bf16(0x3F808000) == 0x3F80
    assert fp.narrow_bf16(0x3F818000) == 0x3F82
    assert fp.narrow_bf16(0x7F7FFFFF) == 0x7F80
    assert fp.narrow_fp16(0x477FF000) == 0x7C00
    assert fp.narrow_fp16(0x477FEFFF) == 0x7BFF
    assert fp.narrow_fp16(0x33800000) == 0x0001
    assert fp.narrow_fp16(0x33000000) == 0x0000
    assert fp.narrow_fp16(0x33000001) == 0x0001
    assert fp.narrow_fp16(0xB3C00000) == 0x8002

