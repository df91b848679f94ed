# =============================================================================
# fp.py : binary32 and binary16 arithmetic with flush to zero
# =============================================================================

import numpy as np

CANONICAL_NAN = 0x7FC00000
HALF_NAN = 0x7E00
SIGN = 0x80000000
ONE = 0x3F800000
TWO = 0x40000000
F_256 = 0x43800000
F_INV_256 = 0x3B800000

MIN_NORMAL = 2.0 ** -126
# Exact products below this round to a value under 2^-126 at 24 bits
MUL_FLUSH_LIMIT = 2.0 ** -126 - 2.0 ** -151
HALF_FLUSH_LIMIT = 2.0 ** -14 - 2.0 ** -26


def bits(value):
    """binary32 bits of a Python number, rounded to nearest even."""
    return int(np.float32(value).view(np.uint32))


def value(pattern):
    return float(np.asarray(pattern, dtype=np.uint32).view(np.float32))


def _u32(x):
    return np.asarray(x, dtype=np.uint32)


def is_nan(x):
    x = _u32(x)
    return ((x & 0x7F800000) == 0x7F800000) & ((x & 0x007FFFFF) != 0)


def flush(x):
    x = _u32(x)
    return np.where((x & 0x7F800000) == 0, x & SIGN, x).astype(np.uint32)


def neg(x):
    return (_u32(x) ^ np.uint32(SIGN)).astype(np.uint32)


def _finish(result, nan_in):
    result = np.where((result & 0x7F800000) == 0, result & SIGN, result)
    result = np.where(is_nan(result) | nan_in, CANONICAL_NAN, result)
    return result.astype(np.uint32)


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
def fadd(a, b):
    # A sum of two normal binary32 values below 2^-126 is an exact subnormal,
    # so an IEEE add followed by flushing its subnormal result is exact here.
    a = flush(a)
    b = flush(b)
    with np.errstate(all="ignore"):
        total = a.view(np.float32) + b.view(np.float32)
    return _finish(_u32(total.view(np.uint32)), is_nan(a) | is_nan(b))


def fmul(a, b):
    # The product of two 24-bit significands is exact in binary64. IEEE
    # rounding gives 2^-126 for some exact values that round below it at
    # 24 bits with an unbounded exponent, so those are flushed here.
    a = flush(a)
    b = flush(b)
    with np.errstate(all="ignore"):
        exact = a.view(np.float32).astype(np.float64) * b.view(np.float32).astype(np.float64)
        rounded = _u32(exact.astype(np.float32).view(np.uint32))
    boundary = ((rounded & 0x7FFFFFFF) == 0x00800000) & (np.abs(exact) < MUL_FLUSH_LIMIT)
    rounded = np.where(boundary, rounded & SIGN, rounded)
    return _finish(_u32(rounded), is_nan(a) | is_nan(b))


def i2f(n):
    return _u32(np.asarray(n, dtype=np.int64).astype(np.float32).view(np.uint32))


def rint(x):
    """Finite binary32 to integer, ties to even."""
    return np.rint(flush(x).view(np.float32)).astype(np.int64)


def _order_key(x):
    magnitude = (x & 0x7FFFFFFF).astype(np.int64)
    return np.where((x & SIGN) != 0, -magnitude - 1, magnitude)


def fmin(a, b):
    a = flush(a)
    b = flush(b)
    result = np.where(_order_key(b) < _order_key(a), b, a)
    return _finish(_u32(result), is_nan(a) | is_nan(b))


def fmax(a, b):
    a = flush(a)
    b = flush(b)
    result = np.where(_order_key(b) > _order_key(a), b, a)
    return _finish(_u32(result), is_nan(a) | is_nan(b))


def as_float(x):
    """Flushed binary32 bits as numpy float32, for comparisons."""
    return flush(x).view(np.float32)


# -----------------------------------------------------------------------------
# Reciprocal
# -----------------------------------------------------------------------------
SEED_TABLE = tuple((2 ** 19 + 257 + 2 * i) // (2 * (257 + 2 * i)) for i in range(128))


def recip_seed(d):
    d = int(d)
    exponent = (d >> 23) & 0xFF
    index = (d >> 16) & 0x7F
    return (d & SIGN) | ((253 - exponent) << 23) | ((SEED_TABLE[index] - 512) << 14)


def recip(d):
    y = _u32(recip_seed(d))
    for _ in range(2):
        t = fmul(d, y)
        u = fadd(TWO, neg(t))
        y = fmul(y, u)
    return y


# -----------------------------------------------------------------------------
# Normalized and binary16 channels
# -----------------------------------------------------------------------------
def nearest_f32(numerator, denominator):
    """binary32 bits nearest to a positive rational, ties to even."""
    if numerator == 0:
        return 0
    shift = 0
    while (numerator << max(shift, 0)) < (denominator << 23) << max(-shift, 0):
        shift += 1
    while (numerator << max(shift, 0)) >= (denominator << 24) << max(-shift, 0):
        shift -= 1
    scaled_num = numerator << max(shift, 0)
    scaled_den = denominator << max(-shift, 0)
    mantissa, remainder = divmod(scaled_num, scaled_den)
    if 2 * remainder > scaled_den or (2 * remainder == scaled_den and mantissa & 1):
        mantissa += 1
    exponent = 23 - shift
    if mantissa == 1 << 24:
        mantissa >>= 1
        exponent += 1
    return ((exponent + 127) << 23) | (mantissa & 0x7FFFFF)


UNORM_TABLES = {n: np.array([nearest_f32(v, (1 << n) - 1) for v in range(1 << n)], dtype=np.uint32)
                for n in (2, 8, 10)}


def unorm_to_f32(code, n):
    return UNORM_TABLES[n][np.asarray(code, dtype=np.int64)]


def clamp01(x):
    x = flush(x)
    low = is_nan(x) | ((x & SIGN) != 0) | (x == 0)
    high = (~low) & (x.view(np.float32) > 1.0)
    return np.where(low, 0, np.where(high, ONE, x)).astype(np.uint32)


def f32_to_unorm(x, n):
    return rint(fmul(clamp01(x), bits((1 << n) - 1)))


def f16_to_f32(h):
    h = np.asarray(h, dtype=np.uint16)
    exponent = (h >> 10) & 0x1F
    sign = (h.astype(np.uint32) & 0x8000) << 16
    converted = _u32(h.view(np.float16).astype(np.float32).view(np.uint32))
    result = np.where(exponent == 0, sign, converted)
    result = np.where((exponent == 0x1F) & ((h & 0x3FF) != 0), CANONICAL_NAN, result)
    return result.astype(np.uint32)


def f32_to_f16(x):
    x = flush(x)
    with np.errstate(all="ignore"):
        half = x.view(np.float32).astype(np.float16).view(np.uint16).astype(np.uint32)
    sign = (half & 0x8000)
    tiny = ((half & 0x7C00) == 0) | (((half & 0x7FFF) == 0x0400)
                                     & (np.abs(x.view(np.float32).astype(np.float64)) < HALF_FLUSH_LIMIT))
    half = np.where(tiny, sign, half)
    half = np.where(is_nan(x), HALF_NAN, half)
    return half.astype(np.uint16)
