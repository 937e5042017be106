"""Instruction encoding of the step programs (128 bits, operands by the fn_pkg structs)."""

OPERAND_BITS = 114
QUEUE_LD, QUEUE_DWL, QUEUE_CMP, QUEUE_ST = 0, 1, 2, 3

OPCODES = {
    "NOP": 0x00, "END": 0x01, "LOOP": 0x02, "ENDLOOP": 0x03, "BASESET": 0x04,
    "BASEADD": 0x05, "LAYER": 0x06, "LOAD2D": 0x10, "GATHER": 0x11, "WLOAD": 0x12,
    "KVLOAD": 0x13, "DLOAD": 0x18, "NMSCOPY": 0x19, "MATMUL": 0x20, "VECTOR": 0x21,
    "ROTATE": 0x22, "HANDOFF": 0x23, "STORE2D": 0x30, "KVAPPEND": 0x31,
}
NAMES = {code: name for name, code in OPCODES.items()}

QUEUE_OF = {"LOAD2D": QUEUE_LD, "GATHER": QUEUE_LD, "WLOAD": QUEUE_LD, "KVLOAD": QUEUE_LD,
            "DLOAD": QUEUE_DWL, "NMSCOPY": QUEUE_DWL, "MATMUL": QUEUE_CMP, "VECTOR": QUEUE_CMP,
            "ROTATE": QUEUE_CMP, "HANDOFF": QUEUE_CMP, "STORE2D": QUEUE_ST, "KVAPPEND": QUEUE_ST}

SIZE = [("indirect", 1), ("value", 18)]

# Operand fields, most significant first, without the leading reserved bits
FIELDS = {
    "LOOP": [("level", 1), ("reserved_level", 2), ("count", 16)],
    "ENDLOOP": [("level", 1), ("reserved_level", 2), ("count", 16)],
    "BASESET": [("dest", 4), ("value", 40)],
    "BASEADD": [("dest", 4), ("source", 4), ("increment", 40)],
    "LOAD2D": [("base", 4), ("offset", 32), ("tb_addr", 15), ("row_words", 12), ("rows", 12),
               ("ext_stride", 24), ("tb_stride", 15)],
    "GATHER": [("base", 4), ("offset", 32), ("tb_addr", 15), ("row_words", 12),
               ("tb_stride", 15), ("index", 1), ("pitch_log2", 5)],
    "WLOAD": [("base", 4), ("offset", 32), ("words", 24)],
    "KVLOAD": [("base", 4), ("offset", 32), ("kind", 1), ("head_dim", 8)],
    "KVAPPEND": [("base", 4), ("offset", 32), ("kind", 1), ("head_dim", 8), ("tb_addr", 15)],
    "DLOAD": [("base", 4), ("index_offset", 32), ("codebook_offset", 24), ("k", SIZE),
              ("n", SIZE), ("block_lanes", 6), ("block_span_log2", 5)],
    "NMSCOPY": [("base", 4), ("offset", 32), ("tb_addr", 15), ("words", 16)],
    "MATMUL": [("act_addr", 15), ("act_scale_addr", 15), ("dest_addr", 15), ("scale", 16),
               ("k", SIZE), ("n", SIZE), ("weight_src", 2), ("weight_fmt", 1),
               ("group_mode", 1), ("scale_mode", 2), ("out_mode", 2)],
    "VECTOR": [("func", 5), ("src_a", 15), ("src_b", 15), ("dest", 15), ("length", SIZE),
               ("imm", 32), ("elem", 2)],
    "ROTATE": [("src", 15), ("dest", 15), ("work", 15), ("length", SIZE)],
    "HANDOFF": [("kind", 2)],
    "NOP": [], "END": [], "LAYER": [],
}
FIELDS["STORE2D"] = FIELDS["LOAD2D"]

VEC_FUNCS = {"RMSNORM": 0, "ROPE": 1, "SWIGLU": 2, "SOFTMAX": 3, "ADD": 4, "QUANTIZE": 5,
             "REQUANT": 6, "TOFP16": 7, "TOFP32": 8, "TRANSPOSE": 9, "COPY": 10, "SCALE": 11}
ELEM_INT8, ELEM_FP16, ELEM_FP32 = 0, 1, 2
W_FROM_WB, W_FROM_KEYS, W_FROM_VALUES, W_FROM_DRAFT = 0, 1, 2, 3
FMT_INT4, FMT_INT8 = 0, 1
GROUP_128, GROUP_ALL_K = 0, 1
SCALE_STREAM, SCALE_TABLE, SCALE_IMMEDIATE = 0, 1, 2
OUT_TB, OUT_ARGMAX = 0, 1
SIZE_WINDOW, SIZE_TOKENS = 4, 5
KV_KEYS, KV_VALUES = 0, 1
GATHER_BY_TOKEN, GATHER_BY_POSITION = 0, 1


def size_imm(value):
    return {"indirect": 0, "value": value}


def size_ind(select):
    return {"indirect": 1, "value": select}


def _flat(fields):
    for name, width in fields:
        if isinstance(width, list):
            for sub, sub_width in width:
                yield (name, sub), sub_width
        else:
            yield (name, None), width


def encode(name, wait=0, signal=0, **operands):
    fields = list(_flat(FIELDS[name]))
    used = sum(width for _, width in fields)
    value = 0
    for (field, sub), width in fields:
        item = operands.get(field, 0)
        if sub is not None:
            item = item[sub] if isinstance(item, dict) else 0
        if item < 0 or item >= (1 << width):
            raise ValueError(f"{name}.{field} = {item} does not fit {width} bits")
        value = (value << width) | item
    assert used <= OPERAND_BITS
    return (OPCODES[name] << 122) | ((wait & 0xF) << 118) | ((signal & 0xF) << 114) | value


def decode(word):
    opcode = (word >> 122) & 0x3F
    name = NAMES.get(opcode)
    wait = (word >> 118) & 0xF
    signal = (word >> 114) & 0xF
    operand_bits = word & ((1 << OPERAND_BITS) - 1)
    if name is None:
        return {"name": None, "opcode": opcode, "wait": wait, "signal": signal}
    fields = list(_flat(FIELDS[name]))
    used = sum(width for _, width in fields)
    out = {"name": name, "opcode": opcode, "wait": wait, "signal": signal,
           "reserved": operand_bits >> used}
    shift = used
    for (field, sub), width in fields:
        shift -= width
        item = (operand_bits >> shift) & ((1 << width) - 1)
        if sub is None:
            out[field] = item
        else:
            out.setdefault(field, {})[sub] = item
    return out


def program_bytes(words):
    """Little-endian bytes of a program, two instructions to a 32-byte word."""
    data = bytearray()
    for word in words:
        data += word.to_bytes(16, "little")
    if len(data) % 32:
        data += bytes(32 - len(data) % 32)
    return bytes(data)


def check_balance(words):
    """Counts signals and waits per queue pair over one pass (loops unrolled)."""
    flat = unroll(words)
    balance = [[0] * 4 for _ in range(4)]
    for word in flat:
        ins = decode(word)
        name = ins["name"]
        if name not in QUEUE_OF:
            continue
        queue = QUEUE_OF[name]
        for parent in range(4):
            if ins["wait"] >> parent & 1:
                balance[parent][queue] -= 1
        for child in range(4):
            if ins["signal"] >> child & 1:
                balance[queue][child] += 1
    return balance


def unroll(words):
    out = []
    stack = []
    index = 0
    while index < len(words):
        ins = decode(words[index])
        if ins["name"] == "LOOP":
            stack.append([index, ins["count"]])
        elif ins["name"] == "ENDLOOP":
            stack[-1][1] -= 1
            if stack[-1][1] > 0:
                index = stack[-1][0]
            else:
                stack.pop()
        elif ins["name"] == "END":
            out.append(words[index])
            break
        else:
            out.append(words[index])
        index += 1
    return out
