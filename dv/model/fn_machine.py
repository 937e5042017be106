"""Transaction-level model of one step program: memories, decode, and every operation."""
import math

import numpy as np

import fn_fp as fp
import fn_isa as isa

WORD = 32
TB_WORDS = 32768
PAGE = 4096
ADDR_MASK = (1 << 40) - 1


class ModelFault(Exception):
    def __init__(self, cause, index, what):
        super().__init__(f"fault {cause} at instruction {index}: {what}")
        self.cause = cause
        self.index = index


class Memory:
    """Sparse byte memory in 4 KB pages."""

    def __init__(self, fill=0):
        self.pages = {}
        self.fill = fill

    def _page(self, number):
        if number not in self.pages:
            self.pages[number] = bytearray([self.fill]) * PAGE
        return self.pages[number]

    def read(self, addr, length):
        out = bytearray()
        while length > 0:
            page, offset = divmod(addr, PAGE)
            take = min(length, PAGE - offset)
            out += self._page(page)[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data, mask=None):
        data = bytes(data)
        for index in range(0, len(data)):
            if mask is not None and not mask[index]:
                continue
            page, offset = divmod(addr + index, PAGE)
            self._page(page)[offset] = data[index]

    def write_block(self, addr, data):
        data = bytes(data)
        position = 0
        while position < len(data):
            page, offset = divmod(addr + position, PAGE)
            take = min(len(data) - position, PAGE - offset)
            self._page(page)[offset:offset + take] = data[position:position + take]
            position += take

    def image(self, word_bytes, ranges=None):
        """Text image: "@ADDR" lines and one hex word per line, most significant byte first."""
        lines = []
        spans = ranges if ranges is not None else [(page * PAGE, PAGE) for page in
                                                   sorted(self.pages)]
        for start, length in spans:
            start -= start % word_bytes
            lines.append(f"@{start:x}")
            data = self.read(start, -(-length // word_bytes) * word_bytes)
            for offset in range(0, len(data), word_bytes):
                lines.append(data[offset:offset + word_bytes][::-1].hex())
        return "\n".join(lines) + "\n"


class ContextConfig:
    """Active registers of one context as a step sees them."""

    def __init__(self):
        self.layer_sizes = [1, 1, 1, 1]
        self.kv_base = 0
        self.kv_cap_log2 = 7
        self.tb_win_base = 0
        self.tb_win_limit = TB_WORDS
        self.bases = [0] * 6
        self.rot_n = 0
        self.rot_upper = (1, 1, 0)
        self.rot_lower = (1, 1, 0)
        self.hmat_upper = [0] * 32
        self.hmat_lower = [0] * 32

    @property
    def capacity(self):
        return 1 << self.kv_cap_log2


class Region:
    """Lane positions and visibility of a step: lane i is at base + lane_offset[i], region slot
    base + j holds position base + slot_offset[j], and lane i sees slot j where visible[i][j]."""

    def __init__(self, base, lane_offset, slot_offset, visible):
        self.base = base
        self.lane_offset = list(lane_offset) + [0] * (8 - len(lane_offset))
        self.slot_offset = list(slot_offset) + [0] * (8 - len(slot_offset))
        self.visible = np.zeros((8, 8), dtype=bool)
        rows = np.asarray(visible, dtype=bool)
        self.visible[:rows.shape[0], :rows.shape[1]] = rows

    @classmethod
    def chain(cls, position):
        return cls(position, range(8), range(8), np.tril(np.ones((8, 8), dtype=bool)))

    def __eq__(self, other):
        return (self.base, self.lane_offset, self.slot_offset) == \
            (other.base, other.lane_offset, other.slot_offset) and \
            bool((self.visible == other.visible).all())

    def lane_positions(self, lanes=8):
        return [self.base + self.lane_offset[lane] for lane in range(lanes)]

    def packed(self):
        """The region as fn_pkg's region_t bits: base, then the offsets and the visibility rows
        of lanes 7 down to 0."""
        value = self.base & 0xFFFF_FFFF
        for offsets in (self.lane_offset, self.slot_offset):
            for lane in range(7, -1, -1):
                value = value << 3 | offsets[lane]
        for lane in range(7, -1, -1):
            row = self.visible[lane]
            value = value << 8 | sum(int(bit) << slot for slot, bit in enumerate(row))
        return value


class Step:
    def __init__(self, tokens, position, floor, region=None):
        self.tokens = list(tokens)
        self.n = len(self.tokens)
        self.position = position
        self.floor = floor
        self.region = region if region is not None else Region.chain(position)

    @property
    def lane_positions(self):
        return self.region.lane_positions()


class Machine:
    def __init__(self):
        self.lpddr = Memory()
        self.nms = Memory()
        self.tb = np.zeros(TB_WORDS * WORD, dtype=np.uint8)
        self.config = [ContextConfig(), ContextConfig()]
        self.argmax = [self._argmax_clear(), self._argmax_clear()]
        # Best four channels of each lane at the last HANDOFF of each context, best first
        self.ranks = [None, None]
        # Race of stochastic mode, shared by both contexts: race(logits, positions) gives the
        # keys of an OUT_ARGMAX matmul whose lanes are at positions. None is greedy decoding.
        self.race = None
        # Logits of each context's last OUT_ARGMAX matmul, rows by lane
        self.logits = [None, None]
        self.trace = None
        # Counter matrix of each context as its last step left it, cnt[parent][child]
        self.counters = [[[0] * 4 for _ in range(4)] for _ in range(2)]

    @staticmethod
    def _argmax_clear():
        return {"value": np.full(8, -np.inf, dtype=np.float32), "key": np.full(8, -np.inf),
                "index": np.zeros(8, np.int64), "top": [[] for _ in range(8)]}

    # TB access

    def words(self, addr, count):
        if addr < 0 or addr + count > TB_WORDS:
            raise IndexError(f"TB words {addr} to {addr + count} outside the buffer")
        return self.tb[addr * WORD:(addr + count) * WORD]

    def read_rows(self, addr, count, elem):
        if elem == isa.ELEM_FP32:
            return self.words(addr, count).view(np.float32).reshape(count, 8).copy()
        if elem == isa.ELEM_FP16:
            data = self.words(addr, -(-count // 2)).view(np.uint16).reshape(-1, 8)
            return data[:count].copy()
        data = self.words(addr, -(-count // 4)).view(np.int8).reshape(-1, 8)
        return data[:count].copy()

    def write_rows(self, addr, rows, elem):
        rows = np.asarray(rows)
        count = rows.shape[0]
        per_word = {isa.ELEM_FP32: 1, isa.ELEM_FP16: 2, isa.ELEM_INT8: 4}[elem]
        dtype = {isa.ELEM_FP32: np.float32, isa.ELEM_FP16: np.uint16,
                 isa.ELEM_INT8: np.int8}[elem]
        total = -(-count // per_word)
        padded = np.zeros((total * per_word, 8), dtype=dtype)
        padded[:count] = rows.astype(dtype)
        self.words(addr, total)[:] = padded.view(np.uint8).reshape(-1)

    # Step execution

    def run_step(self, ctx, program, step, check_legal=True):
        """Runs one step program in program order; returns the HANDOFF results."""
        config = self.config[ctx]
        regs = [0] * 16
        regs[1] = config.kv_base
        for index in range(6):
            regs[2 + index] = config.bases[index]
        self.argmax[ctx] = self._argmax_clear()
        streams = []
        handoffs = []
        loops = []
        counters = [[0] * 4 for _ in range(4)]
        self.counters[ctx] = counters
        pc = 0
        executed = 0
        while True:
            if pc >= len(program):
                raise ModelFault(6, pc, "program end without END")
            ins = isa.decode(program[pc])
            name = ins["name"]
            if name is None:
                raise ModelFault(1, pc, f"opcode 0x{ins['opcode']:02x}")
            if check_legal:
                self._check_masks(ins, pc)
            executed += 1
            if executed > 10_000_000:
                raise RuntimeError("step runs away")
            if name == "END":
                # END retires only with every counter zero, and CTX_STATUS then reads drained
                if check_legal and any(value for row in counters for value in row):
                    raise ModelFault(8, pc, "counter non-zero at END")
                break
            if name == "LOOP":
                if ins["count"] == 0 or len(loops) != ins["level"]:
                    raise ModelFault(5, pc, "loop nesting")
                loops.append([pc, ins["count"]])
            elif name == "ENDLOOP":
                if not loops or len(loops) - 1 != ins["level"]:
                    raise ModelFault(5, pc, "loop nesting")
                loops[-1][1] -= 1
                if loops[-1][1] > 0:
                    pc = loops[-1][0]
                else:
                    loops.pop()
            elif name == "BASESET":
                if ins["dest"]:
                    regs[ins["dest"]] = ins["value"]
            elif name == "BASEADD":
                if ins["dest"]:
                    regs[ins["dest"]] = (regs[ins["source"]] + ins["increment"]) & ADDR_MASK
            elif name in ("NOP", "LAYER"):
                pass
            else:
                if check_legal and ins["reserved"]:
                    raise ModelFault(3, pc, "reserved operand bits")
                if check_legal:
                    self._check_operands(ctx, ins, step, pc)
                    self._check_window(ctx, ins, step, pc)
                # Program order: every wait takes from its parent's counter, every completion
                # adds to its children's
                queue = isa.QUEUE_OF[name]
                for parent in range(4):
                    if ins["wait"] >> parent & 1:
                        counters[parent][queue] -= 1
                for child in range(4):
                    if ins["signal"] >> child & 1:
                        counters[queue][child] += 1
                getattr(self, "op_" + name.lower())(ctx, ins, regs, step, streams, handoffs, pc)
                if self.trace:
                    self.trace(ctx, pc, ins)
            pc += 1
        return handoffs

    @staticmethod
    def _check_masks(ins, pc):
        name = ins["name"]
        if name not in isa.QUEUE_OF:
            if ins["wait"] or ins["signal"]:
                raise ModelFault(2, pc, "fetch instruction with masks")
            return
        queue = isa.QUEUE_OF[name]
        if (ins["wait"] >> queue) & 1 or (ins["signal"] >> queue) & 1:
            raise ModelFault(2, pc, "mask names its own queue")

    def _check_operands(self, ctx, ins, step, pc):
        """Operand rules that decode checks before the TB window (cause 3)."""
        name = ins["name"]
        if name == "VECTOR" and (ins["func"] >= len(isa.VEC_FUNCS) or ins["elem"] == 3):
            raise ModelFault(3, pc, "vector function or element type")
        if name == "ROTATE":
            problem = rotation_problem(self.config[ctx], self.size(ctx, ins["length"], step))
            if problem:
                raise ModelFault(3, pc, problem)

    def tb_ranges(self, ctx, ins, step):
        """(first word, words) of every TB range the instruction reads or writes."""
        name = ins["name"]

        def size(field):
            return self.size(ctx, ins[field], step)

        if name in ("LOAD2D", "STORE2D"):
            if ins["rows"] == 0 or ins["row_words"] == 0:
                return []
            return [(ins["tb_addr"], (ins["rows"] - 1) * ins["tb_stride"] + ins["row_words"])]
        if name == "GATHER":
            return [(ins["tb_addr"], (step.n - 1) * ins["tb_stride"] + ins["row_words"])]
        if name == "NMSCOPY":
            return [(ins["tb_addr"], ins["words"])]
        if name == "KVAPPEND":
            words = ins["head_dim"] // 4 if ins["kind"] == isa.KV_KEYS \
                else step.n * ins["head_dim"] // 32
            return [(ins["tb_addr"], words)]
        if name == "MATMUL":
            out = [(ins["act_addr"], -(-size("k") // 4)), (ins["act_scale_addr"], 1)]
            if ins["out_mode"] == isa.OUT_TB:
                out.append((ins["dest_addr"], size("n")))
            return out
        if name == "VECTOR":
            return vector_ranges(ins, size("length"))
        if name == "ROTATE":
            length = size("length")
            return [(ins["src"], -(-length // 2)), (ins["dest"], -(-length // 4) + 1),
                    (ins["work"], length)]
        return []

    def _check_window(self, ctx, ins, step, pc):
        """Every TB word of the instruction lies in [TB_WIN_BASE, TB_WIN_LIMIT) (cause 4)."""
        config = self.config[ctx]
        for start, words in self.tb_ranges(ctx, ins, step):
            if words and not (config.tb_win_base <= start < config.tb_win_limit and
                              start + words <= config.tb_win_limit):
                raise ModelFault(4, pc, f"TB words {start} to {start + words - 1} outside "
                                 f"[{config.tb_win_base}, {config.tb_win_limit})")

    def size(self, ctx, operand, step):
        if not operand["indirect"]:
            return operand["value"]
        select = operand["value"] & 7
        if select < 4:
            return self.config[ctx].layer_sizes[select]
        if select == isa.SIZE_WINDOW:
            start, end = self.window(ctx, step)
            return end - start
        if select == isa.SIZE_TOKENS:
            return step.n
        raise ModelFault(3, -1, "size select")

    def window(self, ctx, step):
        capacity = self.config[ctx].capacity
        span = capacity - 16
        lowest = min(step.lane_positions[:max(step.n, 1)])
        start = max(step.floor, lowest - span + 1)
        return start, step.position + step.n

    @staticmethod
    def ext(regs, ins, field="offset"):
        return (regs[ins["base"]] + ins[field]) & ADDR_MASK

    # LD, DWL and ST

    def op_load2d(self, ctx, ins, regs, step, streams, handoffs, pc):
        base = self.ext(regs, ins)
        for row in range(ins["rows"]):
            data = self.lpddr.read(base + row * ins["ext_stride"], ins["row_words"] * WORD)
            start = ins["tb_addr"] + row * ins["tb_stride"]
            self.words(start, ins["row_words"])[:] = np.frombuffer(data, np.uint8)

    def op_store2d(self, ctx, ins, regs, step, streams, handoffs, pc):
        base = self.ext(regs, ins)
        for row in range(ins["rows"]):
            start = ins["tb_addr"] + row * ins["tb_stride"]
            self.lpddr.write_block(base + row * ins["ext_stride"],
                                   self.words(start, ins["row_words"]).tobytes())

    def op_gather(self, ctx, ins, regs, step, streams, handoffs, pc):
        base = self.ext(regs, ins)
        for lane in range(step.n):
            index = step.tokens[lane] if ins["index"] == isa.GATHER_BY_TOKEN \
                else step.lane_positions[lane]
            data = self.lpddr.read(base + (index << ins["pitch_log2"]), ins["row_words"] * WORD)
            start = ins["tb_addr"] + lane * ins["tb_stride"]
            self.words(start, ins["row_words"])[:] = np.frombuffer(data, np.uint8)

    def op_nmscopy(self, ctx, ins, regs, step, streams, handoffs, pc):
        data = self.nms.read(self.ext(regs, ins), ins["words"] * WORD)
        self.words(ins["tb_addr"], ins["words"])[:] = np.frombuffer(data, np.uint8)

    def op_wload(self, ctx, ins, regs, step, streams, handoffs, pc):
        streams.append(("wb", self.lpddr.read(self.ext(regs, ins), ins["words"] * WORD)))

    def op_kvload(self, ctx, ins, regs, step, streams, handoffs, pc):
        capacity = self.config[ctx].capacity
        head_dim = ins["head_dim"]
        start, end = self.window(ctx, step)
        base = self.ext(regs, ins)
        if ins["kind"] == isa.KV_KEYS:
            ring = np.frombuffer(self.lpddr.read(base, head_dim * capacity), np.int8)
            ring = ring.reshape(head_dim, capacity)
            slots = np.arange(start, end) % capacity
            streams.append(("keys", ring[:, slots].T.copy()))
        else:
            ring = np.frombuffer(self.lpddr.read(base, head_dim * capacity), np.int8)
            ring = ring.reshape(capacity, head_dim)
            slots = np.arange(start, end) % capacity
            streams.append(("values", ring[slots, :].copy()))

    def op_kvappend(self, ctx, ins, regs, step, streams, handoffs, pc):
        capacity = self.config[ctx].capacity
        head_dim = ins["head_dim"]
        base = self.ext(regs, ins)
        if ins["kind"] == isa.KV_KEYS:
            rows = self.read_rows(ins["tb_addr"], head_dim, isa.ELEM_INT8)
            for lane in range(step.n):
                slot = (step.position + lane) % capacity
                for channel in range(head_dim):
                    self.lpddr.write_block(base + channel * capacity + slot,
                                           rows[channel, lane:lane + 1].tobytes())
        else:
            row_words = head_dim // WORD
            for lane in range(step.n):
                slot = (step.position + lane) % capacity
                data = self.words(ins["tb_addr"] + lane * row_words, row_words).tobytes()
                self.lpddr.write_block(base + slot * head_dim, data)

    def op_dload(self, ctx, ins, regs, step, streams, handoffs, pc):
        k_size = self.size(ctx, ins["k"], step)
        n_size = self.size(ctx, ins["n"], step)
        lanes = ins["block_lanes"]
        span = 1 << ins["block_span_log2"]
        streams.append(("draft", decode_draft(self.nms, self.ext(regs, ins, "index_offset"),
                                              ins["codebook_offset"], k_size, n_size, lanes,
                                              span)))

    # CMP

    def op_matmul(self, ctx, ins, regs, step, streams, handoffs, pc):
        k_size = self.size(ctx, ins["k"], step)
        n_size = self.size(ctx, ins["n"], step)
        act = self.read_rows(ins["act_addr"], k_size, isa.ELEM_INT8).astype(np.int64)
        ascale = fp.fp16_to_fp32(self.words(ins["act_scale_addr"], 1)[:16].view(np.uint16))
        group = 128 if ins["group_mode"] == isa.GROUP_128 else k_size
        groups = -(-k_size // group)
        source = ins["weight_src"]
        stream_scales = None
        if source == isa.W_FROM_WB:
            kind, data = streams.pop(0)
            assert kind == "wb", "MATMUL from WB paired with another stream"
            weights, stream_scales = parse_weight_stream(data, n_size, k_size, group,
                                                         ins["weight_fmt"])
        elif source == isa.W_FROM_KEYS:
            kind, weights = streams.pop(0)
            assert kind == "keys"
            weights = weights[:n_size, :k_size]
        elif source == isa.W_FROM_VALUES:
            kind, values = streams.pop(0)
            assert kind == "values"
            weights = values[:k_size, :n_size].T
        else:
            kind, weights = streams.pop(0)
            assert kind == "draft"
            weights = weights[:n_size, :k_size]
        weights = weights.astype(np.int64)

        if ins["scale_mode"] == isa.SCALE_IMMEDIATE:
            wscale = np.full((groups, n_size), ins["scale"], dtype=np.uint16)
        elif ins["scale_mode"] == isa.SCALE_STREAM:
            wscale = stream_scales
        else:
            wscale = self.scale_table(ins["scale"], n_size, groups)
        out = drain(weights, act, wscale, ascale, group)

        if ins["out_mode"] == isa.OUT_TB:
            self.write_rows(ins["dest_addr"], out, isa.ELEM_FP32)
        else:
            self.fold_argmax(ctx, out, step.lane_positions)

    def scale_table(self, addr, n_size, groups):
        """Assumed layout: the stream's scale words, tile by tile and group by group."""
        tiles = -(-n_size // 128)
        table = np.zeros((groups, tiles * 128), dtype=np.uint16)
        for tile in range(tiles):
            for group in range(groups):
                start = addr + (tile * groups + group) * 8
                table[group, tile * 128:(tile + 1) * 128] = self.words(start, 8).view(np.uint16)
        return table[:, :n_size]

    def fold_argmax(self, ctx, logits, position=0):
        """Running maximum of each lane over the rows, the lower index on a tie. In stochastic
        mode the rows race with their noise instead of by their logits. position is lane 0's
        position, or the positions of the eight lanes. The best four (key, channel) pairs of
        each lane are kept too, largest key first and the lower channel first on a tie."""
        state = self.argmax[ctx]
        self.logits[ctx] = logits
        if self.race is None:
            keys = fp.daz(logits).astype(np.float64)
            keys = np.where(np.isnan(keys), -np.inf, keys)
        else:
            keys = np.asarray(self.race(logits, position), dtype=np.float64)
        for lane in range(8):
            column = keys[:, lane]
            best = int(np.argmax(column))
            if column[best] > state["key"][lane]:
                state["key"][lane] = column[best]
                state["value"][lane] = logits[best, lane]
                state["index"][lane] = best
            state["top"][lane] = top_four(state["top"][lane], column, np.isnan(logits[:, lane]))

    def op_handoff(self, ctx, ins, regs, step, streams, handoffs, pc):
        state = self.argmax[ctx]
        handoffs.append([int(index) for index in state["index"]])
        # A rank that no channel took reads as channel 0
        self.ranks[ctx] = [[index for _, index in lane] + [0] * (4 - len(lane))
                           for lane in state["top"]]
        self.argmax[ctx] = self._argmax_clear()

    def op_vector(self, ctx, ins, regs, step, streams, handoffs, pc):
        import fn_vector
        fn_vector.execute(self, ctx, ins, step)

    def op_rotate(self, ctx, ins, regs, step, streams, handoffs, pc):
        import fn_vector
        config = self.config[ctx]
        length = self.size(ctx, ins["length"], step)
        problem = rotation_problem(config, length)
        if problem:
            raise ModelFault(3, pc, problem)
        rows = fp.fp16_to_fp32(self.read_rows(ins["src"], length, isa.ELEM_FP16))
        rotated = rotate_int(rows.T, config).T
        self.write_rows(ins["work"], rotated, isa.ELEM_FP32)
        fn_vector.quantize_to(self, ins["dest"], rotated)


def top_four(kept, keys, nan):
    """A lane's best four (key, channel) pairs after the keys of one more matmul. A channel
    whose logit is a NaN never takes a rank, and every other one, -inf included, can."""
    order = [index for index in np.argsort(-keys, kind="stable") if not nan[index]][:4]
    merged = list(kept) + [(float(keys[index]), int(index)) for index in order]
    merged.sort(key=lambda pair: (-pair[0], pair[1]))
    return merged[:4]


def vector_ranges(ins, count):
    """(first word, words) of the rows a VECTOR function reads at src_a and src_b and writes
    at dest, for K = count rows, as the vector numerics lay them out."""
    funcs = isa.VEC_FUNCS
    func = ins["func"]
    per_word = {isa.ELEM_INT8: 4, isa.ELEM_FP16: 2, isa.ELEM_FP32: 1}.get(ins["elem"], 1)
    channel = -(-count // per_word)
    token_rows = 8 * -(-count * (4 // per_word) // 32)
    src_a, src_b, dest = count, 0, count
    if func == funcs["RMSNORM"]:
        src_b = -(-count // 8)
    elif func == funcs["ROPE"]:
        head = ins["imm"] & 0x1FF
        src_b = head if count >= head else (count + head + 1) // 2
    elif func in (funcs["SWIGLU"], funcs["ADD"]):
        src_b = count
    elif func == funcs["QUANTIZE"]:
        dest = -(-count // 4) + 1
    elif func == funcs["REQUANT"]:
        dest = -(-count // 4)
    elif func == funcs["TOFP16"]:
        dest = -(-count // 2)
    elif func == funcs["TOFP32"]:
        src_a = -(-count // 2)
    elif func == funcs["TRANSPOSE"]:
        src_a, dest = (channel, token_rows) if ins["imm"] & 1 else (token_rows, channel)
    elif func == funcs["COPY"]:
        src_a = dest = channel
    out = [(ins["src_a"], src_a), (ins["dest"], dest)]
    if src_b:
        out.append((ins["src_b"], src_b))
    return out


def drain(weights, act, wscale, ascale, group):
    """Group sums scaled at drain in the defined FP32 order; weights [N, K], act [K, 8]."""
    n_size, k_size = weights.shape
    total = np.zeros((n_size, 8), dtype=np.float32)
    for g, start in enumerate(range(0, k_size, group)):
        acc = weights[:, start:start + group] @ act[start:start + group]
        s = fp.mul(fp.fp16_to_fp32(wscale[g])[:, None], ascale[None, :])
        v = fp.int32_to_fp32(acc)
        total = fp.add(total, fp.mul(v, s))
    return total


def parse_weight_stream(data, n_size, k_size, group, fmt):
    """Weights [N, K] and FP16 scale bits [groups, N] from a WB stream."""
    tiles = -(-n_size // 128)
    groups = -(-k_size // group)
    per_k = 64 if fmt == isa.FMT_INT4 else 128
    weights = np.zeros((tiles * 128, k_size), dtype=np.int8)
    scales = np.zeros((groups, tiles * 128), dtype=np.uint16)
    raw = np.frombuffer(data, np.uint8)
    offset = 0
    for tile in range(tiles):
        for g in range(groups):
            scales[g, tile * 128:(tile + 1) * 128] = raw[offset:offset + 256].view(np.uint16)
            offset += 256
            width = min(group, k_size - g * group)
            block = raw[offset:offset + width * per_k].reshape(width, per_k)
            offset += width * per_k
            if fmt == isa.FMT_INT4:
                low = (block & 0xF).astype(np.int8)
                high = (block >> 4).astype(np.int8)
                values = np.empty((width, 128), dtype=np.int8)
                values[:, 0::2] = low
                values[:, 1::2] = high
                values = np.where(values > 7, values - 16, values).astype(np.int8)
            else:
                values = block.view(np.int8)
            weights[tile * 128:(tile + 1) * 128, g * group:g * group + width] = values.T
    if offset > len(raw):
        raise ValueError("weight stream shorter than its matrix")
    return weights[:n_size], scales[:, :n_size]


def weight_stream(weights, scales, group, fmt):
    """Inverse of parse_weight_stream: weights [N, K] int, scales [groups, N] FP16 bits."""
    n_size, k_size = weights.shape
    tiles = -(-n_size // 128)
    padded = np.zeros((tiles * 128, k_size), dtype=np.int64)
    padded[:n_size] = weights
    scale_pad = np.zeros((scales.shape[0], tiles * 128), dtype=np.uint16)
    scale_pad[:, :n_size] = scales
    out = bytearray()
    for tile in range(tiles):
        for g, start in enumerate(range(0, k_size, group)):
            out += scale_pad[g, tile * 128:(tile + 1) * 128].astype("<u2").tobytes()
            block = padded[tile * 128:(tile + 1) * 128, start:start + group].T
            if fmt == isa.FMT_INT4:
                nibbles = (block & 0xF).astype(np.uint8)
                out += (nibbles[:, 0::2] | (nibbles[:, 1::2] << 4)).astype(np.uint8).tobytes()
            else:
                out += block.astype(np.int8).tobytes()
    return bytes(out)


def decode_draft(nms, index_base, codebook_offset, k_size, n_size, lanes, span):
    tiles = -(-n_size // 128)
    blocks_k = -(-k_size // span)
    weights = np.zeros((tiles * 128, k_size), dtype=np.int8)
    for tile in range(tiles):
        indices = np.frombuffer(nms.read(index_base + 32 * tile * k_size, 32 * k_size), np.uint8)
        indices = indices.reshape(k_size, 32)
        for kb in range(blocks_k):
            for g in range(32 // lanes):
                address = index_base + codebook_offset + 512 * (
                    (tile * blocks_k + kb) * (32 // lanes) + g)
                book = np.frombuffer(nms.read(address, 512), "<u2")
                entries = np.stack([(book >> (4 * i)) & 0xF for i in range(4)], axis=1)
                entries = np.where(entries > 7, entries - 16, entries).astype(np.int8)
                ks = slice(kb * span, min((kb + 1) * span, k_size))
                for lane in range(g * lanes, (g + 1) * lanes):
                    chosen = entries[indices[ks, lane]]
                    weights[tile * 128 + 4 * lane:tile * 128 + 4 * lane + 4, ks] = chosen.T
    return weights[:n_size]


# Rotation

def hadamard(order):
    h = np.ones((1, 1), dtype=np.int64)
    while h.shape[0] < order:
        h = np.block([[h, h], [h, -h]])
    return h


def hmat(rows, m):
    return np.array([[-1 if (rows[r] >> j) & 1 else 1 for j in range(m)] for r in range(m)],
                    dtype=np.int64)


def _pass_int(values, k, m, hm):
    """One pass on [tokens, b * blocks] FP32 values, exactly as the rotation numerics define."""
    size = 1 << k
    v = fp.daz(values).astype(np.float64)
    magnitude = np.abs(v)
    nonzero = magnitude != 0
    live = nonzero.any(axis=1)
    exponents = np.where(nonzero, np.frexp(magnitude)[1] - 1, -1000)
    exponent = np.where(live, exponents.max(axis=1), 0).astype(np.int64)
    a = np.rint(np.ldexp(v, (20 - exponent)[:, None])).astype(np.int64)
    runs = a.reshape(v.shape[0], -1, m, size) @ hadamard(size)
    y = (hm @ runs).reshape(v.shape)
    y32 = y.astype(np.float64).astype(np.float32)
    factor = np.float32(1.0 / math.sqrt(m * (1 << (k % 2))))
    out = fp.scale_pow2(fp.mul(y32, factor), (exponent - 20 - k // 2)[:, None])
    out[~live] = 0
    return out.astype(np.float32)


def rotation_n(config):
    """Channels of the rotated vector: ROT_N, where 0 means 16,384."""
    return config.rot_n or 16384


def pass_width(setting):
    k, m, blocks = setting
    return blocks * (m << k)


def rotation_problem(config, length):
    """Why decode refuses a ROTATE of this length under these settings, or None."""
    n = rotation_n(config)
    upper = pass_width(config.rot_upper)
    lower = pass_width(config.rot_lower)
    if length != n:
        return f"length {length} differs from ROT_N {n}"
    if n % 64:
        return f"n = {n} is not a multiple of 64"
    if upper > n or lower > n:
        return f"pass of {max(upper, lower)} channels outside n = {n}"
    if upper + lower < n:
        return f"passes of {upper} and {lower} channels leave part of n = {n} unrotated"
    return None


def rotate_int(values, config):
    """values [8, n] FP32; returns the rotated FP32 vector before quantization."""
    out = values.astype(np.float32).copy()
    n = out.shape[1]
    for (k, m, blocks), rows, upper in ((config.rot_upper, config.hmat_upper, True),
                                        (config.rot_lower, config.hmat_lower, False)):
        if blocks == 0:
            continue
        width = blocks * (m << k)
        span = slice(0, width) if upper else slice(n - width, n)
        out[:, span] = _pass_int(out[:, span], k, m, hmat(rows, m))
    return out


def rotate_float64(values, config):
    out = values.astype(np.float64).copy()
    n = out.shape[1]
    for (k, m, blocks), rows, upper in ((config.rot_upper, config.hmat_upper, True),
                                        (config.rot_lower, config.hmat_lower, False)):
        if blocks == 0:
            continue
        b = m << k
        width = blocks * b
        matrix = np.kron(hmat(rows, m), hadamard(1 << k)).astype(np.float64) / math.sqrt(b)
        span = slice(0, width) if upper else slice(n - width, n)
        part = out[:, span].reshape(out.shape[0], blocks, b)
        out[:, span] = (part @ matrix.T).reshape(out.shape[0], width)
    return out
