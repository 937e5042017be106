"""Checks of the model's FP rules against known IEEE cases and float64 bounds."""
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import fn_fp as fp  # noqa: E402


def b(x):
    return int(fp.bits(np.float32(x)))


def f(pattern):
    return fp.from_bits(np.uint32(pattern))


def test_add_ties_to_even():
    assert b(fp.add(1.0, 2.0 ** -24)) == b(1.0)
    assert fp.add(np.float32(1 + 2.0 ** -23), 2.0 ** -24) == np.float32(1 + 2.0 ** -22)


def test_add_flush_on_exact_value():
    assert b(fp.add(1.5 * 2.0 ** -126, -(2.0 ** -126))) == 0
    assert b(fp.add(-1.5 * 2.0 ** -126, 2.0 ** -126)) == 0x80000000


def test_exact_result_just_below_min_normal_flushes():
    # (1 - 2^-24) x 2^-126 would round up to 2^-126
    product = fp.mul(f(0x3F7FFFFF), f(0x00800000))
    assert b(product) == 0


def test_zero_signs():
    assert b(fp.add(1.0, -1.0)) == 0
    assert b(fp.add(-0.0, -0.0)) == 0x80000000
    assert b(fp.add(0.0, -0.0)) == 0


def test_subnormal_inputs_read_as_zero():
    assert b(fp.add(f(0x00000001), 0.0)) == 0
    assert b(fp.mul(f(0x80000010), 1.0)) == 0x80000000


def test_nan_is_canonical():
    assert b(fp.add(np.inf, -np.inf)) == fp.CANONICAL_NAN
    assert b(fp.mul(0.0, np.inf)) == fp.CANONICAL_NAN
    assert b(fp.add(f(0xFFC12345), 1.0)) == fp.CANONICAL_NAN


def test_overflow_gives_infinity():
    assert fp.mul(3e38, 10.0) == np.inf
    assert fp.add(-3.4e38, -3.4e38) == -np.inf


def test_conversions():
    assert fp.fp32_to_int8(np.float32(2.5)) == 2
    assert fp.fp32_to_int8(np.float32(-3.5)) == -4
    assert fp.fp32_to_int8(np.float32(300.0)) == 127
    assert fp.fp32_to_int8(np.float32(-np.inf)) == -127
    assert fp.fp32_to_int8(f(0x7FC00000)) == 0
    assert int(fp.fp32_to_fp16(np.float32(65519.0))) == 0x7BFF
    assert int(fp.fp32_to_fp16(np.float32(65520.0))) == 0x7C00
    assert int(fp.fp32_to_fp16(f(0x7F800001))) == 0x7E00
    assert int(fp.fp32_to_fp16(np.float32(2.0 ** -24))) == 0x0001
    assert b(fp.fp16_to_fp32(np.uint16(0x0001))) == b(2.0 ** -24)
    assert fp.int32_to_fp32(16777217) == np.float32(16777216.0)
    assert fp.int32_to_fp32(16777219) == np.float32(16777220.0)


def test_max_total_order():
    assert b(fp.vmax(-0.0, 0.0)) == 0
    assert b(fp.vmax(0.0, -0.0)) == 0
    assert b(fp.vmax(np.inf, f(0x7FC00000))) == 0x7FC00000
    assert fp.vmax(-1.0, -2.0) == -1.0


def test_compare_unit():
    assert not fp.greater(0.0, -0.0)
    assert not fp.greater(f(0x7FC00000), 1.0)
    assert not fp.greater(f(0x00000005), 0.0)


@pytest.mark.parametrize("function,reference", [
    (fp.rcp, lambda x: 1.0 / x),
    (fp.rsqrt, lambda x: 1.0 / np.sqrt(x)),
    (fp.exp, np.exp),
])
def test_table_functions_within_bound(function, reference):
    rng = np.random.default_rng(7)
    if function is fp.exp:
        x = rng.uniform(-87.0, 88.0, 20000).astype(np.float32)
    elif function is fp.rsqrt:
        x = np.exp(rng.uniform(-80, 80, 20000)).astype(np.float32)
    else:
        x = (np.exp(rng.uniform(-80, 80, 20000)) * rng.choice([-1, 1], 20000)).astype(np.float32)
    y = function(x).astype(np.float64)
    exact = reference(x.astype(np.float64))
    normal = (np.abs(exact) >= 2.0 ** -126) & (np.abs(exact) < 2.0 ** 128)
    error = np.abs(y[normal] - exact[normal]) / np.abs(exact[normal])
    assert error.max() <= 2.0 ** -23


def test_table_function_specials():
    assert b(fp.rcp(0.0)) == 0x7F800000
    assert b(fp.rcp(-0.0)) == 0xFF800000
    assert b(fp.rcp(-np.inf)) == 0x80000000
    assert b(fp.rsqrt(-0.0)) == 0x7F800000
    assert b(fp.rsqrt(-1.0)) == fp.CANONICAL_NAN
    assert b(fp.rsqrt(np.inf)) == 0
    assert b(fp.exp(89.0)) == 0x7F800000
    assert b(fp.exp(-89.0)) == 0
    assert b(fp.exp(f(0x7FC00001))) == fp.CANONICAL_NAN
    assert fp.exp(0.0) == 1.0


def test_rcp_exact_powers_of_two():
    for e in range(-100, 100, 7):
        assert fp.rcp(np.float32(2.0 ** e)) == np.float32(2.0 ** -e)
