"""Stochastic sampling of the speculation controller: keyed noise, the Gumbel race and the coupling."""
import math

import numpy as np

import fn_fp as fp

MASK32 = np.uint64(0xFFFFFFFF)
ROTATIONS = (13, 15, 26, 6, 17, 29, 16, 24)
KEY_PARITY = 0x1BD11BDA
ROUNDS = 20


# Threefry-2x32-20

def _rotl(x, r):
    return ((x << np.uint64(r)) | (x >> np.uint64(32 - r))) & MASK32


def threefry2x32(c0, c1, k0, k1):
    """Both output words for counter (c0, c1) and key (k0, k1); all arguments broadcast."""
    c0, c1, k0, k1 = (np.asarray(value, dtype=np.uint64) & MASK32 for value in (c0, c1, k0, k1))
    keys = (k0, k1, k0 ^ k1 ^ np.uint64(KEY_PARITY))
    x0 = (c0 + keys[0]) & MASK32
    x1 = (c1 + keys[1]) & MASK32
    for r in range(ROUNDS):
        x0 = (x0 + x1) & MASK32
        x1 = _rotl(x1, ROTATIONS[r % 8]) ^ x0
        if r % 4 == 3:
            s = r // 4 + 1
            x0 = (x0 + keys[s % 3]) & MASK32
            x1 = (x1 + keys[(s + 1) % 3] + np.uint64(s)) & MASK32
    return x0.astype(np.uint32), x1.astype(np.uint32)


def split_seed(seed):
    """The 64-bit seed register as the key words (k0, k1)."""
    seed = int(seed) & 0xFFFFFFFFFFFFFFFF
    return seed & 0xFFFFFFFF, seed >> 32


def noise_words(seed, entries, channels):
    """Word w of history entry q and channel v: the counter is (v, q / 2) and the word is x0 for
    an even q and x1 for an odd one. Entries are taken modulo 2^32; arguments broadcast."""
    k0, k1 = split_seed(seed)
    entries = np.asarray(entries, dtype=np.uint64) & MASK32
    channels = np.asarray(channels, dtype=np.uint64)
    x0, x1 = threefry2x32(channels, entries >> np.uint64(1), k0, k1)
    return np.where((entries & np.uint64(1)) == 0, x0, x1).astype(np.uint32)


# Coupling of two distributions by one shared Gumbel race

def softmax(logits, inv_temperature=1.0):
    """softmax(x / T) in float64 along the last axis; -inf logits get zero."""
    x = np.asarray(logits, dtype=np.float64) * float(inv_temperature)
    x = x - np.max(x, axis=-1, keepdims=True)
    weights = np.exp(x)
    return weights / np.sum(weights, axis=-1, keepdims=True)


def coupling_acceptance(p, q):
    """Chance that races with shared noise over log p and log q pick the same index:
    sum over v of 1 / sum over u of max(p(u) / p(v), q(u) / q(v)). An index where p or q is
    zero is never picked by both races, so it is left out of the outer sum only."""
    p = np.asarray(p, dtype=np.float64)
    q = np.asarray(q, dtype=np.float64)
    both = (p > 0) & (q > 0)
    ratio = np.maximum(p[None, :] / p[both, None], q[None, :] / q[both, None])
    return float(np.sum(1.0 / np.sum(ratio, axis=1)))


def coupling_monte_carlo(p, q, draws, rng):
    """Share of draws where argmax(log p + G) equals argmax(log q + G), with G standard Gumbel
    noise shared by the two races."""
    with np.errstate(divide="ignore"):
        log_p = np.log(np.asarray(p, dtype=np.float64))
        log_q = np.log(np.asarray(q, dtype=np.float64))
    same = 0
    chunk = 100_000
    for start in range(0, draws, chunk):
        count = min(chunk, draws - start)
        u = rng.random((count, len(log_p)))
        noise = -np.log(-np.log(u))
        same += int(np.sum(np.argmax(log_p + noise, axis=1) == np.argmax(log_q + noise, axis=1)))
    return same / draws


# Chi-square critical values, without SciPy

def _upper_gamma_regularized(a, x):
    """Q(a, x) = Gamma(a, x) / Gamma(a), by the series below a + 1 and the continued fraction
    above it."""
    if x <= 0:
        return 1.0
    log_front = -x + a * math.log(x) - math.lgamma(a)
    if x < a + 1:
        term = total = 1.0 / a
        n = a
        while abs(term) > abs(total) * 1e-17:
            n += 1
            term *= x / n
            total += term
        return 1.0 - total * math.exp(log_front)
    tiny = 1e-300
    b = x + 1 - a
    c = 1 / tiny
    d = 1 / b
    h = d
    i = 1
    while True:
        an = -i * (i - a)
        b += 2
        d = an * d + b
        d = tiny if abs(d) < tiny else d
        c = b + an / c
        c = tiny if abs(c) < tiny else c
        d = 1 / d
        delta = d * c
        h *= delta
        if abs(delta - 1) < 1e-16:
            break
        i += 1
    return h * math.exp(log_front)


def chi_square_tail(statistic, df):
    """Chance that a chi-square variable with df degrees of freedom exceeds statistic."""
    return _upper_gamma_regularized(df / 2, statistic / 2)


def chi_square_critical(df, alpha):
    """The value that a chi-square variable with df degrees of freedom exceeds with chance
    alpha, by bisection of the tail."""
    low, high = 0.0, float(df)
    while chi_square_tail(high, df) > alpha:
        high *= 2
    for _ in range(200):
        middle = (low + high) / 2
        if chi_square_tail(middle, df) > alpha:
            low = middle
        else:
            high = middle
    return (low + high) / 2


# Logits of the controller testbench, a hash of the step's lane and the channel

def _mix(a, b, c):
    """The 32-bit hash of the speculation controller testbenches."""
    m = np.uint64(0xFFFFFFFF)
    a, b, c = (np.asarray(value, dtype=np.uint64) & m for value in (a, b, c))
    h = ((a * np.uint64(0x9E3779B1)) & m) ^ ((((b + np.uint64(0x7F4A7C15)) & m)
                                               * np.uint64(0x85EBCA77)) & m) \
        ^ ((c * np.uint64(0xC2B2AE3D)) & m)
    h ^= h >> np.uint64(15)
    h = (h * np.uint64(0x2C1B3C6D)) & m
    h ^= h >> np.uint64(12)
    h = (h * np.uint64(0x297A2D39)) & m
    h ^= h >> np.uint64(15)
    return h


def hashed_logits(salt, ctx, position, token, channel):
    """FP32 bit patterns of the testbench's logits for a lane's position and input token. Most
    are normal, from 2^-5 to 8 in magnitude. One channel in sixteen takes a value that every such
    channel of the lane shares, one in sixteen is -inf, and one in 64 each is a NaN, +inf, a
    subnormal or a zero."""
    u = np.uint64
    shared = _mix(position, np.asarray(token, dtype=np.uint64) ^ u(ctx << 24), salt)
    h = _mix(shared, channel, u(salt) ^ u(0x632BE5AB))
    sign = (h >> u(23)) & u(1)
    tie = ((shared >> u(31)) << u(31)) | ((u(124) + (shared & u(7))) << u(23)) \
        | ((shared >> u(3)) & u(0x7FFFFF))
    own = (((h >> u(27)) & u(1)) << u(31)) | ((u(122) + ((h >> u(24)) & u(7))) << u(23)) \
        | (h & u(0x7FFFFF))
    top = h >> u(26)
    out = np.select(
        [(h >> u(28)) == u(0), (h >> u(28)) == u(1), top == u(8), top == u(9), top == u(10),
         top == u(11)],
        [tie, u(0xFF800000), (sign << u(31)) | u(0x7FC00000) | (h & u(0x3FFFFF)), u(0x7F800000),
         (sign << u(31)) | (h & u(0x7FFFFF)) | u(1), sign << u(31)],
        own)
    return out.astype(np.uint32)


# Noise table: rows 0 to 255 hold ln(1 + a), rows 256 to 383 hold H(a) = ln(-ln(1 - a) / a)

NOISE_ROWS = 384
LN2 = 744261118


def _rhu_float(value):
    return int(math.floor(value + 0.5))


def noise_table():
    """Columns C0, C1 and C2 of every row, as the numerics give them."""
    rows = []
    for i in range(256):
        a = (i + 0.5) / 256
        rows.append((_rhu_float(2.0 ** 30 * math.log1p(a)), _rhu_float(2.0 ** 20 / (1 + a)),
                     _rhu_float(2.0 ** 12 * (-0.5 / ((1 + a) * (1 + a))))))
    for i in range(256, NOISE_ROWS):
        a = (i - 256 + 0.5) / 256
        l = -math.log1p(-a)
        p = 1 / (1 - a)
        rows.append((_rhu_float(2.0 ** 30 * (math.log(l) - math.log(a))),
                     _rhu_float(2.0 ** 20 * (p / l - 1 / a)),
                     _rhu_float(2.0 ** 12 * 0.5 * (p * p / l - (p / l) * (p / l) + 1 / (a * a)))))
    return np.array(rows, dtype=np.int64)


NOISE_TABLE = noise_table()


def _lead(a):
    """Index of the leading one of positive integers below 2^53."""
    a = np.asarray(a, dtype=np.int64)
    e = np.floor(np.log2(a.astype(np.float64))).astype(np.int64)
    # log2 of a value just below a power of two can round up to it
    e = np.where((np.int64(1) << e) > a, e - 1, e)
    return np.where((np.int64(1) << (e + 1)) <= a, e + 1, e)


def _seg(row, d):
    c0, c1, c2 = NOISE_TABLE[row, 0], NOISE_TABLE[row, 1], NOISE_TABLE[row, 2]
    t1 = c1 + ((c2 * (d >> 9)) >> 14)
    return c0 + (((t1 >> 2) * (d >> 4)) >> 15)


def noise_fixed(words):
    """G x 2^30 as an integer, for 32-bit noise words."""
    w = np.asarray(words, dtype=np.uint32).astype(np.int64)
    upper = w >= (1 << 31)
    s = np.where(upper, (1 << 31) - 1 - (w - (1 << 31)), w)
    m = 2 * s + 1
    e = _lead(m)
    f = (m << (31 - e)) - (1 << 31)
    big_l = (33 - e) * LN2 - _seg(f >> 23, (f & ((1 << 23) - 1)) - (1 << 22))

    # Lower half: G = -ln(L)
    b = _lead(np.maximum(big_l, 1))
    g = np.where(b <= 31, big_l << np.maximum(31 - b, 0), big_l >> np.maximum(b - 31, 0))
    g &= (1 << 31) - 1
    lower_g = -((b - 30) * LN2 + _seg(g >> 23, (g & ((1 << 23) - 1)) - (1 << 22)))

    # Upper half: G = L - H(t)
    d = ((m & ((1 << 25) - 1)) - (1 << 24)) >> 2
    upper_g = big_l - _seg(256 + (m >> 25), d)
    return np.where(upper, upper_g, lower_g)


def noise(words):
    """FP32 Gumbel noise G of 32-bit words, rounded to nearest even from the integer G."""
    return (noise_fixed(words).astype(np.float64) * 2.0 ** -30).astype(np.float32)


def noise_reference(words):
    """-ln(-ln u) in float64 with u = (w + 1/2) 2^-32, and -ln u = -log1p(-t) for w >= 2^31."""
    w = np.asarray(words, dtype=np.uint32).astype(np.float64)
    u = (w + 0.5) * 2.0 ** -32
    t = 1.0 - u
    y = np.where(w >= 2.0 ** 31, -np.log1p(-t), -np.log(u))
    return -np.log(y)


# The race

def compare_key(x):
    """Order of the compare unit as an unsigned key: subnormals and both zeros read as zero.
    NaN gets key 0, below every number, and is_nan() tells it apart."""
    raw = fp.bits(fp.daz(x)).astype(np.uint64)
    raw = np.where(raw == 0x80000000, np.uint64(0), raw)
    key = np.where(raw & np.uint64(0x80000000), (~raw) & np.uint64(0xFFFFFFFF),
                   raw | np.uint64(0x80000000))
    nan = np.isnan(fp.f32(x))
    return np.where(nan, np.uint64(0), key + np.uint64(1))


def as_fp32(values):
    """FP32 values from bit patterns (uint32) or from numbers of any float type."""
    values = np.asarray(values)
    if values.dtype == np.uint32:
        return fp.from_bits(values)
    return values.astype(np.float32)


def race_keys(logits, inv_temp, noise_values):
    """FP32 keys x * (1/T) + G with the unit's multiply and add. logits and inv_temp are FP32
    bit patterns (uint32, or a Python int for inv_temp) or float values."""
    if isinstance(inv_temp, (int, np.integer)):
        inv_temp = np.uint32(inv_temp)
    return fp.add(fp.mul(as_fp32(logits), as_fp32(inv_temp)), noise_values)


def race_winner(keys):
    """Channel of the greatest key along the last axis: the lowest channel on equal keys, NaN
    keys skipped, and channel 0 when every key is NaN."""
    return np.argmax(compare_key(keys), axis=-1)


def race_samples(logits, inv_temp, seed, entries):
    """Tokens sampled from rows of logits (last axis the channel) for the history entries given,
    which broadcast against the rows. Logits and inv_temp as in race_keys()."""
    logits = np.asarray(logits)
    channels = np.arange(logits.shape[-1], dtype=np.uint64)
    words = noise_words(seed, np.asarray(entries, dtype=np.uint64)[..., None], channels)
    return race_winner(race_keys(logits, inv_temp, noise(words)))


def sample_step(logits, inv_temp, seed, position):
    """Results of the lanes of a step launched at position P, one row of logits per lane: lane
    j samples history entry P + j + 1."""
    lanes = np.asarray(logits).shape[0]
    entries = (np.uint64(position) + np.arange(1, lanes + 1, dtype=np.uint64)) & MASK32
    return race_samples(logits, inv_temp, seed, entries)


def sample_stream(logit_rows, inv_temp, seed, first_entry):
    """Target-only sampling over a logit matrix: row i holds the logits that sample history
    entry first_entry + i. Returns one token per row."""
    rows = np.asarray(logit_rows)
    entries = (np.uint64(first_entry) + np.arange(rows.shape[0], dtype=np.uint64)) & MASK32
    return race_samples(rows, inv_temp, seed, entries)
