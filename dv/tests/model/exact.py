"""Exact rational arithmetic and round-to-nearest-even, independent of softfloat."""

from fractions import Fraction


def decode(bits, exp_bits, man_bits):
    """Fraction of a finite binary float, or None for NaN and infinity."""
    sign = -1 if bits >> (exp_bits + man_bits) else 1
    exponent = (bits >> man_bits) & ((1 << exp_bits) - 1)
    mantissa = bits & ((1 << man_bits) - 1)
    bias = (1 << (exp_bits - 1)) - 1
    if exponent == (1 << exp_bits) - 1:
        return None
    if exponent == 0:
        return sign * Fraction(mantissa, 1 << (man_bits + bias - 1))
    value = Fraction((1 << man_bits) | mantissa, 1 << man_bits)
    shift = exponent - bias
    return sign * (value * (1 << shift) if shift >= 0 else value / (1 << -shift))


def round_rne(value, exp_bits, man_bits, negative_zero=False):
    """Bits of a Fraction rounded once to nearest even, subnormals and overflow included."""
    sign = 1 if value < 0 or (value == 0 and negative_zero) else 0
    magnitude = abs(Fraction(value))
    bias = (1 << (exp_bits - 1)) - 1
    top = sign << (exp_bits + man_bits)
    if magnitude == 0:
        return top

    # Scale to an integer significand at the binary point of the result's ulp
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, 1 - bias)
    ulp = Fraction(2) ** (exponent - man_bits)
    scaled = magnitude / ulp
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    if whole == 1 << (man_bits + 1):
        whole >>= 1
        exponent += 1
    if exponent > bias:
        return top | (((1 << exp_bits) - 1) << man_bits)
    if whole < 1 << man_bits:
        return top | whole
    return top | ((exponent + bias) << man_bits) | (whole - (1 << man_bits))


def f32(bits):
    return decode(bits, 8, 23)


def to_f32(value, negative_zero=False):
    return round_rne(value, 8, 23, negative_zero)


def to_f16(value, negative_zero=False):
    return round_rne(value, 5, 10, negative_zero)


def to_bf16(value, negative_zero=False):
    return round_rne(value, 8, 7, negative_zero)
