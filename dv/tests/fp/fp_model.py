"""Reference arithmetic for the FP32 datapath, from softfloatpy and exact integers."""

import math
import struct

import ml_dtypes
import numpy as np
import softfloatpy as sf

FP32_QNAN = 0x7FC00000
FP16_QNAN = 0x7E00
BF16_QNAN = 0x7FC0
MASK32 = 0xFFFFFFFF


def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def _bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def canonical32(bits):
    return FP32_QNAN if is_nan32(bits) else bits


sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def fma(a, b, c):
    return canonical32(_bits(sf.f32_mul_add(_f32(a), _f32(b), _f32(c))))


def add(a, b):
    return canonical32(_bits(sf.f32_add(_f32(a), _f32(b))))


def dequant(scale, q, bias):
    return canonical32(_bits(sf.f32_mul_add(_f32(scale), sf.ui32_to_f32(sf.UInt32.from_int(q)), _f32(bias))))


def maximum_number(a, b):
    """IEEE 754-2019 maximumNumber with the canonical NaN for two NaNs."""
    a_nan, b_nan = is_nan32(a), is_nan32(b)
    if a_nan and b_nan:
        return FP32_QNAN
    if a_nan:
        return b
    if b_nan:
        return a
    if sf.f32_lt_quiet(_f32(a), _f32(b)):
        return b
    if sf.f32_lt_quiet(_f32(b), _f32(a)):
        return a
    # Equal: only the zeros differ, and +0 wins
    return a if a >> 31 == 0 else b


def fp16_to_fp32(bits):
    return canonical32(_bits(sf.f16_to_f32(_f16(bits))))


def bf16_to_fp32(bits):
    return canonical32(_bits(sf.bf16_to_f32(_bf16(bits))))


def fp8_to_fp32(code, e5m2):
    kind = ml_dtypes.float8_e5m2 if e5m2 else ml_dtypes.float8_e4m3fn
    value = np.array([code], dtype=np.uint8).view(kind).astype(np.float32)
    return canonical32(int(value.view(np.uint32)[0]))


def fp32_to_fp16(bits):
    if is_nan32(bits):
        return FP16_QNAN
    return _bits(sf.f32_to_f16(_f32(bits)))


def fp32_to_bf16(bits):
    if is_nan32(bits):
        return BF16_QNAN
    return _bits(sf.f32_to_bf16(_f32(bits)))


# Mean, defined to the bit by the specification

RECIP_VALUE = [(2 * (1 << 40) + (256 + k)) // (2 * (256 + k)) for k in range(257)]
RECIP_SLOPE = [RECIP_VALUE[i] - RECIP_VALUE[i + 1] for i in range(256)]


def recip(count):
    """Return (R, e) for 1 <= count <= 65535."""
    shift = count.bit_length() - 1
    normalized = count << (15 - shift)
    index = (normalized >> 7) & 0xFF
    fraction = normalized & 0x7F
    seed = RECIP_VALUE[index] - ((RECIP_SLOPE[index] * fraction) >> 7)
    check = normalized * seed
    error = (1 << 48) - check
    return (seed * error) >> 46, shift


def round_scaled(sign, integer, exponent):
    """FP32 bits of (-1)^sign x integer x 2^exponent, round to nearest even."""
    if integer == 0:
        return sign << 31
    top = integer.bit_length() - 1 + exponent
    quantum = max(top, -126) - 23
    drop = quantum - exponent
    if drop <= 0:
        significand = integer << -drop
    else:
        significand = integer >> drop
        remainder = integer & ((1 << drop) - 1)
        half = 1 << (drop - 1)
        if remainder > half or (remainder == half and significand & 1):
            significand += 1
    biased = quantum + 23 + 127
    if significand >= 1 << 24:
        significand >>= 1
        biased += 1
    if biased >= 255:
        return (sign << 31) | 0x7F800000
    if significand < 1 << 23:
        return (sign << 31) | significand
    return (sign << 31) | (biased << 23) | (significand - (1 << 23))


def mean_scale(total, recip_value, shift):
    """s x R x 2^-(33 + e), exact product rounded once."""
    sign, exponent, fraction = total >> 31, (total >> 23) & 0xFF, total & 0x7FFFFF
    if exponent == 0xFF:
        return FP32_QNAN if fraction else total
    if exponent == 0 and fraction == 0:
        return total
    significand = fraction | (1 << 23) if exponent else fraction
    return round_scaled(sign, significand * recip_value, max(exponent, 1) - 127 - 23 - 33 - shift)


def mean(total, count):
    if count == 0:
        return 0
    recip_value, shift = recip(count)
    return mean_scale(total, recip_value, shift)


def to_float(bits):
    return struct.unpack(">f", bits.to_bytes(4, "big"))[0]


def from_float(value):


    return int.from_bytes(struct.pack(">f", value), "big")


def ulp32(value):
    """Spacing of FP32 numbers at the magnitude of a float64 value."""


    if value == 0:
        return 2.0**-149
    return 2.0 ** (max(math.frexp(abs(value))[1] - 1, -126) - 23)
