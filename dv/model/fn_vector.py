"""Vector unit functions, bit for bit by the vector numerics."""
import numpy as np

import fn_fp as fp
import fn_isa as isa

ELEM_BYTES = {isa.ELEM_INT8: 1, isa.ELEM_FP16: 2, isa.ELEM_FP32: 4}
ELEM_DTYPE = {isa.ELEM_INT8: np.int8, isa.ELEM_FP16: np.uint16, isa.ELEM_FP32: np.float32}
ROWS_PER_WORD = {isa.ELEM_INT8: 4, isa.ELEM_FP16: 2, isa.ELEM_FP32: 1}
CHAIN_VISIBLE = np.tril(np.ones((8, 8), dtype=bool))


def is_chain(region, position):
    return region.base == position and region.lane_offset == list(range(8)) and \
        region.slot_offset == list(range(8)) and bool((region.visible == CHAIN_VISIBLE).all())


def imm_f32(imm):
    return fp.from_bits(np.uint32(imm))


def reduce_rows(values, positions=None):
    """Sum of [R, 8] rows into 16 partials per lane, then the fixed tree."""
    count = values.shape[0]
    keys = np.arange(count) if positions is None else np.asarray(positions)
    partials = np.zeros((16, values.shape[1]), dtype=np.float32)
    for row in range(count):
        j = int(keys[row]) % 16
        partials[j] = fp.add(partials[j], values[row])
    return fp.combine_partials(partials)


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
    y = np.zeros_like(x)
    for pair in range(count // 2):
        f = (2 * pair % head_dim) // 2
        cos = block[f]
        sin = block[half + f]
        x0 = x[2 * pair]
        x1 = x[2 * pair + 1]
        y[2 * pair] = fp.add(fp.mul(x0, cos), fp.neg(fp.mul(x1, sin)))
        y[2 * pair + 1] = fp.add(fp.mul(x0, sin), fp.mul(x1, cos))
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
        m = np.float32(-np.inf)
        for value in z[kept, lane]:
            m = fp.vmax(m, value)
        d = fp.add(z[:, lane], fp.neg(m))
        e = np.where(kept, fp.exp(d), np.float32(0.0)).astype(np.float32)
        total = reduce_rows(e[:, None], q)[0]
        rinv = fp.rcp(total)
        y[:, lane] = fp.mul(e, rinv)
    return y


def region_rows(start, end, region, floor, capacity):
    """Position of each window row (slots start to end - 1) and which of them each of the eight
    lanes keeps, [rows] and [rows, 8]."""
    span = capacity - 16
    slots = np.arange(start, end)
    positions = slots.copy()
    kept = np.zeros((len(slots), 8), dtype=bool)
    lanes = np.array(region.lane_positions())
    below = slots < region.base
    kept[below] = slots[below, None] >= np.maximum(floor, lanes - span + 1)[None, :]
    for row in np.flatnonzero(~below):
        j = int(slots[row] - region.base)
        positions[row] = region.base + region.slot_offset[j]
        kept[row] = region.visible[:, j]
    return positions, kept


def softmax_region(x, scale, positions, kept):
    """SOFTMAX of window rows [R, 8] at the given positions, where lane t keeps the rows with
    kept[r, t] set. A lane keeps at most one row of a position, and its partials take the kept
    rows in increasing position, so rows of one position may come in any slot order."""
    z = fp.mul(x, scale)
    y = np.zeros_like(z)
    positions = np.asarray(positions)
    for lane in range(8):
        rows = np.flatnonzero(kept[:, lane])
        rows = rows[np.argsort(positions[rows], kind="stable")]
        if len(set(positions[rows].tolist())) != len(rows):
            raise ValueError(f"lane {lane} keeps two rows of one position")
        # The order-free max, taken as the largest key
        values = np.concatenate([[np.float32(-np.inf)], fp.daz(z[rows, lane])]).astype(np.float32)
        m = values[int(np.argmax(fp.order_key(values)))]
        d = fp.add(z[:, lane], fp.neg(m))
        e = np.where(kept[:, lane], fp.exp(d), np.float32(0.0)).astype(np.float32)
        total = reduce_rows(e[rows, None], positions[rows])[0]
        rinv = fp.rcp(total)
        y[:, lane] = fp.mul(e, rinv)
    return y


def quantize(x):
    """Per-token absmax quantization; returns INT8 rows and the FP16 scale bits."""
    # Keys of non-negative values order as their bits, so the order-free max is the largest pattern
    amax = fp.from_bits(fp.bits(fp.daz(fp.fabs(x))).max(axis=0, initial=0)).astype(np.float32)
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
        start, end = machine.window(ctx, step)
        capacity = machine.config[ctx].capacity
        if is_chain(step.region, step.position):
            y = softmax(read(ins["src_a"], count, f32), imm_f32(ins["imm"]), start, step.position,
                        step.floor, capacity)
        else:
            positions, kept = region_rows(start, end, step.region, step.floor, capacity)
            y = softmax_region(read(ins["src_a"], count, f32), imm_f32(ins["imm"]),
                               positions[:count], kept[:count])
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
