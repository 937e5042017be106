"""Tiny test decoders, their memory images and step programs, and a float64 reference."""
import math

import numpy as np

import fn_fp as fp
import fn_isa as isa
import fn_machine as fm
import fn_sampling as fs
import fn_vector as fv

LOG2_TILE = 7

# Entries per codebook of the coarse draft
COARSE_ENTRIES = 128


def paley_hadamard_28():
    """Order-28 Hadamard matrix by Paley's second construction with q = 13."""
    q = 13
    squares = {(i * i) % q for i in range(1, q)}
    chi = lambda a: 0 if a % q == 0 else (1 if a % q in squares else -1)
    jacobsthal = np.array([[chi(j - i) for j in range(q)] for i in range(q)])
    core = np.zeros((q + 1, q + 1), dtype=np.int64)
    core[0, 1:] = 1
    core[1:, 0] = 1
    core[1:, 1:] = jacobsthal
    h = np.kron(core, np.array([[1, 1], [1, -1]])) + np.kron(np.eye(q + 1, dtype=np.int64),
                                                             np.array([[1, -1], [-1, -1]]))
    assert (h @ h.T == 28 * np.eye(28)).all()
    return h


def hmat_rows(matrix):
    return [sum(1 << j for j in range(matrix.shape[1]) if matrix[r, j] < 0)
            for r in range(matrix.shape[0])]


class Shape:
    def __init__(self, hidden=512, layers=4, ffn=1792, heads=8, head_dim=64, vocab=4096,
                 rot_k=6, rot_m=28, ffn_slice=None):
        self.hidden = hidden
        self.layers = layers
        self.ffn = ffn
        self.heads = heads
        self.head_dim = head_dim
        self.vocab = vocab
        self.rot_k = rot_k
        self.rot_m = rot_m
        self.ffn_slice = ffn_slice or ffn
        assert (rot_m << rot_k) == ffn
        assert ffn % self.ffn_slice == 0 and (self.ffn_slice == ffn or self.ffn_slice % 128 == 0)

    @property
    def slices(self):
        return self.ffn // self.ffn_slice


class Model:
    """Random INT4 decoder whose weight blocks come from 256-entry codebooks."""

    def __init__(self, shape, seed, span_log2=7, rope_base=10000.0, epsilon=1e-5, rotated=True):
        self.shape = shape
        self.rotated = rotated
        self.span_log2 = span_log2
        self.epsilon = np.float32(epsilon)
        rng = np.random.default_rng(seed)
        s = shape
        self.embedding = rng.standard_normal((s.vocab, s.hidden)).astype(np.float32)
        self.gammas = (1.0 + 0.1 * rng.standard_normal((s.layers + 1, s.hidden))).astype(
            np.float32)
        hm = paley_hadamard_28() if s.rot_m == 28 else fm.hmat(
            [rng.integers(0, 1 << s.rot_m) for _ in range(s.rot_m)], s.rot_m)
        self.hmat = hm
        # Only a rotated model builds the n x n matrix, which at the 8B width would take 1.6 GB
        self.rotation = None
        if rotated:
            self.rotation = np.kron(hm, fm.hadamard(1 << s.rot_k)).astype(np.float64) / math.sqrt(
                s.ffn)
        self.matrices = []
        for _ in range(s.layers):
            layer = {}
            for name, n, k in (("qkv", 3 * s.hidden, s.hidden), ("wo", s.hidden, s.hidden),
                               ("gu", 2 * s.ffn, s.hidden), ("down", s.hidden, s.ffn)):
                layer[name] = self._matrix(rng, n, k)
            self.matrices.append(layer)
        self.lm = self._matrix(rng, s.vocab, s.hidden)
        half = s.head_dim // 2
        positions = np.arange(1 << 16)[:, None]
        frequencies = rope_base ** (-2.0 * np.arange(half) / s.head_dim)
        angles = positions * frequencies[None, :]
        self.rope = np.concatenate([np.cos(angles), np.sin(angles)], axis=1).astype(np.float32)
        self.k_scale = np.float32(0.0)
        self.v_scale = np.float32(0.0)

    def _matrix(self, rng, n, k):
        """Codebook-built INT4 matrix with one FP16 scale, as weights, codebooks and indices."""
        span = 1 << self.span_log2
        tiles = -(-n // 128)
        blocks = -(-k // span)
        books = np.clip(np.rint(rng.standard_normal((tiles, blocks, 256, 4)) * 2.5), -7, 7)
        books = books.astype(np.int8)
        indices = rng.integers(0, 256, (tiles, k, 32)).astype(np.uint8)
        weights = np.zeros((tiles * 128, k), dtype=np.int8)
        for t in range(tiles):
            for kk in range(k):
                chosen = books[t, kk // span, indices[t, kk]]
                weights[t * 128:(t + 1) * 128, kk] = chosen.reshape(-1)
        scale = fp.fp32_to_fp16(np.float32(1.0 / (2.5 * math.sqrt(k))))
        return {"w": weights[:n], "books": books, "indices": indices, "scale": int(scale),
                "n": n, "k": k}

    def dequant(self, matrix):
        return matrix["w"].astype(np.float64) * float(fp.fp16_to_fp32(np.uint16(matrix["scale"])))


def gu_slice(matrix, ffn, width, index):
    """Gate and up rows of FFN channels index x width onwards, as one matrix of 2 x width rows."""
    gate = np.arange(index * width, (index + 1) * width)
    rows = np.concatenate([gate, ffn + gate])
    sliced = dict(matrix, w=matrix["w"][rows], n=2 * width)
    tiles = rows[::128] // 128
    for name in ("books", "indices"):
        if name in matrix:
            sliced[name] = matrix[name][tiles]
    return sliced


def perturbed_copy(model, fraction, seed):
    """Draft weights: the target's codebooks with a fraction of entries redrawn."""
    rng = np.random.default_rng(seed)
    copy = {"layers": [], "lm": None}

    def redo(matrix):
        books = matrix["books"].copy()
        mask = rng.random(books.shape[:3]) < fraction
        books[mask] = np.clip(np.rint(rng.standard_normal((mask.sum(), 4)) * 2.5), -7, 7)
        return dict(matrix, books=books)
    for layer in model.matrices:
        copy["layers"].append({name: redo(m) for name, m in layer.items()})
    copy["lm"] = redo(model.lm)
    return copy


def coarse_copy(model, entries, seed):
    """Draft weights: the target's codebooks with each entry replaced by the nearest of a few
    of the book's own entries, drawn by the seed, so every book holds only that many values."""
    rng = np.random.default_rng(seed)
    copy = {"layers": [], "lm": None}

    def coarsen(matrix):
        books = matrix["books"].copy()
        for index in np.ndindex(books.shape[:2]):
            book = books[index].astype(np.int64)
            kept = book[rng.choice(book.shape[0], entries, replace=False)]
            distance = ((book[:, None, :] - kept[None, :, :]) ** 2).sum(axis=2)
            books[index] = kept[np.argmin(distance, axis=1)]
        return dict(matrix, books=books)
    for layer in model.matrices:
        copy["layers"].append({name: coarsen(m) for name, m in layer.items()})
    copy["lm"] = coarsen(model.lm)
    return copy


# Float64 reference

def reference_step(model, cache, tokens, position, capacity, floor=0):
    """Plain float64 decoder over the step's tokens; returns one argmax per token."""
    s = model.shape
    span = capacity - 16
    out = []
    for lane, token in enumerate(tokens):
        p = position + lane
        x = model.embedding[token].astype(np.float64)
        for layer_index, layer in enumerate(model.matrices):
            xn = x / np.sqrt(np.mean(x * x) + float(model.epsilon)) * model.gammas[layer_index]
            qkv = model.dequant(layer["qkv"]) @ xn
            q, k, v = np.split(qkv, 3)
            q = _rope64(q, model.rope[p], s.head_dim)
            k = _rope64(k, model.rope[p], s.head_dim)
            cache.setdefault(layer_index, {})[p] = (k, v)
            start = max(floor, p - span + 1)
            keys = np.stack([cache[layer_index][j][0] for j in range(start, p + 1)])
            values = np.stack([cache[layer_index][j][1] for j in range(start, p + 1)])
            attn = np.zeros(s.hidden)
            for h in range(s.heads):
                sl = slice(h * s.head_dim, (h + 1) * s.head_dim)
                scores = keys[:, sl] @ q[sl] / math.sqrt(s.head_dim)
                weights = np.exp(scores - scores.max())
                weights /= weights.sum()
                attn[sl] = weights @ values[:, sl]
            x = x + model.dequant(layer["wo"]) @ attn
            xn = x / np.sqrt(np.mean(x * x) + float(model.epsilon)) * model.gammas[layer_index]
            gu = model.dequant(layer["gu"]) @ xn
            g, u = np.split(gu, 2)
            hidden = g / (1.0 + np.exp(-g)) * u
            down = model.dequant(layer["down"])
            if model.rotated:
                down = down @ model.rotation
            x = x + down @ hidden
        xn = x / np.sqrt(np.mean(x * x) + float(model.epsilon)) * model.gammas[s.layers]
        out.append(int(np.argmax(model.dequant(model.lm) @ xn)))
    return out


def _rope64(x, row, head_dim):
    half = head_dim // 2
    y = x.copy()
    for base in range(0, len(x), head_dim):
        x0 = x[base:base + head_dim:2]
        x1 = x[base + 1:base + head_dim:2]
        cos = row[:half].astype(np.float64)
        sin = row[half:].astype(np.float64)
        y[base:base + head_dim:2] = x0 * cos - x1 * sin
        y[base + 1:base + head_dim:2] = x0 * sin + x1 * cos
    return y


def calibrate(model, tokens, capacity):
    """Static KV scales from the largest key and value seen over a float64 run."""
    s = model.shape
    largest_k = largest_v = 0.0
    cache = {}
    for p, token in enumerate(tokens):
        reference_step(model, cache, [token], p, capacity)
        for layer in cache.values():
            k, v = layer[p]
            largest_k = max(largest_k, np.abs(k).max())
            largest_v = max(largest_v, np.abs(v).max())
    model.k_scale = np.float32(1.25 * largest_k / 127)
    model.v_scale = np.float32(1.25 * largest_v / 127)
    del s


# Images and programs

class Layout:
    """LPDDR and NMS addresses of one context's model, and its TB map."""

    def __init__(self, model, ctx, lpddr_base, nms_base, tb_base, capacity_log2, draft=None,
                 tb_words=16384):
        s = model.shape
        self.ctx = ctx
        self.model = model
        self.draft = draft
        self.capacity = 1 << capacity_log2
        self.capacity_log2 = capacity_log2
        # BASE4 to BASE7, which the step program leaves alone
        self.upper_bases = [0, 0, 0, 0]
        address = lpddr_base
        self.program = address
        address += 1024 * 16
        self.embedding = address
        address += s.vocab * s.hidden * 4
        self.rope = address
        address += (1 << 16) * s.head_dim * 4
        self.gammas = address
        address += (s.layers + 1) * s.hidden * 4
        self.const = address
        address += 32
        self.streams = {}
        if draft is None:
            for index in range(s.layers):
                for key in self.matrix_keys(index):
                    self.streams[key] = address
                    address += self._stream_words(self.matrix(key)) * 32
            self.streams["lm"] = address
            address += self._stream_words(model.lm) * 32
        address = (address + 4095) & ~4095
        self.kv_base = address
        self.ring_bytes = s.head_dim * self.capacity
        address += 2 * s.layers * s.heads * self.ring_bytes
        self.end = address
        self.nms = {}
        if draft is not None:
            position = nms_base
            for index in range(s.layers):
                for key in self.matrix_keys(index):
                    self.nms[key] = position
                    position += self._nms_bytes(self.matrix(key, draft))
            self.nms["lm"] = position
            position += self._nms_bytes(draft["lm"])
        self._tb(tb_base, tb_words)

    def gu_keys(self, layer):
        s = self.model.shape
        if s.slices == 1:
            return [(layer, "gu")]
        return [(layer, "gu", index) for index in range(s.slices)]

    def matrix_keys(self, layer):
        return [(layer, "qkv"), (layer, "wo")] + self.gu_keys(layer) + [(layer, "down")]

    def matrix(self, key, weights=None):
        """The target's matrix of a stream key, or the draft's from weights."""
        if key == "lm":
            return weights["lm"] if weights else self.model.lm
        layers = weights["layers"] if weights else self.model.matrices
        matrix = layers[key[0]][key[1]]
        if len(key) == 3:
            s = self.model.shape
            matrix = gu_slice(matrix, s.ffn, s.ffn_slice, key[2])
        return matrix

    @staticmethod
    def _stream_words(matrix):
        tiles = -(-matrix["n"] // 128)
        groups = -(-matrix["k"] // 128)
        return tiles * (groups * 8 + matrix["k"] * 2)

    @staticmethod
    def _nms_bytes(matrix):
        tiles, blocks = matrix["books"].shape[:2]
        return (tiles * matrix["k"] * 32 + tiles * blocks * 512 + 63) & ~63

    def ring(self, layer, head, kind):
        return ((layer * self.model.shape.heads + head) * 2 + kind) * self.ring_bytes

    def _tb(self, base, limit_words):
        s = self.model.shape
        window = self.capacity - 9
        sizes = [("emb_tok", 8 * s.hidden // 8), ("rope_tok", 8 * s.head_dim // 8),
                 ("rope", s.head_dim), ("gamma", (s.layers + 1) * s.hidden // 8),
                 ("const", 1), ("x", s.hidden), ("xn", s.hidden), ("xq", s.hidden // 4 + 1),
                 ("qkv", 3 * s.hidden), ("k8", s.hidden // 4), ("v8", s.hidden // 4),
                 ("vtok", s.heads * 8 * s.head_dim // 32), ("qh8", s.head_dim // 4 + 1),
                 ("scores", window), ("p8", -(-window // 4)), ("attn", s.hidden),
                 ("aq", s.hidden // 4 + 1), ("o", s.hidden), ("gu", 2 * s.ffn_slice),
                 ("h", s.ffn), ("h16", s.ffn // 2), ("hq", s.ffn // 4 + 1), ("work", s.ffn),
                 ("d", s.hidden)]
        # A sliced FFN without rotation has no use for the rotation buffers, and at the 8B width
        # they alone would take two thirds of the TB
        if s.slices > 1 and not self.model.rotated:
            sizes = [entry for entry in sizes if entry[0] not in ("h16", "work")]
        self.tb = {}
        address = base
        for name, words in sizes:
            self.tb[name] = address
            address += words
        self.tb_base = base
        self.tb_limit = address
        assert address - base <= limit_words, "TB map over the context's window"


def write_model(machine, layout, rope_rows=None):
    model = layout.model
    s = model.shape
    machine.lpddr.write_block(layout.embedding, model.embedding.tobytes())
    machine.lpddr.write_block(layout.rope, model.rope[:rope_rows].tobytes())
    machine.lpddr.write_block(layout.gammas, model.gammas.astype(np.float32).tobytes())
    const = np.zeros(16, dtype=np.uint16)
    const[:8] = fp.fp32_to_fp16(np.float32(1.0 / 127))
    machine.lpddr.write_block(layout.const, const.tobytes())
    if layout.draft is None:
        for key, address in layout.streams.items():
            matrix = layout.matrix(key)
            groups = -(-matrix["k"] // 128)
            scales = np.full((groups, matrix["n"]), matrix["scale"], dtype=np.uint16)
            machine.lpddr.write_block(address, fm.weight_stream(matrix["w"], scales, 128,
                                                                isa.FMT_INT4))
    else:
        for key, address in layout.nms.items():
            matrix = layout.matrix(key, layout.draft)
            write_draft_matrix(machine.nms, address, matrix, model.span_log2)
    del s


def write_draft_matrix(nms, base, matrix, span_log2):
    tiles, blocks = matrix["books"].shape[:2]
    nms.write_block(base, matrix["indices"].tobytes())
    codebooks = base + tiles * matrix["k"] * 32
    for t in range(tiles):
        for kb in range(blocks):
            nibbles = (matrix["books"][t, kb].astype(np.int64) & 0xF)
            entries = (nibbles[:, 0] | nibbles[:, 1] << 4 | nibbles[:, 2] << 8 |
                       nibbles[:, 3] << 12).astype("<u2")
            nms.write_block(codebooks + 512 * (t * blocks + kb), entries.tobytes())


def f32_bits(value):
    return int(fp.bits(np.float32(value)))


def step_program(layout):
    """One decoder step in the 128-bit encoding, with balanced counters."""
    model = layout.model
    s = model.shape
    tb = layout.tb
    ld, cmp_, st = 1 << isa.QUEUE_LD, 1 << isa.QUEUE_CMP, 1 << isa.QUEUE_ST
    draft = layout.draft is not None
    code = []
    e = code.append
    vec = lambda func, **ops: e(isa.encode("VECTOR", func=isa.VEC_FUNCS[func], **ops))
    base_stream = 2

    def matmul_weights(key, act, act_scale, dest, k, n, out_mode=isa.OUT_TB):
        matrix = layout.matrix(key)
        if draft:
            e(isa.encode("DLOAD", base=base_stream,
                         index_offset=layout.nms[key] - layout.nms_base_register,
                         codebook_offset=matrix["books"].shape[0] * k * 32, k=isa.size_imm(k),
                         n=isa.size_imm(n), block_lanes=32, block_span_log2=model.span_log2))
            e(isa.encode("MATMUL", act_addr=act, act_scale_addr=act_scale, dest_addr=dest,
                         scale=matrix["scale"], k=isa.size_imm(k), n=isa.size_imm(n),
                         weight_src=isa.W_FROM_DRAFT, weight_fmt=isa.FMT_INT4,
                         group_mode=isa.GROUP_128, scale_mode=isa.SCALE_IMMEDIATE,
                         out_mode=out_mode))
        else:
            e(isa.encode("WLOAD", base=base_stream,
                         offset=layout.streams[key] - layout.lpddr_base_register,
                         words=Layout._stream_words(matrix)))
            e(isa.encode("MATMUL", act_addr=act, act_scale_addr=act_scale, dest_addr=dest,
                         k=isa.size_imm(k), n=isa.size_imm(n), weight_src=isa.W_FROM_WB,
                         weight_fmt=isa.FMT_INT4, group_mode=isa.GROUP_128,
                         scale_mode=isa.SCALE_STREAM, out_mode=out_mode))

    base_tables = 3
    rel = lambda address: address - layout.lpddr_base_register
    e(isa.encode("LOAD2D", base=base_tables, offset=rel(layout.gammas), tb_addr=tb["gamma"],
                 row_words=(s.layers + 1) * s.hidden // 8, rows=1))
    e(isa.encode("LOAD2D", base=base_tables, offset=rel(layout.const), tb_addr=tb["const"],
                 row_words=1, rows=1))
    e(isa.encode("GATHER", base=base_tables, offset=rel(layout.rope), tb_addr=tb["rope_tok"],
                 row_words=s.head_dim // 8, tb_stride=s.head_dim // 8,
                 index=isa.GATHER_BY_POSITION, pitch_log2=int(math.log2(s.head_dim * 4))))
    e(isa.encode("GATHER", signal=cmp_, base=base_tables, offset=rel(layout.embedding),
                 tb_addr=tb["emb_tok"], row_words=s.hidden // 8, tb_stride=s.hidden // 8,
                 index=isa.GATHER_BY_TOKEN, pitch_log2=int(math.log2(s.hidden * 4))))
    e(isa.encode("VECTOR", wait=ld, func=isa.VEC_FUNCS["TRANSPOSE"], src_a=tb["emb_tok"],
                 dest=tb["x"], length=isa.size_imm(s.hidden), imm=0, elem=isa.ELEM_FP32))
    vec("TRANSPOSE", src_a=tb["rope_tok"], dest=tb["rope"], length=isa.size_imm(s.head_dim),
        imm=0, elem=isa.ELEM_FP32)
    eps = f32_bits(model.epsilon)
    kq = f32_bits(np.float32(1.0) / model.k_scale)
    vq = f32_bits(np.float32(1.0) / model.v_scale)
    k_scale16 = int(fp.fp32_to_fp16(model.k_scale))
    v_scale16 = int(fp.fp32_to_fp16(model.v_scale))
    hd = s.head_dim
    for layer in range(s.layers):
        e(isa.encode("LAYER"))
        gamma = tb["gamma"] + layer * s.hidden // 8
        vec("RMSNORM", src_a=tb["x"], src_b=gamma, dest=tb["xn"], length=isa.size_imm(s.hidden),
            imm=eps)
        vec("QUANTIZE", src_a=tb["xn"], dest=tb["xq"], length=isa.size_imm(s.hidden))
        matmul_weights((layer, "qkv"), tb["xq"], tb["xq"] + s.hidden // 4, tb["qkv"], s.hidden,
                       3 * s.hidden)
        vec("ROPE", src_a=tb["qkv"], src_b=tb["rope"], dest=tb["qkv"],
            length=isa.size_imm(2 * s.hidden), imm=hd)
        vec("REQUANT", src_a=tb["qkv"] + s.hidden, dest=tb["k8"], length=isa.size_imm(s.hidden),
            imm=kq)
        vec("REQUANT", src_a=tb["qkv"] + 2 * s.hidden, dest=tb["v8"],
            length=isa.size_imm(s.hidden), imm=vq)
        for head in range(s.heads):
            vtok = tb["vtok"] + head * 8 * hd // 32
            e(isa.encode("VECTOR", signal=st, func=isa.VEC_FUNCS["TRANSPOSE"],
                         src_a=tb["v8"] + head * hd // 4, dest=vtok, length=isa.size_imm(hd),
                         imm=1, elem=isa.ELEM_INT8))
            e(isa.encode("KVAPPEND", wait=cmp_, base=1, offset=layout.ring(layer, head, 0),
                         kind=isa.KV_KEYS, head_dim=hd, tb_addr=tb["k8"] + head * hd // 4))
            e(isa.encode("KVAPPEND", signal=ld, base=1, offset=layout.ring(layer, head, 1),
                         kind=isa.KV_VALUES, head_dim=hd, tb_addr=vtok))
        for head in range(s.heads):
            vec("QUANTIZE", src_a=tb["qkv"] + head * hd, dest=tb["qh8"], length=isa.size_imm(hd))
            e(isa.encode("KVLOAD", wait=st, base=1, offset=layout.ring(layer, head, 0),
                         kind=isa.KV_KEYS, head_dim=hd))
            e(isa.encode("MATMUL", act_addr=tb["qh8"], act_scale_addr=tb["qh8"] + hd // 4,
                         dest_addr=tb["scores"], scale=k_scale16, k=isa.size_imm(hd),
                         n=isa.size_ind(isa.SIZE_WINDOW), weight_src=isa.W_FROM_KEYS,
                         weight_fmt=isa.FMT_INT8, group_mode=isa.GROUP_ALL_K,
                         scale_mode=isa.SCALE_IMMEDIATE, out_mode=isa.OUT_TB))
            vec("SOFTMAX", src_a=tb["scores"], dest=tb["scores"],
                length=isa.size_ind(isa.SIZE_WINDOW), imm=f32_bits(1.0 / math.sqrt(hd)))
            vec("REQUANT", src_a=tb["scores"], dest=tb["p8"], length=isa.size_ind(isa.SIZE_WINDOW),
                imm=f32_bits(127.0))
            e(isa.encode("KVLOAD", base=1, offset=layout.ring(layer, head, 1), kind=isa.KV_VALUES,
                         head_dim=hd))
            e(isa.encode("MATMUL", act_addr=tb["p8"], act_scale_addr=tb["const"],
                         dest_addr=tb["attn"] + head * hd, scale=v_scale16,
                         k=isa.size_ind(isa.SIZE_WINDOW), n=isa.size_imm(hd),
                         weight_src=isa.W_FROM_VALUES, weight_fmt=isa.FMT_INT8,
                         group_mode=isa.GROUP_ALL_K, scale_mode=isa.SCALE_IMMEDIATE,
                         out_mode=isa.OUT_TB))
        vec("QUANTIZE", src_a=tb["attn"], dest=tb["aq"], length=isa.size_imm(s.hidden))
        matmul_weights((layer, "wo"), tb["aq"], tb["aq"] + s.hidden // 4, tb["o"], s.hidden,
                       s.hidden)
        vec("ADD", src_a=tb["x"], src_b=tb["o"], dest=tb["x"], length=isa.size_imm(s.hidden))
        vec("RMSNORM", src_a=tb["x"], src_b=gamma, dest=tb["xn"], length=isa.size_imm(s.hidden),
            imm=eps)
        vec("QUANTIZE", src_a=tb["xn"], dest=tb["xq"], length=isa.size_imm(s.hidden))
        width = s.ffn_slice
        for index, key in enumerate(layout.gu_keys(layer)):
            matmul_weights(key, tb["xq"], tb["xq"] + s.hidden // 4, tb["gu"], s.hidden, 2 * width)
            vec("SWIGLU", src_a=tb["gu"], src_b=tb["gu"] + width, dest=tb["h"] + index * width,
                length=isa.size_imm(width))
        if model.rotated:
            vec("TOFP16", src_a=tb["h"], dest=tb["h16"], length=isa.size_imm(s.ffn))
            e(isa.encode("ROTATE", src=tb["h16"], dest=tb["hq"], work=tb["work"],
                         length=isa.size_imm(s.ffn)))
        else:
            vec("QUANTIZE", src_a=tb["h"], dest=tb["hq"], length=isa.size_imm(s.ffn))
        matmul_weights((layer, "down"), tb["hq"], tb["hq"] + s.ffn // 4, tb["d"], s.ffn, s.hidden)
        vec("ADD", src_a=tb["x"], src_b=tb["d"], dest=tb["x"], length=isa.size_imm(s.hidden))
    gamma = tb["gamma"] + s.layers * s.hidden // 8
    vec("RMSNORM", src_a=tb["x"], src_b=gamma, dest=tb["xn"], length=isa.size_imm(s.hidden),
        imm=eps)
    vec("QUANTIZE", src_a=tb["xn"], dest=tb["xq"], length=isa.size_imm(s.hidden))
    matmul_weights("lm", tb["xq"], tb["xq"] + s.hidden // 4, 0, s.hidden, s.vocab,
                   out_mode=isa.OUT_ARGMAX)
    e(isa.encode("HANDOFF", kind=0))
    e(isa.encode("END"))
    return code


def configure(machine, layout):
    """Active registers of the layout's context, as the host would arm them."""
    config = machine.config[layout.ctx]
    s = layout.model.shape
    config.kv_base = layout.kv_base
    config.kv_cap_log2 = layout.capacity_log2
    config.tb_win_base = layout.tb_base
    config.tb_win_limit = layout.tb_limit
    stream_base = layout.nms_base_register if layout.draft is not None \
        else layout.lpddr_base_register
    config.bases = [stream_base, layout.lpddr_base_register] + list(layout.upper_bases)
    if layout.model.rotated:
        config.rot_n = s.ffn
        config.rot_upper = (s.rot_k, s.rot_m, 1)
        config.rot_lower = (s.rot_k, s.rot_m, 0)
        config.hmat_upper = hmat_rows(layout.model.hmat)
        config.hmat_lower = [0] * 32


def _base_registers(layout, nms_base):
    layout.lpddr_base_register = layout.program
    layout.nms_base_register = nms_base


def build_pair(target_seed=1, draft_kind="vq", draft_seed=2, vocab=4096, capacity_log2=7,
               calibrate_tokens=None, perturb=0.0, rotated=True, rope_rows=None, sizes=None,
               tb_split=16384):
    """Target in context 0 and a draft in context 1, both written into a fresh machine.
    sizes holds Shape arguments other than the vocabulary, to shrink the model. The target's
    TB window ends at tb_split, where the draft's begins. A draft_kind of "none" leaves out the
    draft, whose layout is then None."""
    machine = fm.Machine()
    sizes = sizes or {}
    target = Model(Shape(vocab=vocab, **sizes), target_seed, rotated=rotated)
    calibrate(target, calibrate_tokens or list(range(1, 17)), 1 << capacity_log2)
    target_layout = Layout(target, 0, 0x1000_0000, 0, 0, capacity_log2, tb_words=tb_split)
    _base_registers(target_layout, 0)
    layouts = [target_layout]
    if draft_kind == "none":
        draft_layout = None
    elif draft_kind == "vq":
        draft_model = target
        draft_weights = perturbed_copy(target, perturb, draft_seed)
    elif draft_kind == "coarse":
        draft_model = target
        draft_weights = coarse_copy(target, COARSE_ENTRIES, draft_seed)
    else:
        draft_model = Model(Shape(vocab=vocab, **sizes), draft_seed, rotated=rotated)
        draft_model.k_scale = target.k_scale
        draft_model.v_scale = target.v_scale
        calibrate(draft_model, calibrate_tokens or list(range(1, 17)), 1 << capacity_log2)
        draft_weights = perturbed_copy(draft_model, 0.0, draft_seed)
    if draft_kind != "none":
        draft_layout = Layout(draft_model, 1, 0x4000_0000, 0x0100_0000, tb_split, capacity_log2,
                              draft=draft_weights, tb_words=32768 - tb_split)
        _base_registers(draft_layout, 0x0100_0000)
        layouts.append(draft_layout)
    for layout in layouts:
        write_model(machine, layout, rope_rows)
        configure(machine, layout)
        layout.code = step_program(layout)
        machine.lpddr.write_block(layout.program, isa.program_bytes(layout.code))
    return machine, target_layout, draft_layout


def sampling_race(seed, inv_temp):
    """Race of stochastic mode for Machine.race: the keys of an OUT_ARGMAX matmul in the compare
    unit's order, where the lane at position p samples history entry p + 1. The position is
    lane 0's, with lane j at P + j, or a list of the eight lane positions. inv_temp is
    SAMPLE_INV_TEMP as FP32 bits."""
    def race(logits, position):
        channels = np.arange(logits.shape[0], dtype=np.uint64)[:, None]
        if np.ndim(position):
            entries = (np.asarray(position, dtype=np.uint64) + np.uint64(1))[None, :]
        else:
            entries = np.uint64(position + 1) + np.arange(logits.shape[1],
                                                          dtype=np.uint64)[None, :]
        words = fs.noise_words(seed, entries, channels)
        keys = fs.race_keys(logits, inv_temp, fs.noise(words))
        return fs.compare_key(keys).astype(np.float64)
    return race


def step_function(machine, layout, own_config=False):
    """Runs one step of the layout's program and returns each lane's token, or with ranks set
    the best four tokens of each lane. With own_config the context's registers are set from
    the layout before every step, for draft models that take turns in context 1."""
    def run(tokens, position, floor, region=None, ranks=False):
        if own_config:
            configure(machine, layout)
        step = fm.Step(tokens, position, floor, region)
        results = machine.run_step(layout.ctx, layout.code, step)
        if ranks:
            return machine.ranks[layout.ctx][:len(tokens)]
        return results[-1][:len(tokens)]
    return run
