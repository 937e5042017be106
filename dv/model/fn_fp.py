"""FP32 basic operations, conversions and table functions of the block, bit for bit."""
import decimal

import numpy as np

F32 = np.float32
CANONICAL_NAN = 0x7FC00000
FP16_NAN = 0x7E00
MIN_NORMAL = 2.0 ** -126


def bits(x):
    return np.asarray(x, dtype=np.float32).view(np.uint32)


def from_bits(value):
    return np.asarray(value, dtype=np.uint32).view(np.float32)


def f32(value):
    return np.asarray(value, dtype=np.float32)


def daz(x):
    """A subnormal input reads as a zero of its sign."""
    x = f32(x)
    raw = bits(x)
    subnormal = ((raw & 0x7F800000) == 0) & ((raw & 0x007FFFFF) != 0)
    return np.where(subnormal, from_bits(raw & 0x80000000), x)


def _finish(exact, rounded):
    # Flush on the exact value, canonical NaN, otherwise the IEEE result
    exact = np.asarray(exact, dtype=np.float64)
    tiny = (exact != 0) & (np.abs(exact) < MIN_NORMAL)
    signed_zero = np.where(np.signbit(exact), F32(-0.0), F32(0.0)).astype(np.float32)
    out = np.where(tiny, signed_zero, rounded).astype(np.float32)
    return np.where(np.isnan(out), from_bits(CANONICAL_NAN), out).astype(np.float32)


def add(a, b):
    a = daz(a)
    b = daz(b)
    with np.errstate(all="ignore"):
        exact = a.astype(np.float64) + b.astype(np.float64)
        rounded = (a + b).astype(np.float32)
    return _finish(exact, rounded)


def sub(a, b):
    return add(a, neg(b))


def mul(a, b):
    a = daz(a)
    b = daz(b)
    with np.errstate(all="ignore"):
        exact = a.astype(np.float64) * b.astype(np.float64)
        rounded = (a * b).astype(np.float32)
    return _finish(exact, rounded)


def neg(x):
    return from_bits(bits(x) ^ np.uint32(0x80000000))


def fabs(x):
    return from_bits(bits(x) & np.uint32(0x7FFFFFFF))


def order_key(x):
    """Total-order key of the vector unit's max."""
    raw = bits(daz(x)).astype(np.uint64)
    return np.where(raw & 0x80000000, (~raw) & 0xFFFFFFFF, raw | 0x80000000)


def vmax(a, b):
    a = daz(a)
    b = daz(b)
    return np.where(order_key(b) > order_key(a), b, a).astype(np.float32)


def greater(a, b):
    """Compare unit: a > b with subnormals as zero, +0 == -0, NaN unordered."""
    a = daz(a).astype(np.float64)
    b = daz(b).astype(np.float64)
    with np.errstate(invalid="ignore"):
        return a > b


def scale_pow2(x, k):
    """Exact scaling by 2^k with flush below 2^-126 and infinity at 2^128."""
    x = f32(x).astype(np.float64)
    value = np.ldexp(x, np.asarray(k, dtype=np.int64))
    with np.errstate(over="ignore"):
        out = value.astype(np.float32)
    tiny = (value != 0) & (np.abs(value) < MIN_NORMAL)
    out = np.where(tiny, np.where(np.signbit(value), F32(-0.0), F32(0.0)), out)
    return out.astype(np.float32)


# Conversions

def int32_to_fp32(v):
    return np.asarray(v, dtype=np.int64).astype(np.float64).astype(np.float32)


def fp16_to_fp32(h):
    """h holds FP16 bit patterns (uint16)."""
    value = np.asarray(h, dtype=np.uint16).view(np.float16).astype(np.float32)
    return np.where(np.isnan(value), from_bits(CANONICAL_NAN), value).astype(np.float32)


def fp32_to_fp16(x):
    """Returns FP16 bit patterns (uint16)."""
    x = daz(x)
    with np.errstate(over="ignore"):
        value = x.astype(np.float16)
    raw = value.view(np.uint16)
    return np.where(np.isnan(x), np.uint16(FP16_NAN), raw).astype(np.uint16)


def fp32_to_int8(x):
    x = daz(x).astype(np.float64)
    rounded = np.rint(np.nan_to_num(x, nan=0.0, posinf=127.0, neginf=-127.0))
    return np.clip(rounded, -127, 127).astype(np.int8)


# FP32 constants

ONE = from_bits(0x3F800000)
EXP_HIGH = from_bits(0x42B20000)
INV_127 = from_bits(0x3C010204)


# Tables and constants of the table functions, rhu() of their formulas

def _rhu(value):
    return int((value + decimal.Decimal("0.5")).to_integral_value(rounding=decimal.ROUND_FLOOR))


def _fixed_constants():
    with decimal.localcontext() as context:
        context.prec = 60
        two = decimal.Decimal(2)
        ln2 = two.ln()
        rcp = [_rhu(two ** 17 / (257 + 2 * i)) for i in range(128)]
        rsqrt = [_rhu(two ** 10 / (two ** (i // 64) * (129 + 2 * (i % 64)) / 128).sqrt())
                 for i in range(128)]
        exp = [_rhu(two ** 30 * two ** (decimal.Decimal(j) / 64)) for j in range(64)]
        step = ln2 / 64
        coefficients = (_rhu(two ** 29 / step), _rhu(two ** 31 * step),
                        _rhu(two ** 28 * step ** 2 / 2), _rhu(two ** 27 * step ** 3 / 6))
    return rcp, rsqrt, exp, coefficients


_RCP, _RSQRT, _EXP, _COEFFICIENTS = _fixed_constants()
RCP_TABLE = np.array(_RCP, dtype=np.int64)
RSQRT_TABLE = np.array(_RSQRT, dtype=np.int64)
EXP_TABLE = np.array(_EXP, dtype=np.int64)
INV_LN2, C1, C2, C3 = _COEFFICIENTS


# Table functions, in int64 as the vector numerics define them

def _fields(x):
    raw = bits(x).astype(np.int64)
    sign = raw >> 31
    field = (raw >> 23) & 0xFF
    mantissa = raw & 0x7FFFFF
    return raw, sign, field, mantissa


def _round_fixed(y, fraction_bits, k, sign):
    """Y x 2^(k - fraction_bits) rounded once to FP32 with sign bit sign."""
    high = y >= (1 << fraction_bits)
    q = np.where(high, fraction_bits - 23, fraction_bits - 24)
    e = np.where(high, k, k - 1)
    mant = (y + np.left_shift(1, q - 1)) >> q
    carry = mant == (1 << 24)
    mant = np.where(carry, 1 << 23, mant)
    field = e + carry + 127
    out = (sign << 31) | (np.clip(field, 0, 255) << 23) | (mant - (1 << 23))
    out = np.where(field >= 255, (sign << 31) | 0x7F800000, out)
    out = np.where(field <= 0, sign << 31, out)
    return out


def _pick(raw_result, specials):
    """specials: (mask, bit pattern) pairs, the first that holds wins."""
    out = raw_result
    for mask, pattern in reversed(specials):
        out = np.where(mask, pattern, out)
    return from_bits(out.astype(np.uint32)).astype(np.float32)


def rcp(x):
    raw, sign, field, mantissa = _fields(daz(x))
    normal = (field != 0) & (field != 255)
    m = (1 << 23) + mantissa
    r0 = RCP_TABLE[mantissa >> 16]
    d = (1 << 32) - m * r0
    q2 = (d >> 10) * (d >> 10)
    q3 = (q2 >> 18) * (d >> 16)
    s = (1 << 30) + (d >> 2) + (q2 >> 14) + (q3 >> 12)
    y = np.where(normal, r0 * s, 1 << 38)
    result = _round_fixed(y, 39, 127 - field, sign)
    return _pick(result, [
        ((field == 255) & (mantissa != 0), CANONICAL_NAN),
        (field == 0, (sign << 31) | 0x7F800000),
        (field == 255, sign << 31),
    ])


def rsqrt(x):
    raw, sign, field, mantissa = _fields(daz(x))
    normal = (field != 0) & (field != 255)
    e = field - 127
    b = e & 1
    m = (1 << 23) + mantissa
    r0 = RSQRT_TABLE[64 * b + (mantissa >> 17)]
    d = (1 << 43) - (m << b) * r0 * r0
    q2 = (d >> 21) * (d >> 21)
    q3 = (q2 >> 18) * (d >> 27)
    s = (1 << 30) + (d >> 14) + ((3 * q2) >> 17) + ((5 * q3) >> 16)
    y = np.where(normal, r0 * s, 1 << 39)
    result = _round_fixed(y, 40, -((e - b) >> 1), 0)
    return _pick(result, [
        ((field == 255) & (mantissa != 0), CANONICAL_NAN),
        (field == 0, 0x7F800000),
        (sign == 1, CANONICAL_NAN),
        (field == 255, 0),
    ])


def exp(x):
    x = daz(x)
    raw, sign, field, mantissa = _fields(x)
    with np.errstate(invalid="ignore"):
        high = x >= EXP_HIGH
        low = x <= -EXP_HIGH
    m = np.where(field == 0, 0, (1 << 23) + mantissa)
    shift = 28 - (field - 127)
    # Only inputs that take a special case have a negative shift
    shift = np.clip(shift, 0, 63)
    a = np.where(shift >= 60, 0, (m * INV_LN2) >> shift)
    t = np.where(sign == 1, -a, a)
    n = (t + (1 << 23)) >> 24
    u = t - (n << 24)
    p = ((u * C1) >> 26) + (((u >> 8) * (u >> 8) * C2) >> 31) \
        + (((u >> 14) * (u >> 14) * (u >> 14) * C3) >> 28)
    tj = EXP_TABLE[n & 63]
    y = tj + (((tj >> 9) * p) >> 20)
    result = _round_fixed(y, 30, n >> 6, 0)
    return _pick(result, [
        ((field == 255) & (mantissa != 0), CANONICAL_NAN),
        (high, 0x7F800000),
        (low, 0),
    ])


def combine_partials(partials):
    """partials: array [16, ...]; the fixed combination tree of the reductions."""
    p = [partials[j] for j in range(16)]
    for i in range(8):
        p[i] = add(p[i], p[i + 8])
    for i in range(4):
        p[i] = add(p[i], p[i + 4])
    for i in range(2):
        p[i] = add(p[i], p[i + 2])
    return add(p[0], p[1])
