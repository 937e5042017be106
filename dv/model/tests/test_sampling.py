"""Checks of the stochastic sampling model: the generator, the noise, the race and the coupling."""
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_sampling as fs  # noqa: E402

ONES = 0xFFFFFFFF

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


@pytest.mark.parametrize("df,table", [(1, 10.828), (3, 16.266), (7, 24.322), (15, 37.697),
                                      (30, 59.703)])
def test_chi_square_critical_values(df, table):
    # Printed tables give three decimals
    assert abs(fs.chi_square_critical(df, 0.001) - table) < 0.0015


def test_chi_square_tail_of_two_degrees():
    # With two degrees of freedom the tail is exp(-x / 2)
    for x in (0.5, 3.0, 13.8):
        assert abs(fs.chi_square_tail(x, 2) - np.exp(-x / 2)) < 1e-14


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
