"""Vector unit functions, bit for bit by the vector numerics."""
import numpy as np

import fn_fp as fp
import fn_isa as isa

ELEM_BYTES = {isa.ELEM_INT8: 1, isa.ELEM_FP16: 2, isa.ELEM_FP32: 4}
ELEM_DTYPE = {isa.ELEM_INT8: np.int8, isa.ELEM_FP16: np.uint16, isa.ELEM_FP32: np.float32}
ROWS_PER_WORD = {isa.ELEM_INT8: 4, isa.ELEM_FP16: 2, isa.ELEM_FP32: 1}


def imm_f32(imm):
    return fp.from_bits(np.uint32(imm))


def reduce_rows(values, positions=None):
    """Sum of [R, 8] rows into 16 partials per lane, then the fixed tree."""
    count = values.shape[0]
    keys = np.arange(count) if positions is None else np.asarray(positions)
    partials = np.zeros((16, values.shape[1]), dtype=np.float32)
    # Every partial takes its rows in row order, one row of each partial per pass
    slots = np.asarray(keys, dtype=np.int64) % 16
    order = [np.flatnonzero(slots == j) for j in range(16)]
    for turn in range(max(len(rows) for rows in order) if count else 0):
        chosen = [j for j in range(16) if turn < len(order[j])]
        rows = [order[j][turn] for j in chosen]
        partials[chosen] = fp.add(partials[chosen], values[rows])
    return fp.combine_partials(partials)


def max_rows(values, start):
    """Running max of the vector unit from start over the rows of [R, 8], per lane."""
    out = np.asarray(start, dtype=np.float32).copy()
    if values.shape[0] == 0:
        return fp.daz(out)
    keys = fp.order_key(values)
    best = values[np.argmax(keys, axis=0), np.arange(values.shape[1])]
    return fp.vmax(out, best)


def reduce_rows_fast(values):
    """Same as reduce_rows with row index partials, sixteen rows at a time."""
    count = values.shape[0]
    partials = np.zeros((16, values.shape[1]), dtype=np.float32)
    full = count - count % 16
    for start in range(0, full, 16):
        partials = fp.add(partials, values[start:start + 16])
    for row in range(full, count):
        partials[row % 16] = fp.add(partials[row % 16], values[row])
    return fp.combine_partials(partials)


def rmsnorm(x, gamma, epsilon):
    squares = fp.mul(x, x)
    total = reduce_rows_fast(squares)
    kinv = fp.rcp(np.float32(x.shape[0]))
    ms = fp.mul(total, kinv)
    ms = fp.add(ms, epsilon)
    r = fp.rsqrt(ms)
    y = fp.mul(x, r[None, :])
    return fp.mul(y, gamma[:, None])


def rope(x, block, head_dim):
    count = x.shape[0]
    half = head_dim // 2
    pairs = np.arange(count // 2)
    f = (2 * pairs % head_dim) // 2
    cos = np.asarray(block)[f]
    sin = np.asarray(block)[half + f]
    if cos.ndim == 1:
        cos = cos[:, None]
        sin = sin[:, None]
    x0 = x[0::2][:len(pairs)]
    x1 = x[1::2][:len(pairs)]
    y = np.zeros_like(x)
    y[0::2][:len(pairs)] = fp.add(fp.mul(x0, cos), fp.neg(fp.mul(x1, sin)))
    y[1::2][:len(pairs)] = fp.add(fp.mul(x0, sin), fp.mul(x1, cos))
    return y


def swiglu(g, u):
    e = fp.exp(fp.neg(g))
    d = fp.add(fp.ONE, e)
    s = fp.rcp(d)
    y = fp.mul(g, s)
    return fp.mul(y, u)


def softmax(x, scale, start, position, floor, capacity):
    rows = x.shape[0]
    span = capacity - 16
    q = start + np.arange(rows)
    z = fp.mul(x, scale)
    y = np.zeros_like(z)
    for lane in range(8):
        p = position + lane
        kept = (q >= max(floor, p - span + 1)) & (q <= p)
        m = max_rows(z[kept, lane][:, None], [-np.inf])[0]
        d = fp.add(z[:, lane], fp.neg(m))
        e = np.where(kept, fp.exp(d), np.float32(0.0)).astype(np.float32)
        total = reduce_rows(e[:, None], q)[0]
        rinv = fp.rcp(total)
        y[:, lane] = fp.mul(e, rinv)
    return y


def quantize(x):
    """Per-token absmax quantization; returns INT8 rows and the FP16 scale bits."""
    amax = max_rows(fp.fabs(x), np.zeros(x.shape[1], dtype=np.float32))
    sc = fp.mul(amax, fp.INV_127)
    h = fp.fp32_to_fp16(sc)
    inv = fp.rcp(fp.fp16_to_fp32(h))
    w = fp.mul(x, inv[None, :])
    return fp.fp32_to_int8(w), h


def quantize_to(machine, dest, x):
    q, h = quantize(x)
    machine.write_rows(dest, q, isa.ELEM_INT8)
    word = np.zeros(16, dtype=np.uint16)
    word[:8] = h
    machine.words(dest + -(-x.shape[0] // 4), 1)[:] = word.view(np.uint8)


def transpose_rows(machine, ins, count):
    elem = ins["elem"]
    size = ELEM_BYTES[elem]
    row_words = -(-count * size // 32)
    if ins["imm"] & 1 == 0:
        data = machine.words(ins["src_a"], 8 * row_words).reshape(8, row_words * 32)
        tokens = data[:, :count * size].copy().view(ELEM_DTYPE[elem]).reshape(8, count)
        machine.write_rows(ins["dest"], tokens.T, elem)
    else:
        rows = machine.read_rows(ins["src_a"], count, elem)
        out = np.zeros((8, row_words * 32), dtype=np.uint8)
        out[:, :count * size] = np.ascontiguousarray(rows.T).view(np.uint8).reshape(8, -1)
        machine.words(ins["dest"], 8 * row_words)[:] = out.reshape(-1)


def execute(machine, ctx, ins, step):
    func = ins["func"]
    count = machine.size(ctx, ins["length"], step)
    f32 = isa.ELEM_FP32
    read = machine.read_rows
    write = machine.write_rows
    names = {value: key for key, value in isa.VEC_FUNCS.items()}
    name = names.get(func)
    if name == "RMSNORM":
        gamma = machine.words(ins["src_b"], -(-count // 8)).view(np.float32)[:count]
        write(ins["dest"], rmsnorm(read(ins["src_a"], count, f32), gamma, imm_f32(ins["imm"])),
              f32)
    elif name == "ROPE":
        head_dim = ins["imm"]
        block = read(ins["src_b"], head_dim, f32)
        write(ins["dest"], rope(read(ins["src_a"], count, f32), block, head_dim), f32)
    elif name == "SWIGLU":
        write(ins["dest"], swiglu(read(ins["src_a"], count, f32), read(ins["src_b"], count, f32)),
              f32)
    elif name == "SOFTMAX":
        start, _ = machine.window(ctx, step)
        y = softmax(read(ins["src_a"], count, f32), imm_f32(ins["imm"]), start, step.position,
                    step.floor, machine.config[ctx].capacity)
        write(ins["dest"], y, f32)
    elif name == "ADD":
        write(ins["dest"], fp.add(read(ins["src_a"], count, f32), read(ins["src_b"], count, f32)),
              f32)
    elif name == "SCALE":
        write(ins["dest"], fp.mul(read(ins["src_a"], count, f32), imm_f32(ins["imm"])), f32)
    elif name == "QUANTIZE":
        quantize_to(machine, ins["dest"], read(ins["src_a"], count, f32))
    elif name == "REQUANT":
        q = fp.fp32_to_int8(fp.mul(read(ins["src_a"], count, f32), imm_f32(ins["imm"])))
        write(ins["dest"], q, isa.ELEM_INT8)
    elif name == "TOFP16":
        write(ins["dest"], fp.fp32_to_fp16(read(ins["src_a"], count, f32)), isa.ELEM_FP16)
    elif name == "TOFP32":
        write(ins["dest"], fp.fp16_to_fp32(read(ins["src_a"], count, isa.ELEM_FP16)), f32)
    elif name == "TRANSPOSE":
        transpose_rows(machine, ins, count)
    elif name == "COPY":
        words = -(-count // ROWS_PER_WORD[ins["elem"]])
        machine.words(ins["dest"], words)[:] = machine.words(ins["src_a"], words).copy()
    else:
        from fn_machine import ModelFault
        raise ModelFault(3, -1, f"vector function {func}")
