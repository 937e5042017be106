"""FP32 basic operations, conversions and table functions of the block, bit for bit."""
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


# Table functions

ONE = from_bits(0x3F800000)
HALF = from_bits(0x3F000000)
R2 = from_bits(0x3EC00000)
R3 = from_bits(0x3EA00000)
SIXTH = from_bits(0x3E2AAAAB)
INV_LN2_64 = from_bits(0x42B8AA3B)
SHIFTER = from_bits(0x4B400000)
LN2_64_HI = from_bits(0x3C314000)
LN2_64_LO = from_bits(0x37485FDF)
EXP_HIGH = from_bits(0x42B20000)
INV_127 = from_bits(0x3C010204)

RCP_TABLE = np.array([1.0 / (1.0 + (2 * i + 1) / 256.0) for i in range(128)]).astype(np.float32)
RSQRT_TABLE = np.array([1.0 / np.sqrt(2.0 ** (i // 64) * (1.0 + (2 * (i % 64) + 1) / 128.0))
                        for i in range(128)]).astype(np.float32)
EXP_TABLE = np.array([2.0 ** (j / 64.0) for j in range(64)]).astype(np.float32)


def _split(x):
    raw = bits(x)
    sign = (raw >> 31).astype(np.int64)
    exponent = ((raw >> 23) & 0xFF).astype(np.int64) - 127
    mantissa = raw & 0x007FFFFF
    m = from_bits(np.uint32(0x3F800000) | mantissa)
    return sign, exponent, mantissa, m


def rcp(x):
    x = daz(x)
    sign, exponent, mantissa, m = _split(x)
    index = (mantissa >> 16) & 0x7F
    r0 = RCP_TABLE[index]
    e = mul(m, r0)
    d = add(ONE, neg(e))
    q = add(d, ONE)
    q = mul(q, d)
    q = add(q, ONE)
    q = mul(q, d)
    y = mul(r0, q)
    y = add(r0, y)
    result = scale_pow2(y, -exponent)
    result = np.where(sign == 1, neg(result), result)
    raw = bits(x)
    is_nan = np.isnan(x)
    is_zero = (raw & 0x7FFFFFFF) == 0
    is_inf = np.isinf(x)
    signed_inf = from_bits(np.where(sign == 1, 0xFF800000, 0x7F800000).astype(np.uint32))
    signed_zero = from_bits(np.where(sign == 1, 0x80000000, 0).astype(np.uint32))
    result = np.where(is_inf, signed_zero, result)
    result = np.where(is_zero, signed_inf, result)
    result = np.where(is_nan, from_bits(CANONICAL_NAN), result)
    return result.astype(np.float32)


def rsqrt(x):
    x = daz(x)
    sign, exponent, mantissa, m = _split(x)
    b = exponent & 1
    m2 = from_bits(((127 + b) << 23).astype(np.uint32) | mantissa)
    index = 64 * b + ((mantissa >> 17) & 0x3F)
    r0 = RSQRT_TABLE[index]
    a = mul(m2, r0)
    a = mul(a, r0)
    d = add(ONE, neg(a))
    q = mul(d, R3)
    q = add(q, R2)
    q = mul(q, d)
    q = add(q, HALF)
    q = mul(q, d)
    y = mul(r0, q)
    y = add(r0, y)
    result = scale_pow2(y, -((exponent - b) // 2))
    raw = bits(x)
    is_nan = np.isnan(x)
    is_zero = (raw & 0x7FFFFFFF) == 0
    result = np.where(np.isposinf(x), F32(0.0), result)
    result = np.where((sign == 1) & ~is_zero, from_bits(CANONICAL_NAN), result)
    result = np.where(is_zero, F32(np.inf), result)
    result = np.where(is_nan, from_bits(CANONICAL_NAN), result)
    return result.astype(np.float32)


def exp(x):
    x = daz(x)
    with np.errstate(invalid="ignore"):
        high = x >= EXP_HIGH
        low = x <= -EXP_HIGH
    safe = np.where(high | low | np.isnan(x), F32(0.0), x).astype(np.float32)
    t = mul(safe, INV_LN2_64)
    a = add(t, SHIFTER)
    nf = add(a, neg(SHIFTER))
    n = nf.astype(np.int64)
    h = mul(nf, LN2_64_HI)
    r = add(safe, neg(h))
    low_part = mul(nf, LN2_64_LO)
    r = add(r, neg(low_part))
    q = mul(r, SIXTH)
    q = add(q, HALF)
    q = mul(q, r)
    q = add(q, ONE)
    q = mul(q, r)
    table = EXP_TABLE[n % 64]
    y = mul(table, q)
    y = add(table, y)
    result = scale_pow2(y, n // 64)
    result = np.where(high, F32(np.inf), result)
    result = np.where(low, F32(0.0), result)
    result = np.where(np.isnan(x), from_bits(CANONICAL_NAN), result)
    return result.astype(np.float32)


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
