#!/usr/bin/env python3
"""Writes ROTATE cases for the rotation unit's testbench from the reference model."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import fn_fp as fp  # noqa: E402
import fn_machine as fm  # noqa: E402
import fn_vector as fv  # noqa: E402

TB_WORDS = 32768
ORDERS = (1, 2, 12, 20, 28, 32)
FP16_MAX = 0x7BFF


class Config:
    def __init__(self, upper, lower, hmat_upper, hmat_lower):
        self.rot_upper = upper
        self.rot_lower = lower
        self.hmat_upper = hmat_upper
        self.hmat_lower = hmat_lower


def find_pass(rng, width, orders=ORDERS):
    """A pass (k, m, blocks) of exactly width channels, or None."""
    options = []
    for k in range(1, 7):
        for m in range(1, 33):
            b = m << k
            if width % b == 0 and 1 <= width // b <= 255:
                options.append((k, m, width // b))
    preferred = [o for o in options if o[1] in orders]
    pool = preferred or options
    if not pool:
        return None
    return pool[rng.integers(len(pool))]


def make_passes(rng, n, overlap, upper_only=False, lower_only=False):
    for _ in range(1000):
        if lower_only:
            lower = find_pass(rng, n)
            if lower:
                return (1, 1, 0), lower
            continue
        k = int(rng.integers(1, 7))
        m = int(rng.choice(ORDERS))
        b = m << k
        if b > n:
            continue
        if upper_only:
            if n % b == 0 and n // b <= 255:
                return (k, m, n // b), (1, 1, 0)
            continue
        blocks = int(rng.integers(1, min(255, n // b) + 1))
        width = blocks * b
        rest = n + overlap - width
        if rest <= 0 or rest > n:
            continue
        lower = find_pass(rng, rest)
        if lower:
            return (k, m, blocks), lower
    raise RuntimeError(f"no passes for n={n} overlap={overlap}")


def token_values(rng, n, style):
    if style == "zero":
        return np.zeros(n, dtype=np.uint16)
    if style == "subnormal":
        bits = rng.integers(1, 0x400, n).astype(np.uint16)
        return bits | (rng.integers(0, 2, n).astype(np.uint16) << 15)
    scale = 10.0 ** rng.uniform(-4, 2)
    values = rng.standard_normal(n) * scale
    if style == "outlier":
        spots = rng.integers(0, n, max(1, n // 64))
        values[spots] *= 300.0
    values = np.clip(values, -60000.0, 60000.0).astype(np.float16).view(np.uint16)
    if style == "max":
        spots = rng.integers(0, n, max(2, n // 16))
        values[spots] = FP16_MAX | (rng.integers(0, 2, spots.size).astype(np.uint16) << 15)
    if style == "mixed":
        spots = rng.integers(0, n, max(2, n // 8))
        values[spots] = rng.integers(1, 0x400, spots.size).astype(np.uint16)
    return values.astype(np.uint16)


def hex_words(data):
    """data: uint8 array of whole 32-byte words; one hex word a line, most significant first."""
    words = data.reshape(-1, 32)
    return "".join(bytes(word[::-1]).hex() + "\n" for word in words)


def write_case(folder, index, rng, spec):
    n = spec["n"]
    styles = spec.get("styles") or list(rng.choice(
        ["normal", "normal", "outlier", "mixed", "normal"], 8))
    tokens = np.stack([token_values(rng, n, style) for style in styles])
    rows = tokens.T.copy()
    hmat_upper = [int(x) for x in rng.integers(0, 1 << 32, 32, dtype=np.uint64)]
    hmat_lower = [int(x) for x in rng.integers(0, 1 << 32, 32, dtype=np.uint64)]
    config = Config(spec["upper"], spec["lower"], hmat_upper, hmat_lower)

    values = fp.fp16_to_fp32(rows)
    rotated = fm.rotate_int(values.T, config).T
    q, h = fv.quantize(rotated)
    reference = fm.rotate_float64(values.T, config).T

    # Regions: src, work and dest in a random order with random gaps
    sizes = {"src": n // 2, "work": n, "dest": n // 4 + 1}
    order = list(rng.permutation(list(sizes)))
    spare = TB_WORDS - sum(sizes.values())
    cuts = np.sort(rng.integers(0, spare + 1, 3))
    gaps = [cuts[0], cuts[1] - cuts[0], cuts[2] - cuts[1]]
    address = {}
    position = 0
    for name, gap in zip(order, gaps):
        position += int(gap)
        address[name] = position
        position += sizes[name]

    with open(os.path.join(folder, f"in{index}.hex"), "w") as handle:
        handle.write(hex_words(np.ascontiguousarray(rows, dtype="<u2").view(np.uint8).reshape(-1)))
    with open(os.path.join(folder, f"work{index}.hex"), "w") as handle:
        handle.write(hex_words(np.ascontiguousarray(rotated, dtype="<f4").view(np.uint8).reshape(-1)))
    dest = np.zeros((n // 4 + 1) * 32, dtype=np.uint8)
    dest[:n * 8] = np.ascontiguousarray(q, dtype=np.int8).view(np.uint8).reshape(-1)
    dest[n * 8:n * 8 + 16] = np.ascontiguousarray(h, dtype="<u2").view(np.uint8)
    with open(os.path.join(folder, f"dest{index}.hex"), "w") as handle:
        handle.write(hex_words(dest))
    with open(os.path.join(folder, f"ref{index}.hex"), "w") as handle:
        for value in reference.astype("<f8").reshape(-1):
            handle.write(f"{np.float64(value).view(np.uint64):016x}\n")

    (ku, mu, bu), (kl, ml, bl) = spec["upper"], spec["lower"]
    fields = [n, address["src"], address["dest"], address["work"], int(rng.integers(0, 2)),
              ku, mu, bu, kl, ml, bl, spec.get("abort", 0), spec.get("ready", 70),
              int(spec.get("perf", False))]
    line = " ".join(str(x) for x in fields)
    line += " " + " ".join(f"{x:08x}" for x in hmat_upper + hmat_lower)
    return line


def suite_cases(rng, suite):
    specs = []
    if suite == "main":
        specs.append({"n": 1792, "upper": (6, 28, 1), "lower": (1, 1, 0), "ready": 100,
                      "perf": True})
        specs.append({"n": 64, "upper": (6, 1, 1), "lower": (1, 1, 0)})
        specs.append({"n": 64, "upper": (1, 32, 1), "lower": (5, 2, 1), "ready": 40})
        specs.append({"n": 512, "upper": (4, 32, 1), "lower": (3, 2, 32)})
        specs.append({"n": 512, "upper": (1, 1, 0), "lower": (2, 1, 128)})
        specs.append({"n": 1792, "upper": (5, 28, 2), "lower": (6, 28, 1)})
        specs.append({"n": 512, "styles": ["zero", "subnormal", "max", "normal", "zero",
                                           "mixed", "max", "subnormal"],
                      "upper": (3, 12, 4), "lower": (2, 20, 2)})
        for overlap in (0, 2, 62, 66):
            n = int(rng.choice([512, 1792, 4096]))
            upper, lower = make_passes(rng, n, overlap)
            specs.append({"n": n, "upper": upper, "lower": lower})
        upper, lower = make_passes(rng, 4096, 0, upper_only=True)
        specs.append({"n": 4096, "upper": upper, "lower": lower})
        upper, lower = make_passes(rng, 1792, 66)
        specs.append({"n": 1792, "upper": upper, "lower": lower,
                      "abort": int(rng.integers(50, 4000))})
    elif suite == "long":
        specs.append({"n": 14336, "upper": (6, 28, 8), "lower": (1, 1, 0), "ready": 100})
        specs.append({"n": 16384, "upper": (6, 32, 8), "lower": (1, 20, 3), "ready": 80})
        upper, lower = make_passes(rng, 14336, 66)
        specs.append({"n": 14336, "upper": upper, "lower": lower})
    elif suite == "abort":
        # Abort points from the first reads to the quantize sweep
        for low, high in ((5, 40), (40, 2000), (2000, 5000), (5000, 7000)):
            upper, lower = make_passes(rng, 1792, int(rng.choice([0, 2, 62])))
            specs.append({"n": 1792, "upper": upper, "lower": lower,
                          "abort": int(rng.integers(low, high))})
    elif suite == "held":
        # Passes whose order-m stage turns out rows fast, so that writes held back by the
        # testbench fill the output side while a pass runs
        specs.append({"n": 512, "upper": (6, 1, 8), "lower": (1, 1, 0), "ready": 100})
        specs.append({"n": 1024, "upper": (6, 2, 8), "lower": (1, 1, 0), "ready": 90})
        specs.append({"n": 1792, "upper": (6, 28, 1), "lower": (1, 1, 0), "ready": 100})
        specs.append({"n": 1024, "upper": (4, 8, 8), "lower": (1, 1, 0), "ready": 80})
        for overlap in (0, 62):
            upper, lower = make_passes(rng, 1792, overlap)
            specs.append({"n": 1792, "upper": upper, "lower": lower, "ready": 100})
    else:
        raise SystemExit(f"unknown suite {suite}")
    return specs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--suite", default="main")
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    lines = [write_case(args.folder, index, rng, spec)
             for index, spec in enumerate(suite_cases(rng, args.suite))]
    with open(os.path.join(args.folder, "cases.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.writelines(line + "\n" for line in lines)


if __name__ == "__main__":
    main()
