"""Checks of the model's encoding, layouts, rotation, argmax and quantization."""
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


def test_encode_decode_round_trip():
    word = isa.encode("MATMUL", wait=0b0001, signal=0b1000, act_addr=0x1234, act_scale_addr=7,
                      dest_addr=0x7FFF, scale=0x3C00, k=isa.size_imm(512),
                      n=isa.size_ind(isa.SIZE_WINDOW), weight_src=isa.W_FROM_KEYS,
                      weight_fmt=isa.FMT_INT8, group_mode=isa.GROUP_ALL_K,
                      scale_mode=isa.SCALE_IMMEDIATE, out_mode=isa.OUT_ARGMAX)
    assert word >> 122 == 0x20
    ins = isa.decode(word)
    assert ins["wait"] == 1 and ins["signal"] == 8 and ins["reserved"] == 0
    assert ins["act_addr"] == 0x1234 and ins["dest_addr"] == 0x7FFF
    assert ins["n"] == {"indirect": 1, "value": isa.SIZE_WINDOW}
    assert ins["out_mode"] == isa.OUT_ARGMAX and ins["scale"] == 0x3C00


def test_program_bytes_little_endian():
    word = isa.encode("END")
    data = isa.program_bytes([word])
    assert len(data) == 32 and data[15] == 0x01 << 2 and data[0] == 0


def test_weight_stream_round_trip():
    rng = np.random.default_rng(3)
    weights = rng.integers(-8, 8, (200, 300))
    scales = rng.integers(0, 0x7C00, (3, 200)).astype(np.uint16)
    data = fm.weight_stream(weights, scales, 128, isa.FMT_INT4)
    assert len(data) == 2 * (3 * 256 + 300 * 64)
    parsed, parsed_scales = fm.parse_weight_stream(data, 200, 300, 128, isa.FMT_INT4)
    assert (parsed == weights).all() and (parsed_scales == scales).all()


def test_paley_hadamard():
    h = fd.paley_hadamard_28()
    assert (h @ h.T == 28 * np.eye(28)).all()


def _snr_db(reference, value):
    error = np.sum((reference - value) ** 2, axis=1)
    return 10 * np.log10(np.sum(reference ** 2, axis=1) / error)


def test_rotation_70_db_single_pass():
    config = fm.ContextConfig()
    config.rot_upper = (6, 28, 1)
    config.rot_lower = (6, 28, 0)
    config.hmat_upper = fd.hmat_rows(fd.paley_hadamard_28())
    rng = np.random.default_rng(5)
    x = fp.fp16_to_fp32(fp.fp32_to_fp16(rng.standard_normal((8, 1792)).astype(np.float32)))
    assert _snr_db(fm.rotate_float64(x, config), fm.rotate_int(x, config)).min() >= 70


def test_rotation_70_db_uneven_overlap():
    config = fm.ContextConfig()
    rng = np.random.default_rng(6)
    rows = [int(v) for v in rng.integers(0, 1 << 12, 12)]
    config.rot_upper = (5, 3, 3)
    config.rot_lower = (4, 12, 1)
    config.hmat_upper = rows[:3] + [0] * 29
    config.hmat_lower = rows + [0] * 20
    x = fp.fp16_to_fp32(fp.fp32_to_fp16((rng.standard_normal((8, 320)) * 30).astype(np.float32)))
    assert 3 * 96 + 192 - 320 == 160
    assert _snr_db(fm.rotate_float64(x, config), fm.rotate_int(x, config)).min() >= 70


def test_argmax_ties_keep_lower_index():
    machine = fm.Machine()
    logits = np.zeros((10, 8), dtype=np.float32)
    logits[3] = 5.0
    logits[7] = 5.0
    logits[2, 1] = np.float32(np.nan)
    logits[4, 2] = np.float32(-0.0)
    machine.fold_argmax(0, logits)
    assert list(machine.argmax[0]["index"]) == [3] * 8
    second = np.zeros((4, 8), dtype=np.float32)
    second[1] = 5.0
    machine.fold_argmax(0, second)
    assert list(machine.argmax[0]["index"]) == [3] * 8


def test_quantize_zero_token():
    x = np.zeros((64, 8), dtype=np.float32)
    x[:, 1] = np.linspace(-3, 3, 64)
    q, h = fv.quantize(x)
    assert (q[:, 0] == 0).all() and h[0] == 0
    assert q[:, 1].max() == 127 and q[:, 1].min() == -127


def test_reduction_order_matches_definition():
    rng = np.random.default_rng(9)
    v = rng.standard_normal((100, 8)).astype(np.float32)
    assert (fv.reduce_rows(v) == fv.reduce_rows_fast(v)).all()


def test_drain_order():
    weights = np.full((1, 256), 1, dtype=np.int64)
    act = np.full((256, 8), 1, dtype=np.int64)
    wscale = np.array([[0x3C00], [0x4000]], dtype=np.uint16)
    ascale = np.full(8, 0.5, dtype=np.float32)
    out = fm.drain(weights, act, wscale, ascale, 128)
    assert (out == np.float32(128 * 0.5 + 128 * 1.0)).all()


def test_softmax_masked_rows_and_position_partials():
    x = np.random.default_rng(2).standard_normal((20, 8)).astype(np.float32)
    y = fv.softmax(x, np.float32(1.0), 0, 12, 0, 64)
    assert (y[13:, 0] == 0).all() and y[12, 0] > 0
    assert abs(float(np.sum(y[:, 7], dtype=np.float64)) - 1.0) < 1e-5
    # Rows keyed by absolute position give the same bits from any window start
    floored = fv.softmax(x, np.float32(1.0), 0, 12, 4, 64)
    shifted = fv.softmax(x[4:], np.float32(1.0), 4, 12, 4, 64)
    assert (floored[:4] == 0).all()
    assert (fp.bits(shifted) == fp.bits(floored[4:])).all()


def test_unrotated_target_program():
    shape = fd.Shape(vocab=1024)
    rotated = fd.Model(shape, 1)
    plain = fd.Model(shape, 1, rotated=False)
    assert (rotated.matrices[0]["down"]["w"] == plain.matrices[0]["down"]["w"]).all()
    rotated.k_scale = rotated.v_scale = plain.k_scale = plain.v_scale = np.float32(0.05)
    codes = {}
    for model in (rotated, plain):
        layout = fd.Layout(model, 0, 0x1000_0000, 0, 0, 7)
        fd._base_registers(layout, 0)
        codes[model.rotated] = [isa.decode(word) for word in fd.step_program(layout)]
        assert isa.check_balance(fd.step_program(layout)) == [[0] * 4 for _ in range(4)]
    assert sum(ins["name"] == "ROTATE" for ins in codes[True]) == shape.layers
    assert not any(ins["name"] == "ROTATE" for ins in codes[False])
    quantized = [ins["dest"] for ins in codes[False] if ins["name"] == "VECTOR" and
                 ins["func"] == isa.VEC_FUNCS["QUANTIZE"] and ins["src_a"] == layout.tb["h"]]
    assert quantized == [layout.tb["hq"]] * shape.layers


def _vector_step(machine, ctx, words):
    return machine.run_step(ctx, words + [isa.encode("END")], fm.Step([0] * 8, 0, 0))


def test_vector_rows_held_to_the_tb_window():
    """A VECTOR operand that starts inside the window and runs past its limit faults with cause
    4 at its index; the same rows ending at the limit, and unused operands, do not."""
    machine = fm.Machine()
    config = machine.config[1]
    config.tb_win_base, config.tb_win_limit = 16384, 16384 + 4096
    limit = config.tb_win_limit
    f = isa.VEC_FUNCS
    vec = lambda func, **ops: isa.encode("VECTOR", func=f[func], **ops)
    k = 100
    cases = [  # function, operands, words of the operand that is moved to the limit, operand
        ("COPY", dict(elem=isa.ELEM_INT8), 25, "dest"),
        ("COPY", dict(elem=isa.ELEM_FP16), 50, "src_a"),
        ("QUANTIZE", {}, 26, "dest"),
        ("REQUANT", {}, 25, "dest"),
        ("TOFP16", {}, 50, "dest"),
        ("TOFP32", {}, 50, "src_a"),
        ("RMSNORM", {}, 13, "src_b"),
        ("ADD", {}, 100, "src_b"),
        ("SCALE", {}, 100, "dest"),
        ("TRANSPOSE", dict(elem=isa.ELEM_FP16, imm=0), 8 * 7, "src_a"),
        ("TRANSPOSE", dict(elem=isa.ELEM_INT8, imm=1), 8 * 4, "dest"),
        ("ROPE", dict(imm=64), 64, "src_b"),
    ]
    for func, ops, words, operand in cases:
        base = {"src_a": 16384, "src_b": 16384 + 1024, "dest": 16384 + 2048}
        base.update(ops)
        base[operand] = limit - words
        legal = vec(func, length=isa.size_imm(k), **base)
        base[operand] = limit - words + 1
        past = vec(func, length=isa.size_imm(k), **base)
        _vector_step(machine, 1, [legal])
        with pytest.raises(fm.ModelFault) as fault:
            _vector_step(machine, 1, [isa.encode("NOP"), past])
        assert (fault.value.cause, fault.value.index) == (4, 1), (func, operand)

    # ROPE shorter than a head reads only the frequencies of its channels
    rope = vec("ROPE", src_a=16384, src_b=limit - (32 + 20), dest=16384, length=isa.size_imm(40),
               imm=64)
    _vector_step(machine, 1, [rope])
    # An operand the function does not use is not checked
    _vector_step(machine, 1, [vec("SCALE", src_a=16384, src_b=0, dest=16384 + 200,
                                  length=isa.size_imm(k))])


def test_counter_matrix_at_end():
    machine = fm.Machine()
    ld, cmp_ = 1 << isa.QUEUE_LD, 1 << isa.QUEUE_CMP
    load = isa.encode("LOAD2D", signal=cmp_, rows=0)
    copy = isa.encode("VECTOR", wait=ld, func=isa.VEC_FUNCS["COPY"], length=isa.size_imm(1),
                      elem=isa.ELEM_FP32, dest=8)
    _vector_step(machine, 0, [load, copy])
    assert machine.counters[0] == [[0] * 4 for _ in range(4)]
    with pytest.raises(fm.ModelFault) as fault:
        _vector_step(machine, 0, [load])
    assert (fault.value.cause, fault.value.index) == (8, 1)
    assert machine.counters[0][isa.QUEUE_LD][isa.QUEUE_CMP] == 1
