"""Stochastic sampling of the speculation controller: keyed noise, the Gumbel race and the coupling."""
import math

import numpy as np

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
