"""Reference square root and division from softfloatpy, and an exact integer check of square roots."""

import numpy as np
import softfloatpy as sf

FP32_QNAN = 0x7FC00000
MASK32 = 0xFFFFFFFF

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def _f32(bits):
    return sf.Float32.from_bytes(int(bits).to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def canonical32(bits):
    return FP32_QNAN if is_nan32(bits) else bits


def sqrt(x):
    return canonical32(_bits(sf.f32_sqrt(_f32(x))))


def div(a, b):
    return canonical32(_bits(sf.f32_div(_f32(a), _f32(b))))


def mul(a, b):
    return canonical32(_bits(sf.f32_mul(_f32(a), _f32(b))))


def sqrt_bracket_errors(operands, results):
    """Indices where results is not the correctly rounded root of positive finite non-zero operands.

    With x = M 2^k and r = R 2^j (R of 24 bits), r is correct exactly when
    (r - h)^2 < x < (r + h)^2, h being half the spacing of FP32 values on
    each side of r. Scaled by 2^(4 - 2j) this is lo < M 2^(k - 2j + 4) < hi
    with lo = (4R - 2)^2, or (4R - 1)^2 when R = 2^23 and the spacing below
    is half as wide, and hi = (4R + 2)^2. Every term of a right result stays below 2^53.
    """
    x = np.asarray(operands, dtype=np.uint64)
    r = np.asarray(results, dtype=np.uint64)
    x_exp = ((x >> 23) & 0xFF).astype(np.int64)
    x_sig = np.where(x_exp == 0, x & 0x7FFFFF, (x & 0x7FFFFF) | (1 << 23))
    k = np.maximum(x_exp, 1) - 150
    r_exp = ((r >> 23) & 0xFF).astype(np.int64)
    r_sig = (r & 0x7FFFFF) | (1 << 23)
    j = r_exp - 150
    shift = k - 2 * j + 4

    # A result far off would shift x past 64 bits; it is wrong in any case
    shape_ok = (r >> 31 == 0) & (r_exp >= 1) & (r_exp <= 254) & (shift >= 0) & (shift <= 62)
    headroom = np.where(shape_ok, 62 - shift, 0).astype(np.uint64)
    shape_ok &= (x_sig >> headroom) == 0
    scaled = x_sig << np.where(shape_ok, shift, 0).astype(np.uint64)
    low_side = np.where(r_sig == 1 << 23, 4 * r_sig - 1, 4 * r_sig - 2)
    high_side = 4 * r_sig + 2
    ok = shape_ok & (low_side * low_side < scaled) & (scaled < high_side * high_side)
    return np.nonzero(~ok)[0]


# The update step of one entry, as the specification's Update step gives it

def add(a, b):
    return canonical32(_bits(sf.f32_add(_f32(a), _f32(b))))


def mul_add(a, b, c):
    return canonical32(_bits(sf.f32_mul_add(_f32(a), _f32(b), _f32(c))))


def sum_of_squares(grad):
    """S over a balanced tree of 512 leaves, square k at leaf k and +0 past D."""
    level = [mul(g, g) for g in grad] + [0] * (512 - len(grad))
    while len(level) > 1:
        level = [add(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    return level[0]


def update_step(grad, row, momentum, lr, eps):
    """Return the new row, m' and the scalars of the step."""
    from nh_model.fp import mean_scale

    s = sum_of_squares(grad)
    g = mean_scale(s, len(grad))
    new_momentum = add(momentum, g)
    d = sqrt(new_momentum)
    e = add(d, eps)
    mult = div(lr, e)
    new_row = [mul_add(mult ^ 0x80000000, grad[k], row[k]) for k in range(len(grad))]
    return new_row, new_momentum, {"s": s, "g": g, "d": d, "e": e, "mult": mult}
