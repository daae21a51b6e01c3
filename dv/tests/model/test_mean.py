"""Mean reciprocal and scaling against exact arithmetic and the float64 quotient."""

import random
from fractions import Fraction

import numpy as np
import pytest
import softfloatpy as sf

from exact import f32, to_f32
from nh_model import fp

MAX_LEN = 65535


def ulp32(bits):
    """Size of one ulp at a finite FP32 value."""
    exponent = max((bits >> 23) & 0xFF, 1)
    return Fraction(2) ** (exponent - 127 - 23)


def independent_mean(sum_bits, n):
    r, e = fp.mean_reciprocal(n)
    return to_f32(f32(sum_bits) * r / Fraction(2) ** (33 + e), negative_zero=bool(sum_bits >> 31))


def test_table_ends():
    assert fp.RECIP_V[0] == 2 ** 32
    assert fp.RECIP_V[256] == 2 ** 31
    assert len(fp.RECIP_D) == 256
    assert all(d > 0 for d in fp.RECIP_D)


def test_reciprocal_of_one():
    assert fp.mean_reciprocal(1) == (2 ** 33, 0)


@pytest.mark.parametrize("e", range(16))
def test_power_of_two_reciprocal(e):
    assert fp.mean_reciprocal(1 << e) == (2 ** 33, e)


def test_reciprocal_bounds():
    # R is below 2^48 / M for every n, and close enough for 1 ulp
    for n in range(1, MAX_LEN + 1):
        r, e = fp.mean_reciprocal(n)
        m = n << (15 - e)
        exact = Fraction(2 ** 48, m)
        assert abs(r - exact) / exact < Fraction(1, 2 ** 25), n


def worst_sums(n):
    """Sums at the mantissa ends, near quotient ties, and some random ones."""
    rng = random.Random(n)
    sums = [0x3F800000, 0x3FFFFFFF, 0x4B7FFFFF, 0x00800000, 0x7F7FFFFF, 0xC0490FDB]
    # s/n just off a tie: q x n with q ending in a half ulp
    q = 0x3F800001 + rng.randrange(1 << 20)
    value = f32(q) * n
    sums.append(to_f32(value))
    sums += [rng.randrange(0x00800000, 0x7F000000) | (rng.getrandbits(1) << 31) for _ in range(2)]
    return sums


def test_mean_sweep_within_one_ulp():
    """Every n from 1 to 65,535 against the float64 quotient."""
    worst = Fraction(0)
    for n in range(1, MAX_LEN + 1):
        for s in worst_sums(n):
            got = fp.mean_scale(s, n)
            quotient = Fraction(float(np.float64(fp.bits_f32(s)) / np.float64(n)))
            error = abs(f32(got) - quotient) / ulp32(got)
            worst = max(worst, error)
            assert error <= 1, (n, hex(s), hex(got))
    assert worst > 0


@pytest.mark.parametrize("e", range(16))
def test_power_of_two_is_correctly_rounded(e):
    rng = random.Random(e)
    n = 1 << e
    cases = [0x00000001, 0x00000003, 0x00800001, 0x3F800000, 0x7F7FFFFF, 0x80000005]
    cases += [rng.getrandbits(32) & 0xFF7FFFFF for _ in range(200)]
    for s in cases:
        if fp.is_nan32(s) or fp.is_inf32(s):
            continue
        expected = fp.from_sf(sf.f32_div(fp.to_sf(s), fp.to_sf(fp.f32_bits(n))))
        assert fp.mean_scale(s, n) == expected, (n, hex(s))


def test_exact_quotients_for_every_n():
    """s = q x n with s representable: the result is q exactly."""
    rng = random.Random(7)
    for n in range(1, MAX_LEN + 1):
        for _ in range(2):
            # q with at most 8 significant bits keeps q x n within 24 bits
            q = Fraction(rng.randrange(1, 256), 1 << rng.randrange(0, 40))
            q = q if rng.getrandbits(1) else -q
            s = to_f32(q * n)
            assert f32(s) == q * n
            assert fp.mean_scale(s, n) == to_f32(q), (n, q)


def test_subnormal_examples():
    assert fp.mean_scale(0x00000001, 2) == 0x00000000
    assert fp.mean_scale(0x00000003, 2) == 0x00000002
    assert fp.mean_scale(0x80000001, 2) == 0x80000000


def test_special_sums():
    assert fp.mean_scale(0x7F800000, 3) == 0x7F800000
    assert fp.mean_scale(0xFF800000, 3) == 0xFF800000
    assert fp.mean_scale(0x7F800001, 3) == fp.QNAN32
    assert fp.mean_scale(0xFFC12345, 3) == fp.QNAN32
    assert fp.mean_scale(0x00000000, 3) == 0x00000000
    assert fp.mean_scale(0x80000000, 3) == 0x80000000
    assert fp.mean_scale(0x3F800000, 0) == 0x00000000


def test_against_integer_rounding():
    """The binary128 path against rounding of the exact rational."""
    rng = random.Random(11)
    for _ in range(20000):
        n = rng.randrange(1, MAX_LEN + 1)
        s = rng.getrandbits(32)
        if fp.is_nan32(s) or fp.is_inf32(s):
            continue
        assert fp.mean_scale(s, n) == independent_mean(s, n), (n, hex(s))
    # Results in and around the subnormal range
    for _ in range(20000):
        n = rng.randrange(1, MAX_LEN + 1)
        s = rng.randrange(0, 0x02000000) | (rng.getrandbits(1) << 31)
        assert fp.mean_scale(s, n) == independent_mean(s, n), (n, hex(s))
