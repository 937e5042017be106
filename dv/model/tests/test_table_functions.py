"""Exp, rcp and rsqrt of the Python model against the C model of dv/vec and float64."""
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

C_MODEL = os.path.join(ROOT, "dv", "vec", "model.c")
TABLE_GENERATOR = os.path.join(ROOT, "rtl", "vec", "fn_vec_table_gen.py")
C_INDEX = {"exp": 0, "rcp": 1, "rsqrt": 2}
CHUNK = 1 << 18

# Bounds of the specification, in ulp of the exact value, for exact results in the normal range
ULP_BOUND = {"rcp": 0.566, "rsqrt": 0.577, "exp": 0.630}
RELATIVE_BOUND = 2.0 ** -23
MIN_NORMAL = 2.0 ** -126

# Specification check values of the tables
CHECKS = {
    "RCP": (510, 257, 45426),
    "RSQRT": (1020, 513, 92684),
    "EXP": (1073741824, 2124350982, 98605346477),
}
CONSTANTS = {"INV_LN2": 0xB8AA3B296, "C1": 23258160, "C2": 15743, "C3": 28}


@pytest.fixture(scope="module")
def cmodel(tmp_path_factory):
    compiler = shutil.which(os.environ.get("CC", "cc"))
    assert compiler, "no C compiler for the C model"
    library = tmp_path_factory.mktemp("cmodel") / "vec_model.so"
    # No FMA contraction, so C float steps round as the numerics say
    subprocess.run([compiler, "-O2", "-std=gnu11", "-shared", "-fPIC", "-ffp-contract=off",
                    C_MODEL, "-o", str(library), "-lm"], check=True)
    lib = ctypes.CDLL(str(library))
    lib.vec_model_table_sweep.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p,
                                          ctypes.c_long]
    lib.vec_model_table_entry.restype = ctypes.c_ulonglong
    lib.vec_model_table_entry.argtypes = [ctypes.c_int, ctypes.c_int]
    return lib


def c_eval(lib, name, raw):
    raw = np.ascontiguousarray(raw, dtype=np.uint32)
    out = np.empty_like(raw)
    lib.vec_model_table_sweep(C_INDEX[name], raw.ctypes.data, out.ctypes.data, raw.size)
    return out


def python_eval(name, raw):
    return fp.bits(getattr(fp, name)(fp.from_bits(raw))).astype(np.uint32)


def reference(name, raw):
    with np.errstate(all="ignore"):
        x = fp.from_bits(raw).astype(np.float64)
        if name == "exp":
            return np.exp(x)
        if name == "rcp":
            return 1.0 / x
        return 1.0 / np.sqrt(x)


# Inputs

def pattern(sign, field, mantissa):
    return ((np.uint32(sign) << 31) | (np.uint32(field) << 23) | np.uint32(mantissa)).astype(
        np.uint32)


SPECIALS = np.array([
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00400000,
    0x00800000, 0x80800000, 0x00800001, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x7E800000,
    0x7E800001, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001,
    0x7FFFFFFF, 0xFFFFFFFF, 0x3F800000, 0xBF800000, 0x3F7FFFFF, 0x3F800001, 0x40000000,
    0x42B20000, 0xC2B20000, 0x42B1FFFF, 0xC2B1FFFF, 0x42B20001, 0xC2B20001,
    # Worst exp input of all patterns, from a run of the C model over every one
    0x410FE97E,
], dtype=np.uint32)


def edge_patterns(rng):
    """Every exponent field with the end mantissas, the table index edges and random ones."""
    mantissas = np.concatenate([
        [0, 1, 2, 0x7FFFFF, 0x7FFFFE, 0x400000, 0x3FFFFF, 0xFFFF, 0x10000, 0x1FFFF, 0x20000],
        rng.integers(0, 1 << 23, 53)]).astype(np.uint32)
    fields = np.arange(256, dtype=np.uint32)
    grid = pattern(0, fields[:, None], mantissas[None, :]).reshape(-1)
    return np.concatenate([grid, grid | np.uint32(0x80000000), SPECIALS])


def window(center, half):
    """Every pattern within half of center, for both signs of center."""
    raw = np.arange(center - half, center + half + 1, dtype=np.int64).astype(np.uint32)
    return np.concatenate([raw, raw ^ np.uint32(0x80000000)])


def sweep_inputs(name, rng, dense):
    """Yields the input chunks of one function."""
    yield edge_patterns(rng)
    every = np.arange(1 << 23, dtype=np.uint32)
    if name in ("rcp", "rsqrt"):
        # The result is a function of the mantissa, and for rsqrt the exponent's parity, scaled
        # by the exponent, so every mantissa at fields 127 and 128 covers the whole polynomial
        fields = (127, 128) if name == "rsqrt" else (127, 253)
        for field in fields:
            for start in range(0, 1 << 23, CHUNK):
                yield pattern(0, field, every[start:start + CHUNK])
        # Flush edge of rcp: |x| just above 2^126
        yield window(253 << 23, 1 << 16)
        yield window(1 << 23, 1 << 12)
        yield window(254 << 23, 1 << 12)
    else:
        # Overflow near 88.72, flush near -87.34, the special bounds at 89 and around zero
        for center in (0x42B17218, 0xC2AEAC50, 0x42B20000, 0x3F800000, 0x33800000):
            yield window(center, 1 << 16)
        # Every 97th pattern of (-89, 89), from a random start
        top = 0x42B20000
        step = 97 if dense else 997
        stride = np.arange(int(rng.integers(step)), top, step, dtype=np.int64).astype(np.uint32)
        for start in range(0, stride.size, CHUNK):
            part = stride[start:start + CHUNK]
            yield part
            yield part | np.uint32(0x80000000)
    for _ in range(8 if dense else 2):
        yield rng.integers(0, 1 << 32, CHUNK, dtype=np.uint64).astype(np.uint32)
        scale = 90.0 if name == "exp" else 2.0 ** 127
        values = rng.uniform(-1.0, 1.0, CHUNK) * np.exp2(rng.uniform(-30, 0, CHUNK)) * scale
        yield fp.bits(values.astype(np.float32)).astype(np.uint32)


# Checks against the specification's accuracy table

def expected_special(name, raw):
    """Bit pattern of the result where the specification gives it exactly, else -1."""
    sign = raw >> np.uint32(31)
    field = (raw >> np.uint32(23)) & np.uint32(0xFF)
    mantissa = raw & np.uint32(0x7FFFFF)
    nan = (field == 255) & (mantissa != 0)
    zero = field == 0
    inf = (field == 255) & (mantissa == 0)
    out = np.full(raw.shape, -1, dtype=np.int64)
    if name == "rcp":
        out = np.where(inf, sign.astype(np.int64) << 31, out)
        out = np.where(zero, (sign.astype(np.int64) << 31) | 0x7F800000, out)
    elif name == "rsqrt":
        out = np.where(inf & (sign == 0), 0, out)
        out = np.where((sign == 1) & ~zero, fp.CANONICAL_NAN, out)
        out = np.where(zero, 0x7F800000, out)
    else:
        x = fp.from_bits(raw)
        with np.errstate(invalid="ignore"):
            out = np.where(x <= -89.0, 0, out)
            out = np.where(x >= 89.0, 0x7F800000, out)
        out = np.where(zero, 0x3F800000, out)
    return np.where(nan, fp.CANONICAL_NAN, out)


def check_chunk(name, raw, result):
    """Returns the ulp errors of the chunk's results with exact normal values."""
    fixed = expected_special(name, raw)
    special = fixed >= 0
    bad = special & (result.astype(np.int64) != fixed)
    assert not bad.any(), (f"{name}: special input {raw[bad][0]:#010x} gave "
                           f"{result[bad][0]:#010x}, expected {fixed[bad][0]:#010x}")

    exact = reference(name, raw)
    value = fp.from_bits(result).astype(np.float64)
    magnitude = np.abs(exact)
    normal = ~special & (magnitude >= MIN_NORMAL) & (magnitude < 2.0 ** 128)
    tiny = ~special & (magnitude < MIN_NORMAL)
    huge = ~special & (magnitude >= 2.0 ** 128)

    # Below the normal range a zero or 2^-126 of the exact value's sign
    result_magnitude = result & np.uint32(0x7FFFFFFF)
    sign_ok = (result >> np.uint32(31)) == np.signbit(exact).astype(np.uint32)
    wrong = tiny & ~(((result_magnitude == 0) | (result_magnitude == 0x00800000)) & sign_ok)
    assert not wrong.any(), f"{name}: {raw[wrong][0]:#010x} gave {result[wrong][0]:#010x}"
    wrong = huge & (result_magnitude != 0x7F800000)
    assert not wrong.any(), f"{name}: {raw[wrong][0]:#010x} gave {result[wrong][0]:#010x}"

    ulp = np.exp2(np.floor(np.log2(magnitude[normal])) - 23)
    error = np.abs(value[normal] - exact[normal]) / ulp
    relative = np.abs(value[normal] - exact[normal]) / magnitude[normal]
    over = relative > RELATIVE_BOUND
    assert not over.any(), f"{name}: {raw[normal][over][0]:#010x} off by {relative[over][0]:.3g}"
    return raw[normal], error, int(normal.sum())


@pytest.mark.parametrize("name", ["exp", "rcp", "rsqrt"])
def test_python_and_c_agree_within_bound(name, cmodel, capsys):
    rng = np.random.default_rng(C_INDEX[name] + 11)
    dense = os.environ.get("FN_TABLE_SWEEP", "dense") == "dense"
    largest, at, count, normal = 0.0, 0, 0, 0
    for raw in sweep_inputs(name, rng, dense):
        python = python_eval(name, raw)
        c = c_eval(cmodel, name, raw)
        differ = python != c
        assert not differ.any(), (f"{name}({raw[differ][0]:#010x}): Python "
                                  f"{python[differ][0]:#010x}, C {c[differ][0]:#010x}")
        inputs, error, chunk_normal = check_chunk(name, raw, python)
        count += raw.size
        normal += chunk_normal
        if error.size and error.max() > largest:
            largest, at = float(error.max()), int(inputs[np.argmax(error)])
    with capsys.disabled():
        print(f"\n{name}: {count} inputs, {normal} with normal results, worst {largest:.4f} ulp "
              f"at {at:#010x} ({float(fp.from_bits(np.uint32(at))):.9g}), bound {ULP_BOUND[name]}")
    assert largest <= ULP_BOUND[name], f"{name}: {largest:.4f} ulp at {at:#010x}"


def test_tables_match_check_values_and_c_model(cmodel):
    tables = {"RCP": fp.RCP_TABLE, "RSQRT": fp.RSQRT_TABLE, "EXP": fp.EXP_TABLE}
    for index, (table, values) in enumerate(tables.items()):
        first, last, total = CHECKS[table]
        assert (int(values[0]), int(values[-1]), int(values.sum())) == (first, last, total)
        c_values = [cmodel.vec_model_table_entry(index, i) for i in range(values.size)]
        assert c_values == [int(v) for v in values], table
    assert int(fp.RSQRT_TABLE[64]) == 721
    assert (fp.INV_LN2, fp.C1, fp.C2, fp.C3) == tuple(CONSTANTS.values())
    assert [cmodel.vec_model_table_entry(3, i) for i in range(4)] == list(CONSTANTS.values())


def test_tables_match_generator(tmp_path):
    """The generator beside the RTL must write the model's tables."""
    output = tmp_path / "tables.sv"
    subprocess.run([sys.executable, TABLE_GENERATOR, str(output)], check=True)
    text = output.read_text()
    for table, values in (("RCP_TABLE", fp.RCP_TABLE), ("RSQRT_TABLE", fp.RSQRT_TABLE),
                          ("EXP_TABLE", fp.EXP_TABLE)):
        body = re.search(table + r"\[\d+\]\s*=\s*'\{(.*?)\};", text, re.S)
        assert body, f"{table} not in the generator's output"
        entries = [int(v, 10) for v in re.findall(r"\d+'d(\d+)", body.group(1))]
        assert entries == [int(v) for v in values], table
    for name, value in CONSTANTS.items():
        found = re.search(r"EXP_" + name + r"\s*=\s*\d+'([hd])([0-9A-Fa-f]+);", text)
        assert found, f"EXP_{name} not in the generator's output"
        assert int(found.group(2), 16 if found.group(1) == "h" else 10) == value, name
    check = subprocess.run([sys.executable, TABLE_GENERATOR, "--check"], check=True,
                           capture_output=True, text=True).stdout
    assert "RCP first 510 last 257 sum 45426" in check


def test_known_values():
    b = lambda v: int(fp.bits(np.float32(v)))
    assert b(fp.rcp(np.float32(2.0 ** 126))) == 0x00800000
    assert b(fp.rcp(np.float32(-(2.0 ** 127)))) == 0x80000000
    assert b(fp.rsqrt(np.float32(4.0))) == b(0.5)
    assert b(fp.rsqrt(np.float32(2.0 ** -126))) == b(2.0 ** 63)
    assert b(fp.exp(np.float32(0.0))) == b(1.0)
    assert b(fp.exp(fp.from_bits(np.uint32(0x80000001)))) == b(1.0)
    assert b(fp.exp(np.float32(88.75))) == 0x7F800000
    assert b(fp.exp(np.float32(-88.0))) == 0
    for e in range(-126, 127, 5):
        assert fp.rcp(np.float32(2.0 ** e)) == np.float32(2.0 ** -e)
