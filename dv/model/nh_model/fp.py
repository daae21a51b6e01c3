"""FP32 arithmetic of the engine, bit-exact, on top of softfloatpy."""

import ml_dtypes
import numpy as np
import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7E00
QNAN_BF16 = 0x7FC0
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


# Bit patterns and softfloat values

def to_sf(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def from_sf(value):
    bits = int.from_bytes(value.to_bytes(), "big")
    return canonical(bits)


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_inf32(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_zero32(bits):
    return (bits & 0x7FFFFFFF) == 0


def canonical(bits):
    return QNAN32 if is_nan32(bits) else bits


def f32_bits(value):
    return int(np.float32(value).view(np.uint32))


def bits_f32(bits):
    return np.uint32(bits).view(np.float32)


# Reduction steps

def add(acc, x):
    return from_sf(sf.f32_add(to_sf(acc), to_sf(x)))


def fma(a, b, c):
    """a x b + c with one rounding."""
    return from_sf(sf.f32_mul_add(to_sf(a), to_sf(b), to_sf(c)))


def mul(a, b):
    return from_sf(sf.f32_mul(to_sf(a), to_sf(b)))


def div(a, b):
    return from_sf(sf.f32_div(to_sf(a), to_sf(b)))


def sqrt(a):
    return from_sf(sf.f32_sqrt(to_sf(a)))


def neg(a):
    """Sign flipped, also on a NaN, as the update step's -mult."""
    return (a ^ 0x80000000) & 0xFFFFFFFF


def maximum_number(a, b):
    """IEEE 754-2019 maximumNumber with +0 above -0 and a canonical NaN."""
    if is_nan32(a) and is_nan32(b):
        return QNAN32
    if is_nan32(a):
        return b
    if is_nan32(b):
        return a
    if is_zero32(a) and is_zero32(b):
        return NEG_ZERO if (a == NEG_ZERO and b == NEG_ZERO) else POS_ZERO
    return b if sf.f32_lt(to_sf(a), to_sf(b)) else a


# Element conversions

def widen_fp16(bits):
    value = np.array([bits], dtype=np.uint16).view(np.float16).astype(np.float32)
    return canonical(int(value.view(np.uint32)[0]))


def widen_bf16(bits):
    value = np.array([bits], dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)
    return canonical(int(value.view(np.uint32)[0]))


def widen_e4m3(code):
    value = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float32)
    return canonical(int(value.view(np.uint32)[0]))


def widen_e5m2(code):
    value = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e5m2).astype(np.float32)
    return canonical(int(value.view(np.uint32)[0]))


def narrow_fp16(bits):
    if is_nan32(bits):
        return QNAN16
    with np.errstate(over="ignore"):
        value = np.array([bits], dtype=np.uint32).view(np.float32).astype(np.float16)
    return int(value.view(np.uint16)[0])


def narrow_bf16(bits):
    if is_nan32(bits):
        return QNAN_BF16
    value = np.array([bits], dtype=np.uint32).view(np.float32).astype(ml_dtypes.bfloat16)
    return int(value.view(np.uint16)[0])


# Mean reciprocal

def recip_table():
    """V[k] for k = 0 to 256, rounded half up as the definition reads."""
    return [(2 ** 41 + (256 + k)) // (2 * (256 + k)) for k in range(257)]


RECIP_V = recip_table()
RECIP_D = [RECIP_V[k] - RECIP_V[k + 1] for k in range(256)]


def mean_reciprocal(n):
    """Return (R, e) for a bag of n rows, 1 <= n <= 65535."""
    if not 1 <= n <= 0xFFFF:
        raise ValueError(f"bag length {n} out of range")
    e = n.bit_length() - 1
    m = n << (15 - e)
    i = (m >> 7) & 0xFF
    t = m & 0x7F
    y0 = RECIP_V[i] - (RECIP_D[i] * t) // 128
    p = m * y0
    q = 2 ** 48 - p
    r = (y0 * q) >> 46
    return r, e


def _f128_pow2(exponent):
    biased = exponent + 16383
    if not 0 < biased < 0x7FFF:
        raise ValueError("power of two outside binary128")
    return sf.Float128.from_bytes((biased << 112).to_bytes(16, "big"))


def mean_scale(sum_bits, n):
    """s x R x 2^-(33 + e), rounded once to FP32 through an exact binary128 product."""
    if n == 0:
        return POS_ZERO
    if is_nan32(sum_bits):
        return QNAN32
    if is_inf32(sum_bits) or is_zero32(sum_bits):
        return sum_bits
    r, e = mean_reciprocal(n)

    # s (24 bits) x R (35 bits) and the power of two are exact in binary128
    product = sf.f128_mul(to_sf(sum_bits).to_f128(), sf.Float128.from_ui64(sf.UInt64.from_int(r)))
    product = sf.f128_mul(product, _f128_pow2(-(33 + e)))
    return from_sf(sf.f128_to_f32(product))
