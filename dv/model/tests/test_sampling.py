"""Checks of the stochastic sampling model: the generator, the noise, the race and the coupling."""
import ctypes
import os
import re
import shutil
import subprocess
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(HERE, ".."))
import fn_fp as fp  # noqa: E402
import fn_sampling as fs  # noqa: E402

ONES = 0xFFFFFFFF
C_SCAN = os.path.join(ROOT, "dv", "model", "noise_scan.c")
NOISE_PACKAGE = os.path.join(ROOT, "rtl", "spec", "fn_spec_noise_table_pkg.sv")

# Bounds of the numerics over every word: the FP32 noise within 2^-20 of float64, and the integer
# noise within 3.34e-8 (printed to three digits, so the bound takes the next value up)
FLOAT_BOUND = 2.0 ** -20
FIXED_BOUND = 3.35e-8

# Random123's known answers for Threefry-2x32-20: counter, key, result
KNOWN_ANSWERS = [
    ((0, 0), (0, 0), (0x6B200159, 0x99BA4EFE)),
    ((ONES, ONES), (ONES, ONES), (0x1CB996FC, 0xBB002BE7)),
    ((0x243F6A88, 0x85A308D3), (0x13198A2E, 0x03707344), (0xC4923A9C, 0x483DF7A0)),
]


@pytest.mark.parametrize("counter,key,expected", KNOWN_ANSWERS)
def test_threefry_known_answers(counter, key, expected):
    words = fs.threefry2x32(counter[0], counter[1], key[0], key[1])
    assert tuple(int(word) for word in words) == expected


def test_threefry_vectorized_matches_scalar():
    rng = np.random.default_rng(11)
    c0, c1, k0, k1 = (rng.integers(0, 2 ** 32, 64, dtype=np.uint64) for _ in range(4))
    x0, x1 = fs.threefry2x32(c0, c1, k0, k1)
    for i in range(64):
        y0, y1 = fs.threefry2x32(int(c0[i]), int(c1[i]), int(k0[i]), int(k1[i]))
        assert (int(y0), int(y1)) == (int(x0[i]), int(x1[i]))


def test_seed_words():
    assert fs.split_seed(0x03707344_13198A2E) == (0x13198A2E, 0x03707344)


def test_counter_layout_example():
    # The numerics' example: seed 0x0123456789ABCDEF, channel 7, entries 102 and 101
    x0, x1 = fs.threefry2x32(7, 51, 0x89ABCDEF, 0x01234567)
    assert (int(x0), int(x1)) == (0x00CA8978, 0x1ED40309)
    words = fs.noise_words(0x0123456789ABCDEF, [102, 101], 7)
    assert [int(word) for word in words] == [0x00CA8978, 0x6F8FEB76]


def test_entries_wrap_at_two_to_the_32():
    a = fs.noise_words(99, [0, 1, 2 ** 32 - 1], [3, 3, 3])
    b = fs.noise_words(99, [2 ** 32, 2 ** 32 + 1, 2 ** 33 - 1], [3, 3, 3])
    assert list(a) == list(b)


# Noise

def test_noise_table_check_values():
    table = fs.NOISE_TABLE
    assert tuple(table[0]) == (2095107, 1046532, -2040)
    assert tuple(table[255]) == (743212030, 524801, -513)
    assert tuple(table[:256].sum(axis=0)) == (106183872824, 186065156, -262135)
    assert tuple(table[256]) == (1049430, 525143, 856)
    assert tuple(table[383]) == (348867022, 925449, 2939)
    assert tuple(table[256:].sum(axis=0)) == (20325323901, 87680044, 202051)


def noise_table_margins():
    """Distance of every scaled coefficient, in float64, from a rounding tie."""
    margins = []
    for i in range(fs.NOISE_ROWS):
        if i < 256:
            a = (i + 0.5) / 256
            values = (2.0 ** 30 * np.log1p(a), 2.0 ** 20 / (1 + a),
                      2.0 ** 12 * (-0.5 / ((1 + a) * (1 + a))))
        else:
            a = (i - 256 + 0.5) / 256
            big_l, p = -np.log1p(-a), 1 / (1 - a)
            values = (2.0 ** 30 * (np.log(big_l) - np.log(a)), 2.0 ** 20 * (p / big_l - 1 / a),
                      2.0 ** 12 * 0.5 * (p * p / big_l - (p / big_l) * (p / big_l) + 1 / (a * a)))
        margins += [abs(value - np.floor(value) - 0.5) for value in values]
    return np.array(margins)


def test_noise_table_rounding_is_settled():
    # Far above the float64 error of the formulas, so every correct evaluation rounds the same
    assert noise_table_margins().min() > 1e-9


def test_noise_table_margin_as_stated():
    assert noise_table_margins().min() >= 2.9e-5


@pytest.mark.parametrize("word,fixed,pattern", [
    (0x00000000, -3360806148, 0xC04851D5),
    (0x7FFFFFFF, 393540251, 0x3EBBA795),
    (0x80000000, 393540277, 0x3EBBA796),
    (0xFFFFFFFF, 24560616885, 0x41B6FDA9),
])
def test_noise_examples(word, fixed, pattern):
    assert int(fs.noise_fixed(np.uint32(word))) == fixed
    assert int(fp.bits(fs.noise(np.uint32(word)))) == pattern


def edge_words():
    """Words at the ends of both halves, at every power of two and its neighbours in each half,
    and at the edges of every table segment of the first evaluation."""
    words = {0, 1, 2, 0x7FFFFFFE, 0x7FFFFFFF, 0x80000000, 0x80000001, 0xFFFFFFFE, 0xFFFFFFFF}
    for k in range(32):
        for delta in (-1, 0, 1):
            words.add(((1 << k) + delta) & 0xFFFFFFFF)
            words.add((0xFFFFFFFF - (1 << k) + delta) & 0xFFFFFFFF)
    for e in range(1, 32):
        for row in range(256):
            for edge in (0, 1 << 23):
                m = (1 << e) + (((row << 23) + edge) >> (31 - e))
                for odd in (m - 2, m - 1, m, m + 1, m + 2):
                    if odd % 2 and 0 < odd < 2 ** 32:
                        s = (odd - 1) // 2
                        words.add(s)
                        words.add(0xFFFFFFFF - s)
    return np.array(sorted(words), dtype=np.uint32)


def test_noise_against_float64_on_edges_and_samples():
    rng = np.random.default_rng(17)
    words = np.concatenate([edge_words(), rng.integers(0, 2 ** 32, 1 << 20, dtype=np.uint64)
                            .astype(np.uint32)])
    error = np.abs(fs.noise(words).astype(np.float64) - fs.noise_reference(words))
    assert error.max() <= FLOAT_BOUND
    fixed_error = np.abs(fs.noise_fixed(words) * 2.0 ** -30 - fs.noise_reference(words))
    assert fixed_error.max() <= FIXED_BOUND


def test_noise_results_are_normal_or_zero():
    rng = np.random.default_rng(18)
    words = np.concatenate([edge_words(), rng.integers(0, 2 ** 32, 1 << 18, dtype=np.uint64)
                            .astype(np.uint32)])
    fixed = fs.noise_fixed(words)
    raw = fp.bits(fs.noise(words))
    field = (raw >> 23) & 0xFF
    assert np.all(((field != 0) & (field != 255)) | ((raw == 0) & (fixed == 0)))


@pytest.fixture(scope="module")
def cscan(tmp_path_factory):
    compiler = shutil.which(os.environ.get("CC", "cc"))
    assert compiler, "no C compiler for the noise scan"
    library = tmp_path_factory.mktemp("noise") / "noise_scan.so"
    # Fast math lets the reference's logarithms use the vector library, which takes a third off
    # the scan. The noise itself is integer arithmetic and one exact conversion, and the model
    # comparison below holds the C results to the model's bits.
    subprocess.run([compiler, "-O3", "-march=native", "-ffast-math", "-std=gnu11", "-shared",
                    "-fPIC", "-ffp-contract=off", C_SCAN, "-o", str(library), "-lm", "-lpthread"],
                   check=True)
    lib = ctypes.CDLL(str(library))
    lib.noise_scan_table.argtypes = [ctypes.c_void_p]
    lib.noise_scan_eval.argtypes = [ctypes.c_void_p, ctypes.c_void_p, ctypes.c_void_p,
                                    ctypes.c_long]
    lib.noise_scan_range.argtypes = [ctypes.c_uint64, ctypes.c_uint64, ctypes.c_int,
                                     ctypes.c_void_p]
    table = np.zeros((fs.NOISE_ROWS, 3), dtype=np.int64)
    lib.noise_scan_table(table.ctypes.data)
    lib.table = table
    return lib


def test_c_table_matches_model(cscan):
    assert np.array_equal(cscan.table, fs.NOISE_TABLE)


def test_c_noise_matches_model(cscan):
    rng = np.random.default_rng(19)
    words = np.ascontiguousarray(np.concatenate([
        edge_words(), rng.integers(0, 2 ** 32, 1 << 21, dtype=np.uint64).astype(np.uint32)]))
    fixed = np.empty(words.size, dtype=np.int64)
    raw = np.empty(words.size, dtype=np.uint32)
    cscan.noise_scan_eval(words.ctypes.data, fixed.ctypes.data, raw.ctypes.data, words.size)
    assert np.array_equal(fixed, fs.noise_fixed(words))
    assert np.array_equal(raw, fp.bits(fs.noise(words)))


def test_noise_every_word_within_bound(cscan):
    """The C implementation, equal to the model on the words above, over all 2^32 words."""
    threads = len(os.sched_getaffinity(0))
    out = np.zeros(5, dtype=np.float64)
    assert cscan.noise_scan_range(0, 2 ** 32 - 1, threads, out.ctypes.data) == 0
    float_error, float_word, fixed_error, fixed_word, odd = out
    print(f"noise over every word: FP32 error {float_error:.4g} at {int(float_word):#010x}, "
          f"integer error {fixed_error:.4g} at {int(fixed_word):#010x}")
    assert odd == 0
    assert float_error <= FLOAT_BOUND
    assert fixed_error <= FIXED_BOUND
    # The worst words are where the numerics place them
    worst = np.array([float_word, fixed_word], dtype=np.uint32)
    reference = fs.noise_reference(worst)
    assert abs(float(fs.noise(worst[:1])[0]) - reference[0]) == pytest.approx(float_error)
    assert abs(int(fs.noise_fixed(worst[1:])[0]) * 2.0 ** -30 - reference[1]) == \
        pytest.approx(fixed_error)


def test_noise_table_of_the_rtl():
    """The generated table of the RTL package against the model's, row by row."""
    assert os.path.isfile(NOISE_PACKAGE), "no noise table package"
    with open(NOISE_PACKAGE) as handle:
        rows = re.findall(r"c0:\s*30'h([0-9A-Fa-f_]+),\s*c1:\s*20'h([0-9A-Fa-f_]+),\s*"
                          r"c2:\s*13'h([0-9A-Fa-f_]+)", handle.read())
    assert len(rows) == fs.NOISE_ROWS
    table = np.array([[int(field.replace("_", ""), 16) for field in row] for row in rows])
    table[:, 2] = np.where(table[:, 2] >= 1 << 12, table[:, 2] - (1 << 13), table[:, 2])
    assert np.array_equal(table, fs.NOISE_TABLE)


# Race

def bits_of(values):
    return fp.bits(np.asarray(values, dtype=np.float32))


def test_race_ties_go_to_the_lowest_channel():
    keys = fp.from_bits(np.array([0x3F800000, 0x40000000, 0x40000000, 0x3F800000],
                                 dtype=np.uint32))
    assert fs.race_winner(keys) == 1
    # Both zeros, and subnormals, are one value
    zeros = fp.from_bits(np.array([0xBF800000, 0x80000000, 0x00000000, 0x00000005],
                                  dtype=np.uint32))
    assert fs.race_winner(zeros) == 1


def test_race_skips_nan():
    keys = fp.from_bits(np.array([0x7FC00000, 0xFF800000, 0xFFC00001, 0xC0000000],
                                 dtype=np.uint32))
    assert fs.race_winner(keys) == 3
    assert fs.race_winner(fp.from_bits(np.array([0x7FC00000, 0xFFC00000], dtype=np.uint32))) == 0


def test_race_keys_use_the_unit_operations():
    # A subnormal product flushes to zero, and an infinite logit gives an infinite key
    logits = bits_of([1.0, -np.inf, np.inf, 3.0])
    noise = np.float32([0.5, 0.25, -1.0, 2.0])
    keys = fs.race_keys(logits, 0x00800000, noise)
    assert list(fp.bits(keys)) == list(bits_of([0.5, -np.inf, np.inf, 2.0]))
    nan_key = fs.race_keys(np.uint32(0x7FC00001), 0x3F800000, np.float32(1.0))
    assert np.isnan(nan_key)


def test_step_lanes_sample_consecutive_entries():
    rng = np.random.default_rng(21)
    logits = rng.integers(0x3E000000, 0x41000000, (8, 50)).astype(np.uint32)
    seed, position = 0xDEADBEEF_01234567, 2 ** 32 - 4
    lanes = fs.sample_step(logits, 0x3F800000, seed, position)
    for lane in range(8):
        entry = (position + lane + 1) % 2 ** 32
        words = fs.noise_words(seed, entry, np.arange(50))
        keys = fp.add(fp.mul(fp.from_bits(logits[lane]), np.float32(1.0)), fs.noise(words))
        assert lanes[lane] == int(np.argmax(fs.compare_key(keys)))


def test_race_follows_softmax():
    """The model's race over 200,000 entries, against softmax(x / T) by chi-square at 0.001."""
    logits = [-1.5, 0.0, 0.75, 1.25, -0.25, 2.0, 0.5, -2.5]
    for inv_temp in (0.5, 1.0, 2.0):
        rows = np.broadcast_to(bits_of(logits), (200_000, len(logits)))
        tokens = fs.sample_stream(rows, int(bits_of(inv_temp)), 0x5EED_0000_0000_0001 + 1, 77)
        counts = np.bincount(tokens, minlength=len(logits))
        expected = 200_000 * fs.softmax(logits, inv_temp)
        statistic = float(np.sum((counts - expected) ** 2 / expected))
        assert statistic < fs.chi_square_critical(len(logits) - 1, 0.001)


def test_race_coupling_against_formula():
    """Target and draft raced with the same noise agree as often as the coupling says."""
    target = [0.5, -1.0, 1.5, 0.0, 1.0, -0.5, 0.25, -2.0]
    draft = [0.0, -0.5, 1.0, 0.75, 1.5, -1.5, -0.25, -1.0]
    draws = 200_000
    seed = 0x0BAD_CAFE_1234_5678
    same = fs.sample_stream(np.broadcast_to(bits_of(target), (draws, 8)), 0x3F800000, seed, 5) \
        == fs.sample_stream(np.broadcast_to(bits_of(draft), (draws, 8)), 0x3F800000, seed, 5)
    exact = fs.coupling_acceptance(fs.softmax(target), fs.softmax(draft))
    sigma = np.sqrt(exact * (1 - exact) / draws)
    assert abs(same.mean() - exact) <= 4 * sigma


# Coupling

COUPLING_CASES = [
    (np.array([0.5, 0.3, 0.2]), np.array([0.2, 0.3, 0.5])),
    (np.array([0.7, 0.1, 0.1, 0.1]), np.array([0.25, 0.25, 0.25, 0.25])),
    (np.array([0.5, 0.5, 0.0]), np.array([0.0, 0.5, 0.5])),
    (np.array([0.05, 0.15, 0.3, 0.2, 0.1, 0.2]), np.array([0.3, 0.1, 0.1, 0.2, 0.25, 0.05])),
]


def test_coupling_of_equal_distributions_is_one():
    p = fs.softmax(np.array([1.0, -2.0, 0.5, 3.0]))
    assert abs(fs.coupling_acceptance(p, p) - 1.0) < 1e-12


def test_coupling_of_disjoint_distributions_is_zero():
    assert fs.coupling_acceptance(np.array([1.0, 0.0]), np.array([0.0, 1.0])) == 0.0


def test_coupling_of_two_tokens():
    # G0 - G1 is logistic, and the races pick token 0 above ln(p1 / p0) and ln(q1 / q0), so they
    # disagree only between the two thresholds
    p, q = np.array([0.8, 0.2]), np.array([0.4, 0.6])
    expected = 1 - (1 / (1 + p[1] / p[0]) - 1 / (1 + q[1] / q[0]))
    assert abs(fs.coupling_acceptance(p, q) - expected) < 1e-12


def test_coupling_is_at_most_total_variation_bound():
    rng = np.random.default_rng(5)
    for _ in range(50):
        p = fs.softmax(rng.normal(size=6))
        q = fs.softmax(rng.normal(size=6))
        assert fs.coupling_acceptance(p, q) <= np.sum(np.minimum(p, q)) + 1e-12


@pytest.mark.parametrize("case", range(len(COUPLING_CASES)))
def test_coupling_against_monte_carlo(case):
    p, q = COUPLING_CASES[case]
    draws = 400_000
    exact = fs.coupling_acceptance(p, q)
    measured = fs.coupling_monte_carlo(p, q, draws, np.random.default_rng(100 + case))
    sigma = np.sqrt(exact * (1 - exact) / draws)
    assert abs(measured - exact) <= 4 * sigma + 1e-12
