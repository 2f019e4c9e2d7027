"""Mu-law code and expansion of the interface specification, Section 3.3."""

import numpy as np

SEGMENTS = 8
FULL_SCALE = 32768


def rne_div(value, divisor):
    """Round value / divisor to nearest, ties to even (value >= 0)."""
    quotient, remainder = np.divmod(value, divisor)
    up = (2 * remainder > divisor) | ((2 * remainder == divisor) & (quotient % 2 == 1))
    return quotient + up


def bit_length(value):
    """Bit length of non-negative integers, 0 for 0."""
    value = np.asarray(value, dtype=np.int64)
    length = np.zeros(value.shape, dtype=np.int64)
    for bit in range(17):
        length = np.where(value >= (1 << bit), bit + 1, length)
    return length


def encode(x, shift, mant_w):
    """Codes (sign, segment, mantissa, MSB first) of components x at a shift."""
    x = np.asarray(x, dtype=np.int64)
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), x.shape)
    y = x * (1 << shift)
    assert np.all((y >= -FULL_SCALE) & (y < FULL_SCALE)), "shift overflows a component"
    sign = (y < 0).astype(np.int64)
    a = np.abs(y)
    q = 1 << (8 - mant_w)
    linear = a < (1 << mant_w) * q

    # Segment 0
    f_lin = rne_div(a, q)
    g_lin = np.where(f_lin == (1 << mant_w), 1, 0)
    f_lin = np.where(f_lin == (1 << mant_w), 0, f_lin)

    # Segments 1 to 7, 8 only for a = 32768
    g_log = np.maximum(bit_length(a) - 8, 1)
    f_log = rne_div(a, q * (1 << (g_log - 1))) - (1 << mant_w)
    carry = f_log == (1 << mant_w)
    g_log = np.where(carry, g_log + 1, g_log)
    f_log = np.where(carry, 0, f_log)

    g = np.where(linear, g_lin, g_log)
    f = np.where(linear, f_lin, f_log)
    saturate = (g > SEGMENTS - 1) | (a == FULL_SCALE)
    g = np.where(saturate, SEGMENTS - 1, g)
    f = np.where(saturate, (1 << mant_w) - 1, f)
    return (sign << (mant_w + 3)) | (g << mant_w) | f


def decode_magnitude(code, mant_w):
    """Magnitude v a code stands for."""
    code = np.asarray(code, dtype=np.int64)
    g = (code >> mant_w) & (SEGMENTS - 1)
    f = code & ((1 << mant_w) - 1)
    q = 1 << (8 - mant_w)
    return np.where(g == 0, f * q, ((1 << mant_w) + f) * q * (1 << np.maximum(g - 1, 0)))


def segment_step(code, mant_w):
    """Step between neighbouring codes of the code's segment."""
    g = (np.asarray(code, dtype=np.int64) >> mant_w) & (SEGMENTS - 1)
    return (1 << (8 - mant_w)) * (1 << np.maximum(g - 1, 0))


def expand(code, shift, mant_w):
    """Expanded component x' of a code at a shift."""
    code = np.asarray(code, dtype=np.int64)
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), code.shape)
    v = decode_magnitude(code, mant_w)
    rounded = np.where(shift == 0, v, (v + ((1 << shift) >> 1)) >> shift)
    negative = (code >> (mant_w + 3)) & 1
    return np.where(negative == 1, -rounded, rounded)


def largest_magnitude(mant_w):
    return int(decode_magnitude((SEGMENTS << mant_w) - 1, mant_w))


def legal_pairs():
    """Every (x, s) whose one's-complement magnitude fits 15 - s bits."""
    xs = []
    ss = []
    for shift in range(16):
        bits = 15 - shift
        values = np.arange(-(1 << bits), 1 << bits, dtype=np.int64)
        xs.append(values)
        ss.append(np.full(values.shape, shift, dtype=np.int64))
    return np.concatenate(xs), np.concatenate(ss)
