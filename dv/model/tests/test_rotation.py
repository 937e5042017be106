"""Rotation of the model against a scalar reading of the rotation numerics and float64."""
import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_decoder as fd  # noqa: E402
import fn_fp as fp  # noqa: E402
import fn_isa as isa  # noqa: E402
import fn_machine as fm  # noqa: E402
import fn_vector as fv  # noqa: E402

SIZES = [64, 512, 1792, 4096, 14336, 16384]
ORDERS = [1, 2, 12, 20, 28, 32]
TARGET_DB = 70.0
MAX_BLOCKS = 255


# Hadamard matrices of the orders used

def paley_one(q):
    """Order q + 1 from Paley's first construction, q a prime of the form 4j + 3."""
    squares = {(i * i) % q for i in range(1, q)}
    chi = lambda a: 0 if a % q == 0 else (1 if a % q in squares else -1)
    core = np.zeros((q + 1, q + 1), dtype=np.int64)
    core[0, 1:] = 1
    core[1:, 0] = -1
    core[1:, 1:] = [[chi(j - i) for j in range(q)] for i in range(q)]
    return core + np.eye(q + 1, dtype=np.int64)


def hadamard_of(m):
    if m & (m - 1) == 0:
        h = fm.hadamard(m)
    elif m == 28:
        h = fd.paley_hadamard_28()
    else:
        h = paley_one(m - 1)
    assert (h @ h.T == m * np.eye(m)).all()
    return h


def config_for(n, upper, lower, rng, hadamard=True):
    """Settings of both passes; upper and lower are (k, m, blocks)."""
    config = fm.ContextConfig()
    config.rot_n = n % 16384
    config.rot_upper = upper
    config.rot_lower = lower
    for name, (_, m, _) in (("hmat_upper", upper), ("hmat_lower", lower)):
        if hadamard:
            h = hadamard_of(m)
            # Signs flipped by row and column keep it a Hadamard matrix
            h = h * rng.choice([-1, 1], m)[:, None] * rng.choice([-1, 1], m)[None, :]
        else:
            h = rng.choice([-1, 1], (m, m))
        setattr(config, name, fd.hmat_rows(h) + [0] * (32 - m))
    assert fm.rotation_problem(config, n) is None
    return config


# Inputs

FP16_MAX = 0x7BFF


def token_vectors(rng, n):
    """FP16 bits [8, n]: normal, outliers, zero, subnormal, max, max with subnormals, a spike,
    and a token whose first half is zero."""
    bits = np.zeros((8, n), dtype=np.uint16)
    bits[0] = fp.fp32_to_fp16(rng.standard_normal(n).astype(np.float32))
    heavy = rng.standard_t(2, n) * np.where(rng.random(n) < 0.01, 300.0, 1.0)
    bits[1] = fp.fp32_to_fp16(np.clip(heavy, -6e4, 6e4).astype(np.float32))
    bits[3] = rng.integers(1, 0x400, n) | (rng.integers(0, 2, n) << 15)
    bits[4] = FP16_MAX | (rng.integers(0, 2, n) << 15)
    bits[5] = np.where(rng.random(n) < 0.5, FP16_MAX, rng.integers(1, 0x400, n))
    bits[5] |= (rng.integers(0, 2, n) << 15).astype(np.uint16)
    bits[6, rng.integers(0, n)] = fp.fp32_to_fp16(np.float32(rng.uniform(-100, 100)))
    bits[7] = fp.fp32_to_fp16(rng.standard_normal(n).astype(np.float32) * 8)
    bits[7, :n // 2] = 0
    return bits.astype(np.uint16)


def snr_db(reference, value):
    """Per-token ratio of signal energy to error energy, in dB; inf when exact."""
    reference = np.asarray(reference, dtype=np.float64)
    error = np.sum((reference - np.asarray(value, dtype=np.float64)) ** 2, axis=1)
    signal = np.sum(reference ** 2, axis=1)
    with np.errstate(divide="ignore"):
        return np.where(error == 0, np.inf, 10 * np.log10(signal / np.where(error == 0, 1, error)))


worst = {"db": np.inf, "case": None}


def check_against_float64(bits, config, case):
    x = fp.fp16_to_fp32(bits)
    rotated = fm.rotate_int(x, config)
    reference = fm.rotate_float64(x, config)
    zero = ~np.any(x != 0, axis=1)
    assert (fp.bits(rotated[zero]) == 0).all(), f"{case}: zero token not rotated to +0"
    assert np.isfinite(rotated).all(), case
    figures = snr_db(reference[~zero], rotated[~zero])
    lowest = float(figures.min())
    if lowest < worst["db"]:
        worst.update(db=lowest, case=case)
    assert lowest >= TARGET_DB, f"{case}: {lowest:.1f} dB below {TARGET_DB} dB"

    # The quantized output of a zero token is zeros with scale 0
    q, h = fv.quantize(rotated.T)
    assert (q[:, zero] == 0).all() and (h[zero] == 0).all()
    return lowest


# Scalar reading of the rotation numerics, independent of the model's array code

def fwht(values):
    values = list(values)
    width = 1
    while width < len(values):
        for start in range(0, len(values), 2 * width):
            for i in range(start, start + width):
                a, b = values[i], values[i + width]
                values[i], values[i + width] = a + b, a - b
        width *= 2
    return values


def scalar_pass(values, k, m, rows):
    """values: list of float (FP32 values) of the pass range for one token."""
    size = 1 << k
    values = [0.0 if abs(v) < 2.0 ** -126 else v for v in values]
    nonzero = [abs(v) for v in values if v != 0]
    if not nonzero:
        return [0.0] * len(values)
    exponent = max(math.frexp(v)[1] - 1 for v in nonzero)
    integers = [round(math.ldexp(v, 20 - exponent)) for v in values]
    assert max(abs(a) for a in integers) <= 1 << 21
    factor = float(np.float32(1.0 / math.sqrt(m * (1 << (k % 2)))))
    out = []
    for block in range(0, len(values), m * size):
        runs = [fwht(integers[block + a * size:block + (a + 1) * size]) for a in range(m)]
        for r in range(m):
            for i in range(size):
                y = sum((-1 if (rows[r] >> a) & 1 else 1) * runs[a][i] for a in range(m))
                assert -(1 << 32) <= y < (1 << 32)
                product = float(np.float32(float(np.float32(y)) * factor))
                scaled = math.ldexp(product, exponent - 20 - k // 2)
                out.append(0.0 if abs(scaled) < 2.0 ** -126 else scaled)
    return out


def scalar_rotate(x, config):
    n = x.shape[1]
    out = [[float(v) for v in row] for row in x]
    for (k, m, blocks), rows, upper in ((config.rot_upper, config.hmat_upper, True),
                                        (config.rot_lower, config.hmat_lower, False)):
        if blocks == 0:
            continue
        width = blocks * (m << k)
        start = 0 if upper else n - width
        for token in out:
            token[start:start + width] = scalar_pass(token[start:start + width], k, m, rows)
    return np.array(out, dtype=np.float32)


SCALAR_CASES = [
    (64, (1, 1, 32), (6, 1, 1)),
    (64, (2, 3, 5), (1, 13, 1)),
    (512, (6, 8, 1), (3, 5, 7)),
    (512, (5, 12, 1), (4, 32, 1)),
    (1792, (6, 28, 1), (6, 28, 0)),
    (1792, (6, 5, 3), (5, 12, 3)),
    (1792, (3, 31, 5), (4, 17, 4)),
]


@pytest.mark.parametrize("n, upper, lower", SCALAR_CASES)
def test_model_matches_scalar_definition(n, upper, lower):
    rng = np.random.default_rng(n + upper[1] + lower[1])
    config = config_for(n, upper, lower, rng, hadamard=False)
    x = fp.fp16_to_fp32(token_vectors(rng, n))
    assert (fp.bits(fm.rotate_int(x, config)) == fp.bits(scalar_rotate(x, config))).all()


def test_factor_is_the_nearest_fp32():
    from fractions import Fraction
    for m in range(1, 33):
        for odd in (0, 1):
            r = np.float32(1.0 / math.sqrt(m << odd))
            exact_square = Fraction(1, m << odd)
            neighbours = [np.nextafter(r, np.float32(0)), r, np.nextafter(r, np.float32(1))]
            # The nearest FP32 minimizes the distance to 1/sqrt, compared through squares
            distance = lambda v: abs(Fraction(float(v)) ** 2 - exact_square) / (
                Fraction(float(v)) + Fraction(math.sqrt(exact_square)))
            assert min(neighbours, key=distance) == r


# Block shapes over the sizes

def shapes(n):
    for m in ORDERS:
        for k in range(1, 7):
            b = m << k
            blocks = n // b
            if blocks == 0 or blocks > MAX_BLOCKS:
                continue
            yield k, m, blocks


@pytest.mark.parametrize("n", SIZES)
def test_every_block_shape_above_70_db(n):
    rng = np.random.default_rng(n)
    count = 0
    for k, m, blocks in shapes(n):
        width = blocks * (m << k)
        # The lower pass covers what the upper pass leaves, with its own shape
        lower = (k, m, blocks) if width < n else (1, 1, 0)
        config = config_for(n, (k, m, blocks), lower, rng)
        for _ in range(2):
            check_against_float64(token_vectors(rng, n), config, f"n {n} k {k} m {m}")
        count += 1
    assert count > 0


# Overlaps of the two passes. Every block size m x 2^k is even because k is at least 1, so
# an overlap is even too, and 2, 62 and 66 stand in for odd overlaps next to 0, 64 and full.
OVERLAPS = [0, 2, 62, 64, 66, "full"]


def overlap_pair(n, overlap, rng):
    """Upper and lower settings whose overlap U + L - n is the given one."""
    candidates = []
    for m_u in ORDERS + [4, 8, 16, 24]:
        for k_u in range(1, 7):
            b_u = m_u << k_u
            for blocks_u in range(1, min(MAX_BLOCKS, n // b_u) + 1):
                lower_width = n + overlap - blocks_u * b_u
                if lower_width <= 0 or lower_width > n:
                    continue
                for m_l in ORDERS + [4, 8, 16, 24]:
                    for k_l in range(1, 7):
                        b_l = m_l << k_l
                        if lower_width % b_l == 0 and lower_width // b_l <= MAX_BLOCKS:
                            candidates.append(((k_u, m_u, blocks_u),
                                               (k_l, m_l, lower_width // b_l)))
    assert candidates, f"no settings for overlap {overlap} at n = {n}"
    # Prefer pairs whose two block sizes differ, so the overlap cuts blocks unevenly
    uneven = [c for c in candidates if c[0][1] << c[0][0] != c[1][1] << c[1][0]]
    pool = uneven or candidates
    return pool[rng.integers(len(pool))]


@pytest.mark.parametrize("n", SIZES)
@pytest.mark.parametrize("overlap", OVERLAPS)
def test_overlaps_above_70_db(n, overlap):
    rng = np.random.default_rng(7 * n + (n if overlap == "full" else overlap))
    amount = n if overlap == "full" else overlap
    if amount > n or (amount == n and overlap != "full"):
        pytest.skip(f"overlap {amount} is the full overlap or more at n = {n}")
    for _ in range(3):
        upper, lower = overlap_pair(n, amount, rng)
        config = config_for(n, upper, lower, rng)
        assert fm.pass_width(upper) + fm.pass_width(lower) - n == amount
        check_against_float64(token_vectors(rng, n), config,
                              f"n {n} overlap {amount} upper {upper} lower {lower}")


def test_zero_tokens_and_zero_pass_ranges():
    rng = np.random.default_rng(11)
    n = 1792
    config = config_for(n, (6, 4, 3), (5, 12, 3), rng)
    bits = token_vectors(rng, n)
    bits[0] = 0x8000
    bits[2] = 0
    bits[6] = 0
    bits[6, 1700] = 0x3C00
    x = fp.fp16_to_fp32(bits)
    rotated = fm.rotate_int(x, config)
    assert (fp.bits(rotated[0]) == 0).all() and (fp.bits(rotated[2]) == 0).all()
    # Only the lower pass sees the single value, so the upper range stays zero
    assert (rotated[6, :640] == 0).all() and np.count_nonzero(rotated[6]) > 0
    check_against_float64(bits, config, "zero ranges")


def test_subnormal_and_max_extremes():
    rng = np.random.default_rng(12)
    for n, upper, lower in ((4096, (6, 32, 2), (6, 32, 0)), (16384, (6, 32, 8), (5, 20, 10)),
                            (14336, (6, 28, 8), (6, 28, 0))):
        config = config_for(n, upper, lower, rng)
        bits = np.zeros((8, n), dtype=np.uint16)
        bits[0] = 0x0001
        bits[1] = 0x03FF | (rng.integers(0, 2, n) << 15)
        bits[2] = FP16_MAX
        bits[3] = FP16_MAX | (rng.integers(0, 2, n) << 15)
        bits[4, ::2] = FP16_MAX
        bits[4, 1::2] = 0x0001
        bits[5] = rng.integers(1, 0x400, n)
        bits[6, 0] = 0x8001
        bits[7] = rng.integers(0, 0x7C00, n) | (rng.integers(0, 2, n) << 15)
        check_against_float64(bits.astype(np.uint16), config, f"extremes n {n}")


def test_worst_figure_recorded():
    # Runs last in this file and reports the lowest figure of all the cases above
    assert worst["case"] is not None
    print(f"\nworst rotation figure {worst['db']:.2f} dB ({worst['case']})")


# ROTATE through a step program

def rotate_program(length):
    return [isa.encode("ROTATE", src=0, dest=2048, work=4096, length=isa.size_imm(length)),
            isa.encode("END")]


def test_rotate_instruction_quantizes_the_rotation():
    rng = np.random.default_rng(13)
    n = 1792
    machine = fm.Machine()
    machine.config[0] = config_for(n, (6, 5, 3), (5, 12, 3), rng, hadamard=False)
    bits = token_vectors(rng, n)
    machine.write_rows(0, bits.T, isa.ELEM_FP16)
    machine.run_step(0, rotate_program(n), fm.Step([0] * 8, 0, 0))
    rotated = fm.rotate_int(fp.fp16_to_fp32(bits), machine.config[0]).T
    q, h = fv.quantize(rotated)
    assert (fp.bits(machine.read_rows(4096, n, isa.ELEM_FP32)) == fp.bits(rotated)).all()
    assert (machine.read_rows(2048, n, isa.ELEM_INT8) == q).all()
    assert (machine.words(2048 + n // 4, 1).view(np.uint16)[:8] == h).all()
    assert (machine.words(2048 + n // 4, 1).view(np.uint16)[8:] == 0).all()


@pytest.mark.parametrize("rot_n, length, upper, lower, reason", [
    (1792, 1856, (6, 28, 1), (6, 28, 0), "length"),
    (1792, 1728, (6, 28, 1), (6, 28, 0), "length"),
    (1792, 1792, (6, 5, 3), (5, 12, 2), "leave"),
    (1792, 1792, (6, 5, 6), (5, 12, 0), "outside"),
    (1792, 1792, (1, 1, 0), (6, 1, 29), "outside"),
    (1800, 1800, (2, 1, 225), (2, 1, 225), "multiple"),
    (0, 1792, (6, 32, 8), (6, 32, 0), "length"),
])
def test_illegal_rotate_faults_with_cause_3(rot_n, length, upper, lower, reason):
    machine = fm.Machine()
    config = machine.config[0]
    config.rot_n = rot_n
    config.rot_upper = upper
    config.rot_lower = lower
    program = [isa.encode("NOP"), isa.encode("NOP")] + rotate_program(length)
    with pytest.raises(fm.ModelFault) as fault:
        machine.run_step(0, program, fm.Step([0] * 8, 0, 0))
    assert fault.value.cause == 3 and fault.value.index == 2
    assert reason in str(fault.value)


def test_rot_n_zero_means_16384():
    machine = fm.Machine()
    config = machine.config[0]
    config.rot_upper = (6, 32, 8)
    assert fm.rotation_n(config) == 16384
    assert fm.rotation_problem(config, 16384) is None
