#!/usr/bin/env python3
"""Runs and sample tables of the stochastic sampling testbench (tb_fn_spec_stoch)."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fn_fp as fp  # noqa: E402
import fn_sampling as fs  # noqa: E402

MODE_TARGET_ONLY, MODE_SEQUENTIAL, MODE_PARALLEL = 0, 1, 2
TARGET, DRAFT = 0, 1
POSITION_TOP = 2 ** 32 - 2 ** 16
NEGATIVE_INF = 0xFF800000
MIN_NORMAL = 0x00800000
MAX_NORMAL = 0x7F7FFFFF
ONE = 0x3F800000

# Logits of the chi-square and coupling runs, eight tokens each
CHI_LOGITS = [-1.5, 0.0, 0.75, 1.25, -0.25, 2.0, 0.5, -2.5]
CHI_INV_TEMPERATURES = [0.5, 1.0, 2.0]
ACCEPT_TARGET = [0.5, -1.0, 1.5, 0.0, 1.0, -0.5, 0.25, -2.0]
ACCEPT_DRAFT = [0.0, -0.5, 1.0, 0.75, 1.5, -1.5, -0.25, -1.0]

# Seeds of the known answers: Random123's keys and the example of the numerics
SEED_ZERO = 0
SEED_ONES = 0xFFFFFFFF_FFFFFFFF
SEED_PI = 0x03707344_13198A2E
SEED_EXAMPLE = 0x01234567_89ABCDEF


class Run:
    def __init__(self, **settings):
        self.mode = MODE_SEQUENTIAL
        self.depth = 3
        self.vocabulary = 8
        self.base = 0
        self.prompt_len = 1
        self.max_tokens = 20
        self.seed = 0
        self.inv_temp = ONE
        self.salt = 0
        self.fault_rate = 0
        self.park = 0
        self.fixed = None
        self.per_position = None
        self.checked = True
        self.enable = True
        self.first = -1
        self.alpha = 0.0
        self.prompt = []
        self.__dict__.update(settings)

    @property
    def span(self):
        # Positions up to the last token's, and the draft's reach of 15 entries above Lt
        return self.prompt_len - self.base + self.max_tokens + 24 if self.checked else 0

    @property
    def logit_kind(self):
        return 0 if self.fixed is None else 2 if self.per_position is not None else 1

    def line(self):
        return (f"{self.mode} {self.depth} {self.vocabulary} {self.base} {self.prompt_len} "
                f"{self.max_tokens} {self.seed >> 32:08x} {self.seed & 0xFFFFFFFF:08x} "
                f"{int(self.inv_temp):08x} {self.salt:08x} {self.span} {self.fault_rate} "
                f"{self.park} {self.logit_kind} {int(self.checked)} "
                f"{int(self.enable)} {self.first} {self.alpha:.9f}")


def f32_bits(value):
    return int(fp.bits(np.float32(value)))


def inv_temperature_bits(rng):
    """1/T of a random run, always a positive normal number: mostly from 1/8 to 8, sometimes
    exactly one, tiny, huge, or the smallest or largest normal number."""
    pick = int(rng.integers(12))
    if pick == 0:
        return MIN_NORMAL
    if pick == 1:
        return MAX_NORMAL
    if pick == 2:
        return f32_bits(2.0 ** -20 * (1 + rng.random()))
    if pick == 3:
        return f32_bits(100.0 + 1000 * rng.random())
    if pick == 4:
        return ONE
    return f32_bits(2.0 ** rng.uniform(-3, 3))


def random_run(rng, park=False):
    mode = int(rng.choice([MODE_TARGET_ONLY, MODE_SEQUENTIAL, MODE_PARALLEL], p=[0.2, 0.4, 0.4]))
    vocabulary = int(rng.choice([2, 3, int(rng.integers(4, 40)), int(rng.integers(40, 200))]))
    if rng.integers(2):
        base = int(rng.integers(0, 200))
    else:
        base = int(rng.integers(0, POSITION_TOP))
    prompt = int(rng.integers(1, 20))
    run = Run(mode=mode, depth=int(rng.integers(1, 8)), vocabulary=vocabulary, base=base,
              prompt_len=base + prompt, max_tokens=int(rng.integers(15, 50)),
              seed=int(rng.integers(0, 2 ** 64, dtype=np.uint64)),
              inv_temp=inv_temperature_bits(rng), salt=int(rng.integers(0, 2 ** 32)),
              fault_rate=6 * vocabulary if rng.integers(3) else 0, park=int(park))
    if park:
        run.mode = int(rng.choice([MODE_SEQUENTIAL, MODE_PARALLEL]))
        run.fault_rate = 4 * vocabulary
        run.max_tokens = 60
    run.prompt = [int(t) for t in rng.integers(0, vocabulary, prompt)]
    return run


def sample_tables(run):
    """Sample of each context for every input token at every position of the run. The lane at
    position p samples history entry p + 1."""
    positions = np.arange(run.base, run.base + run.span, dtype=np.uint64)
    tokens = np.arange(run.vocabulary, dtype=np.uint64)
    channels = np.arange(run.vocabulary, dtype=np.uint64)
    tables = []
    for ctx in (TARGET, DRAFT):
        if run.fixed is None:
            logits = fs.hashed_logits(run.salt, ctx, positions[:, None, None],
                                      tokens[None, :, None], channels[None, None, :])
        elif run.per_position is not None:
            rows = np.full((run.span, run.vocabulary), NEGATIVE_INF, dtype=np.uint32)
            for index, channel in enumerate(sorted(run.fixed[TARGET])):
                rows[:, channel] = run.per_position[:, index]
            logits = np.broadcast_to(rows[:, None, :], (run.span, run.vocabulary, run.vocabulary))
        else:
            row = np.full(run.vocabulary, NEGATIVE_INF, dtype=np.uint32)
            for channel, value in run.fixed[ctx].items():
                row[channel] = value
            logits = np.broadcast_to(row, (run.span, run.vocabulary, run.vocabulary))
        if run.enable:
            tables.append(fs.race_samples(logits, run.inv_temp, run.seed, positions[:, None] + 1))
        else:
            tables.append(fs.race_winner(fs.as_fp32(logits)))
    return tables


def write_case(folder, runs):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "runs.txt"), "w") as handle:
        handle.write(f"{len(runs)}\n")
        for run in runs:
            handle.write(run.line() + "\n")
    for index, run in enumerate(runs):
        with open(os.path.join(folder, f"prompt{index}.hex"), "w") as handle:
            handle.write("".join(f"{token:08x}\n" for token in run.prompt))
        if run.fixed is not None:
            with open(os.path.join(folder, f"fixed{index}.txt"), "w") as handle:
                for ctx in (TARGET, DRAFT):
                    handle.write(f"{len(run.fixed[ctx])}\n")
                    handle.write("".join(f"{channel} {value:08x}\n"
                                         for channel, value in sorted(run.fixed[ctx].items())))
        if run.per_position is not None:
            with open(os.path.join(folder, f"position{index}.hex"), "w") as handle:
                handle.write("".join(f"{int(value):08x}\n" for value in run.per_position.reshape(-1)))
        if run.checked:
            for name, table in zip(("target", "draft"), sample_tables(run)):
                with open(os.path.join(folder, f"{name}{index}.hex"), "w") as handle:
                    handle.write("".join(f"{int(token):08x}\n" for token in table.reshape(-1)))


def fixed_logits(values):
    bits = [f32_bits(value) for value in values]
    return {channel: value for channel, value in enumerate(bits)}


# Known answers: the first token of a run whose prompt ends just below the entry, raced between
# one channel of the wanted word and one other channel. The logit of the other channel is set
# one FP32 step on either side of where its key meets the first channel's, so the sample tells
# whether the noise difference lies above or below that point, and a word other than the model's
# flips one of the two runs.

def probe_runs(seed, entry, channel, other):
    noise = fs.noise(fs.noise_words(seed, entry, np.array([channel, other], dtype=np.uint64)))
    gap = int(fp.bits(np.float32(noise[0] - noise[1])))
    # Logits a few steps around the gap, in order, and their keys against the first channel's
    steps = np.arange(-64, 65)
    candidates = fp.from_bits(np.where(gap & 0x80000000, gap - steps, gap + steps).astype(np.uint32))
    keys = fp.add(candidates, noise[1])
    below = candidates[fp.greater(noise[0], keys)].max()
    above = candidates[fp.greater(keys, noise[0])].min()
    runs = []
    for logit, winner in ((below, channel), (above, other)):
        logits = {channel: f32_bits(0.0), other: f32_bits(logit)}
        vocabulary = max(channel, other) + 1
        row = np.full(vocabulary, NEGATIVE_INF, dtype=np.uint32)
        for where, value in logits.items():
            row[where] = value
        expected = int(fs.race_samples(row, ONE, seed, entry))
        assert expected == winner
        runs.append(Run(mode=MODE_TARGET_ONLY, depth=1, vocabulary=vocabulary, base=entry - 1,
                        prompt_len=entry, max_tokens=1, seed=seed, inv_temp=ONE,
                        fixed=(logits, logits), checked=False, first=expected, prompt=[0]))
    return runs


def _ordered(bits):
    bits = np.asarray(bits, dtype=np.int64)
    return np.where(bits & 0x80000000, -(bits & 0x7FFFFFFF), bits)


def _unordered(order):
    return np.where(order < 0, (-order) | 0x80000000, order).astype(np.uint32)


def probe_rows(seed, inv_temp, entries, channel, other, rng):
    """Logits of the other channel, one FP32 step below or above (at random) the point where its
    key meets the first channel's, whose logit is 0, for each entry. The key grows with the
    logit, so bisection over the FP32 order finds both sides."""
    words = fs.noise_words(seed, np.asarray(entries, dtype=np.uint64)[:, None],
                           np.array([channel, other], dtype=np.uint64))
    noise = fs.noise(words)
    first, second = noise[:, 0], noise[:, 1]

    def side(beats):
        # Smallest logit in [-64, 64] whose key beats the first channel's, or the largest whose
        # key is beaten by it
        low = np.full(len(first), _ordered(f32_bits(-64.0)), dtype=np.int64)
        high = np.full(len(first), _ordered(f32_bits(64.0)), dtype=np.int64)
        while np.any(high - low > 1):
            middle = (low + high) // 2
            keys = fs.race_keys(_unordered(middle), inv_temp, second)
            above = fp.greater(keys, first) if beats else ~fp.greater(first, keys)
            high = np.where(above, middle, high)
            low = np.where(above, low, middle)
        return high if beats else low

    chosen = np.where(rng.integers(0, 2, len(first)) == 1, side(True), side(False))
    return _unordered(chosen)


def noise_probe_runs(rng):
    """Target-only runs whose every token is such a pair of channels, so each token checks the
    noise of two words of the design to one FP32 step of the key."""
    runs = []
    for tokens in (1500, 1500):
        base = int(rng.integers(0, POSITION_TOP - 4000))
        channel, other = (int(value) for value in rng.choice(16, 2, replace=False))
        inv_temp = f32_bits(2.0 ** rng.uniform(-1, 1))
        seed = int(rng.integers(0, 2 ** 64, dtype=np.uint64))
        run = Run(mode=MODE_TARGET_ONLY, depth=1, vocabulary=16, base=base, prompt_len=base + 1,
                  max_tokens=tokens, seed=seed, inv_temp=inv_temp, prompt=[0])
        low, high = sorted((channel, other))
        run.fixed = ({low: 0, high: 0}, {low: 0, high: 0})
        entries = np.arange(base + 1, base + 1 + run.span, dtype=np.uint64)
        rows = probe_rows(seed, inv_temp, entries, channel, other, rng)
        zero = np.zeros_like(rows)
        run.per_position = np.stack([zero, rows] if channel == low else [rows, zero], axis=1)
        runs.append(run)
    return runs


def known_runs(rng):
    # Random123's all-zero answer is the word of entry 1 of channel 0 under seed 0, and the
    # numerics' example takes entries 102 and 101 of channel 7 under its seed
    k0, k1 = fs.split_seed(SEED_ZERO)
    assert int(fs.threefry2x32(0, 0, k0, k1)[1]) == 0x99BA4EFE
    assert int(fs.noise_words(SEED_ZERO, 1, 0)) == 0x99BA4EFE
    assert int(fs.noise_words(SEED_EXAMPLE, 102, 7)) == 0x00CA8978
    assert int(fs.noise_words(SEED_EXAMPLE, 101, 7)) == 0x6F8FEB76
    runs = probe_runs(SEED_ZERO, 1, 0, 1)
    runs += probe_runs(SEED_EXAMPLE, 102, 7, 3)
    runs += probe_runs(SEED_EXAMPLE, 101, 7, 12)
    # The other keys, at even and odd entries near the top of the range and channels up to the
    # last token id of 17 bits
    for seed in (SEED_ONES, SEED_PI):
        for entry, channel, other in ((2 ** 32 - 2, 2 ** 17 - 1, 5), (2 ** 32 - 1, 1, 2 ** 16),
                                      (int(rng.integers(2, 2 ** 32)),
                                       int(rng.integers(0, 2 ** 17)), 0)):
            if other == channel:
                other += 1
            runs += probe_runs(seed, entry, channel, other)
    # Lanes without a finite winner: only NaNs hand over channel 0, a NaN loses to -inf, and equal
    # infinite keys go to the lower channel
    for values in ((0x7FC00000, 0xFFC00001), (0x7FC00000, NEGATIVE_INF),
                   (NEGATIVE_INF, NEGATIVE_INF, NEGATIVE_INF), (0x3F800000, 0x7F800000, 0x7F800000),
                   (0x3F000000, 0x7F000000, 0x7F7FFFFF)):
        logits = dict(enumerate(values))
        entry = int(rng.integers(1, 2 ** 32))
        # The largest 1/T overflows the last two products to +inf
        inv_temp = MAX_NORMAL if values[1] == 0x7F000000 else ONE
        expected = int(fs.race_samples(np.array(values, dtype=np.uint32), inv_temp, SEED_PI, entry))
        runs.append(Run(mode=MODE_TARGET_ONLY, depth=1, vocabulary=len(values), base=entry - 1,
                        prompt_len=entry, max_tokens=1, seed=SEED_PI, inv_temp=inv_temp,
                        fixed=(logits, logits), checked=False, first=expected, prompt=[0]))
    # Whole runs under the known seeds, checked token by token
    for seed in (SEED_ZERO, SEED_ONES, SEED_PI, SEED_EXAMPLE):
        run = random_run(rng)
        run.seed = seed
        runs.append(run)
    return runs + noise_probe_runs(rng)


def exact_runs(rng):
    runs = [random_run(rng) for _ in range(15)]
    runs.insert(int(rng.integers(1, 15)), random_run(rng, park=True))
    # Two greedy runs between stochastic ones, whose seed and 1/T must not matter
    for index in rng.choice(range(1, len(runs)), 2, replace=False):
        runs[index].enable = False
    return runs


def chi_runs(rng, temperature):
    vocabulary = len(CHI_LOGITS)
    base = int(rng.integers(0, POSITION_TOP // 2))
    logits = fixed_logits(CHI_LOGITS)
    return [Run(mode=MODE_TARGET_ONLY, depth=1, vocabulary=vocabulary, base=base,
                prompt_len=base + 1, max_tokens=200_000,
                seed=int(rng.integers(0, 2 ** 64, dtype=np.uint64)),
                inv_temp=f32_bits(CHI_INV_TEMPERATURES[temperature]), fixed=(logits, logits),
                checked=False, prompt=[int(rng.integers(vocabulary))])]


def accept_runs(rng):
    vocabulary = len(ACCEPT_TARGET)
    base = int(rng.integers(0, POSITION_TOP // 2))
    alpha = fs.coupling_acceptance(fs.softmax(ACCEPT_TARGET), fs.softmax(ACCEPT_DRAFT))
    return [Run(mode=MODE_SEQUENTIAL, depth=3, vocabulary=vocabulary, base=base,
                prompt_len=base + 1, max_tokens=40_000,
                seed=int(rng.integers(0, 2 ** 64, dtype=np.uint64)), inv_temp=ONE,
                fixed=(fixed_logits(ACCEPT_TARGET), fixed_logits(ACCEPT_DRAFT)), checked=False,
                alpha=alpha, prompt=[int(rng.integers(vocabulary))])]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--scenario", choices=["known", "exact", "chi", "accept"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--temperature", type=int, default=0,
                        help="which of the chi-square runs' temperatures")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.scenario == "exact":
        runs = exact_runs(rng)
    elif args.scenario == "known":
        runs = known_runs(rng)
    elif args.scenario == "chi":
        runs = chi_runs(rng, args.temperature)
    else:
        runs = accept_runs(rng)
    write_case(args.folder, runs)
    return 0


if __name__ == "__main__":
    sys.exit(main())
