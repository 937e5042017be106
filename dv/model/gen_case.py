#!/usr/bin/env python3
"""Writes a decoding test case for the top-level testbench and checks it against float64."""
import argparse
import copy
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fn_decoder as fd  # noqa: E402
import fn_isa as isa  # noqa: E402
import fn_regs  # noqa: E402
import fn_sampling  # noqa: E402
import fn_spec  # noqa: E402

HIST_BASE = 0x0800_0000
HIST_SIZE_LOG2 = 10
SECOND_DRAFT_LPDDR = 0x5000_0000
SECOND_DRAFT_NMS = 0x0200_0000
TREE_SHAPE = 0x0B0
# BASE5 of the first draft, BASE5 and BASE6 of the second, with --draft-store
STORE_BASES = (0x6000_0000, 0x6100_0000, 0x6200_0000)
STEPS = 0x07C

# Run settings of stochastic mode: register and field mask
SAMPLING_REGISTERS = [("SAMPLE_CTRL", 0x1), ("SAMPLE_SEED_LO", 0xFFFF_FFFF),
                      ("SAMPLE_SEED_HI", 0xFFFF_FFFF), ("SAMPLE_INV_TEMP", 0xFFFF_FFFF)]

# A step streams about 10 MB of weights in some 200,000 cycles, and the run limit allows twice that
CYCLES_PER_STEP = 400_000

# TB regions checked at the END of every target step: name, rows, element type
TENSORS = [("x", "hidden", isa.ELEM_FP32), ("qkv", "qkv", isa.ELEM_FP32),
           ("k8", "hidden", isa.ELEM_INT8), ("v8", "hidden", isa.ELEM_INT8),
           ("scores", "window", isa.ELEM_FP32), ("p8", "window", isa.ELEM_INT8),
           ("attn", "hidden", isa.ELEM_FP32), ("aq", "hidden", "quantized"),
           ("o", "hidden", isa.ELEM_FP32), ("gu", "gu", isa.ELEM_FP32),
           ("h", "ffn", isa.ELEM_FP32), ("hq", "ffn", "quantized"),
           ("d", "hidden", isa.ELEM_FP32), ("xq", "hidden", "quantized")]

# Added for a rotated target: the FP16 input of ROTATE and the FP32 rows it leaves in work
ROTATED_TENSORS = [("h16", "ffn", isa.ELEM_FP16), ("work", "ffn", isa.ELEM_FP32)]


def context_config(layout):
    """Register writes of the layout's context bank, without ARM."""
    config = [
        (0x000, layout.program & 0xFFFF_FFFF), (0x004, layout.program >> 32),
        (0x008, len(layout.code)),
        (0x020, layout.kv_base & 0xFFFF_FFFF), (0x024, layout.kv_base >> 32),
        (0x028, layout.capacity_log2), (0x034, layout.tb_base), (0x038, layout.tb_limit),
    ]
    stream = layout.nms_base_register if layout.draft is not None \
        else layout.lpddr_base_register
    bases = [(2, stream), (3, layout.lpddr_base_register)]
    bases += [(number, value) for number, value in enumerate(layout.upper_bases, 4) if value]
    for number, value in bases:
        config += [(0x040 + 8 * (number - 2), value & 0xFFFF_FFFF),
                   (0x044 + 8 * (number - 2), value >> 32)]
    s = layout.model.shape
    if layout.model.rotated:
        config += [(0x090, s.ffn), (0x094, s.rot_k | (s.rot_m - 1) << 8 | 1 << 16),
                   (0x098, s.rot_k | (s.rot_m - 1) << 8)]
        config += [(0x100 + 4 * row, value) for row, value in
                   enumerate(fd.hmat_rows(layout.model.hmat))]
    return config


def shape_value(shape):
    return getattr(shape, "written", shape.register())


def host_writes(layouts, mode, depth, max_tokens, prompt_len, seed=0, hist_log2=HIST_SIZE_LOG2,
                settings=(), shape=None, draft_seed=None):
    writes = [("W", address, value) for _, address, value, _, _ in settings]
    for layout in layouts:
        bank = 0x200 if layout.ctx == 0 else 0x400
        config = context_config(layout)
        length = seed if layout.ctx == 0 or draft_seed is None else draft_seed
        if length:
            config.append((0x02C, length))
        writes += [("W", bank + offset, value) for offset, value in config]
        writes += [("W", bank + 0x00C, 1), ("P", bank + 0x00C, 1, 0)]
    if shape is not None:
        writes.append(("W", TREE_SHAPE, shape_value(shape)))
    writes += [("W", 0x00C, mode | depth << 4), ("W", 0x010, max_tokens),
               ("W", 0x018, HIST_BASE), ("W", 0x01C, 0), ("W", 0x020, hist_log2),
               ("W", 0x024, prompt_len)]
    return writes


def masked_word(data, mask):
    """One check line: 32 data bytes and their byte mask, most significant byte first."""
    value = bytes(data)[::-1].hex()
    bits = sum(1 << index for index, used in enumerate(mask) if used)
    return f"{value} {bits:08x}"


def row_bytes(rows, elem, lanes):
    """Word offsets and byte masks covering rows 0 to rows - 1 of lanes 0 to lanes - 1."""
    size = {isa.ELEM_FP32: 4, isa.ELEM_FP16: 2, isa.ELEM_INT8: 1}[elem]
    per_word = 32 // (8 * size)
    masks = {}
    for row in range(rows):
        mask = masks.setdefault(row // per_word, [False] * 32)
        start = (row % per_word) * 8 * size
        for lane in range(lanes):
            mask[start + lane * size:start + (lane + 1) * size] = [True] * size
    return sorted(masks.items())


def tensor_lines(machine, layout, step, window):
    s = layout.model.shape
    sizes = {"hidden": s.hidden, "qkv": 3 * s.hidden, "gu": 2 * s.ffn_slice, "ffn": s.ffn,
             "window": window}
    lines = []
    for name, size, elem in TENSORS + (ROTATED_TENSORS if layout.model.rotated else []):
        rows = sizes[size]
        base = layout.tb[name]
        words = row_bytes(rows, isa.ELEM_INT8 if elem == "quantized" else elem, step.n)
        if elem == "quantized":
            words.append((-(-rows // 4), [byte < 2 * step.n for byte in range(32)]))
        for offset, mask in words:
            data = machine.words(base + offset, 1)
            lines.append(f"{name} {base + offset:x} {masked_word(data, mask)}")
    return lines


def kv_lines(machine, layout, committed):
    """Bytes of every ring slot that holds one of the last C committed positions."""
    s = layout.model.shape
    capacity = layout.capacity
    positions = range(max(0, committed - capacity), committed)
    slots = sorted(p % capacity for p in positions)
    lines = []
    for layer in range(s.layers):
        for head in range(s.heads):
            keys = layout.kv_base + layout.ring(layer, head, 0)
            values = layout.kv_base + layout.ring(layer, head, 1)
            wanted = set()
            for channel in range(s.head_dim):
                wanted.update(keys + channel * capacity + slot for slot in slots)
            for slot in slots:
                wanted.update(range(values + slot * s.head_dim, values + (slot + 1) * s.head_dim))
            for word in sorted({address & ~31 for address in wanted}):
                data = machine.lpddr.read(word, 32)
                mask = [word + byte in wanted for byte in range(32)]
                lines.append(f"{word:x} {masked_word(data, mask)}")
    return lines


def monitor_lines(layouts):
    """Tables and KV rings of each model, for the testbench's port monitor."""
    lines = []
    for number, layout in enumerate(layouts):
        s = layout.model.shape
        lines.append(f"model {number} {layout.ctx} {layout.gammas:x} "
                     f"{(s.layers + 1) * s.hidden * 4} {layout.rope:x} "
                     f"{int(math.log2(s.head_dim * 4))} {layout.embedding:x} "
                     f"{int(math.log2(s.hidden * 4))} {s.vocab} {layout.capacity} {s.head_dim}")
        for layer in range(s.layers):
            for head in range(s.heads):
                for kind in (0, 1):
                    base = layout.kv_base + layout.ring(layer, head, kind)
                    lines.append(f"ring {number} {kind} {base:x}")
    return lines


def draft_lines(machine, layouts, tokens):
    """What each draft model gives when it runs over the token stream from position 0 with
    floor 0: its greedy next token after every position, and the bytes its KV rings hold for
    every position. A draft step whose inputs all come from the committed history must match."""
    saved = copy.deepcopy(machine.config[1])
    lines = []
    for number, layout in enumerate(layouts[1:], 1):
        fd.configure(machine, layout)
        function = fd.step_function(machine, layout)
        outputs = []
        for start in range(0, len(tokens), 8):
            outputs += [int(t) for t in function(tokens[start:start + 8], start, 0)]
        lines += [f"next {number} {position} {token}" for position, token in enumerate(outputs)]
        lines += [f"kv {number} {line}" for line in kv_lines(machine, layout, len(tokens))]
    machine.config[1] = saved
    return lines


def second_draft(machine, target_layout, kind, seed, capacity_log2, rotated, rope_rows):
    """A draft of the other kind in its own LPDDR, NMS and KV areas, for model switches."""
    target = target_layout.model
    if kind == "vq":
        model = target
        weights = fd.perturbed_copy(target, 0.0, seed)
    elif kind == "coarse":
        model = target
        weights = fd.coarse_copy(target, fd.COARSE_ENTRIES, seed)
    else:
        shape = target.shape
        model = fd.Model(fd.Shape(shape.hidden, shape.layers, shape.ffn, shape.heads,
                                  shape.head_dim, shape.vocab, shape.rot_k, shape.rot_m),
                         seed, rotated=rotated)
        model.k_scale = target.k_scale
        model.v_scale = target.v_scale
        fd.calibrate(model, list(range(1, 17)), 1 << capacity_log2)
        weights = fd.perturbed_copy(model, 0.0, seed)
    layout = fd.Layout(model, 1, SECOND_DRAFT_LPDDR, SECOND_DRAFT_NMS, 16384, capacity_log2,
                       draft=weights)
    layout.lpddr_base_register = layout.program
    layout.nms_base_register = SECOND_DRAFT_NMS
    fd.write_model(machine, layout, rope_rows)
    layout.code = fd.step_program(layout)
    machine.lpddr.write_block(layout.program, isa.program_bytes(layout.code))
    return layout


def insert_bad_vector(machine, layout):
    """Puts a SCALE of the hidden rows, with no masks, behind the first MATMUL of the program.
    Its dest starts eight words below TB_WIN_LIMIT, so only its first rows lie in the window.
    Returns the instruction's index."""
    code = layout.code
    index = next(i for i, word in enumerate(code) if isa.decode(word)["name"] == "MATMUL") + 1
    hidden = layout.model.shape.hidden
    code.insert(index, isa.encode("VECTOR", func=isa.VEC_FUNCS["SCALE"], src_a=layout.tb["x"],
                                  dest=layout.tb_limit - 8, length=isa.size_imm(hidden),
                                  imm=fd.f32_bits(1.0)))
    machine.lpddr.write_block(layout.program, isa.program_bytes(code))
    return index


def draft_fault(machine, layout, prompt):
    """Cause and index of the fault of the draft's first prompt step in the model."""
    try:
        machine.run_step(layout.ctx, layout.code, fd.fm.Step(prompt[:8], 0, 0))
    except fd.fm.ModelFault as fault:
        return fault.cause, fault.index
    return 0, -1


def empty_draft(machine, layout):
    """A draft program of HANDOFF and END alone: no argmax runs, so every rank is channel 0."""
    layout.code = [isa.encode("HANDOFF", kind=0), isa.encode("END")]
    machine.lpddr.write_block(layout.program, isa.program_bytes(layout.code))


def add_store(machine, layout, number, bases):
    """Puts a STORE2D of one TB word to br[number] ahead of the draft program's HANDOFF, with
    BASE4 to BASE7 set from bases. It waits on nothing, so only its address is of use."""
    layout.upper_bases = list(bases)
    code = layout.code
    index = code.index(isa.encode("HANDOFF", kind=0))
    code.insert(index, isa.encode("STORE2D", base=number, offset=0, tb_addr=layout.tb["x"],
                                  row_words=1, rows=1))
    machine.lpddr.write_block(layout.program, isa.program_bytes(code))


def steer_root(machine, layout, step, prompt, wanted):
    """Sets the target's LM row wanted to the signs of one token's embedding and picks the last
    prompt token so that the target gives wanted at the first tree's root, the first generated
    token's lane, and another token after wanted. Only a model without layers qualifies, whose
    token depends on its input alone."""
    model = layout.model
    s = model.shape
    if s.layers:
        raise SystemExit("--root-token needs --layers=0")

    def tokens():
        return [int(t) for start in range(0, s.vocab, 8)
                for t in step(list(range(start, start + 8)), 0, 0)]
    before = tokens()
    for last in range(1, s.vocab):
        root = before[last]
        if root == wanted:
            continue
        lm = model.lm["w"].copy()
        # Weights of 2 win at the root by a wide margin and seldom at other tokens
        lm[wanted] = np.where(model.embedding[root] * model.gammas[0] >= 0, 2, -2)
        model.lm = dict(model.lm, w=lm)
        scales = np.full((-(-s.hidden // 128), s.vocab), model.lm["scale"], dtype=np.uint16)
        machine.lpddr.write_block(layout.streams["lm"],
                                  fd.fm.weight_stream(lm, scales, 128, isa.FMT_INT4))
        after = tokens()
        if after[last] == root and after[root] == wanted and after[wanted] != wanted:
            prompt[-1] = last
            return root
    raise SystemExit(f"no prompt token leads to a root whose target token is {wanted}")


def fill_rings(machine, layouts, seed, rng):
    """Random INT8 entries in every ring slot of positions 0 to seed - 1, in place of the prompt
    steps that would have written them."""
    for layout in layouts:
        s = layout.model.shape
        capacity = layout.capacity
        for layer in range(s.layers):
            for head in range(s.heads):
                keys = layout.kv_base + layout.ring(layer, head, 0)
                values = layout.kv_base + layout.ring(layer, head, 1)
                entries = np.clip(np.rint(rng.standard_normal((s.head_dim, seed)) * 40), -127, 127)
                entries = entries.astype(np.int8)
                for channel in range(s.head_dim):
                    machine.lpddr.write_block(keys + channel * capacity, entries[channel].tobytes())
                entries = np.clip(np.rint(rng.standard_normal((seed, s.head_dim)) * 40), -127, 127)
                machine.lpddr.write_block(values, entries.astype(np.int8).tobytes())


SeededRun = fn_spec.Run


def inv_temp_bits(value):
    return int(np.float32(value).view(np.uint32))


def sampling_settings(args):
    """Run settings of stochastic mode as (name, offset, value, field mask, another legal value)
    in write order. The other value is for the testbench's writes while the run is active."""
    offsets = {name: offset for name, offset, _, _ in fn_regs.GLOBAL}
    values = {"SAMPLE_CTRL": 1, "SAMPLE_SEED_LO": args.sample_seed & 0xFFFF_FFFF,
              "SAMPLE_SEED_HI": args.sample_seed >> 32,
              "SAMPLE_INV_TEMP": inv_temp_bits(args.inv_temp)}
    others = {"SAMPLE_CTRL": 0, "SAMPLE_SEED_LO": ~values["SAMPLE_SEED_LO"],
              "SAMPLE_SEED_HI": ~values["SAMPLE_SEED_HI"],
              "SAMPLE_INV_TEMP": inv_temp_bits(args.inv_temp / 2)}
    return [(name, offsets[name], values[name] & mask, mask, others[name] & mask)
            for name, mask in SAMPLING_REGISTERS]


def coupling_figures(machine, target_only, draft_layout, prompt, seed, args, run):
    """Chance that the draft's sample equals the target's at each position of the target-only
    stream, from both models' logits, and for a sequential run the expected count of accepted
    drafts and its standard deviation. The stream runs a depth past MAX_TOKENS so that every
    verified position has its logits."""
    logits = {}
    inv_temp = np.float32(args.inv_temp)

    def target(tokens, position, floor):
        out = target_only(tokens, position, floor)
        for lane in range(len(tokens)):
            logits[position + lane] = machine.logits[0][:, lane].copy()
        return out
    stream = SeededRun(target, None, prompt, mode=0, max_tokens=args.tokens + args.depth,
                       seed=seed).run()
    saved = copy.deepcopy(machine.config[1])
    fd.configure(machine, draft_layout)
    draft = fd.step_function(machine, draft_layout)
    chance = {}
    for start in range(0, len(stream) - 1, 8):
        chunk = stream[start:min(start + 8, len(stream) - 1)]
        draft(chunk, start, 0)
        for lane in range(len(chunk)):
            position = start + lane
            if position >= len(prompt) - 1:
                chance[position] = fn_sampling.coupling_acceptance(
                    fn_sampling.softmax(logits[position], inv_temp),
                    fn_sampling.softmax(machine.logits[1][:, lane], inv_temp))
    machine.config[1] = saved
    generated = range(len(prompt) - 1, len(prompt) - 1 + args.tokens)
    figures = {"mean": float(np.mean([chance[p] for p in generated])),
               "positions": len(generated)}
    if run is not None:
        expected = variance = 0.0
        drafted = 0
        for position, count, _ in run.steps[0]:
            if position < len(prompt) or count < 2:
                continue
            survive = 1.0
            mean = square = 0.0
            for index in range(1, count):
                survive *= chance[position + index - 1]
                mean += survive
                square += (2 * index - 1) * survive
            expected += mean
            variance += square - mean * mean
            drafted += count - 1
        figures.update(expected=expected, spread=math.sqrt(max(variance, 0.0)), drafted=drafted)
    return figures


def tree_shape(text, seed):
    """A shape by name (chain, wide, deep, side, random), as a TREE_SHAPE value in hex, or as
    the parents of nodes 1 to n joined by dots (0.0.1)."""
    if text == "random":
        return fn_spec.random_shape(np.random.default_rng(seed))
    if text in fn_spec.SHAPES:
        return fn_spec.SHAPES[text]
    if text.startswith("0x"):
        shape = fn_spec.TreeShape.from_register(int(text, 16))
    else:
        shape = fn_spec.TreeShape([int(parent) for parent in text.split(".")])
    problem = shape.problem()
    if problem:
        raise SystemExit(f"tree shape {text}: {problem}")
    # A hex value is written as given, with whatever its fields above n hold
    shape.written = int(text, 16) if text.startswith("0x") else shape.register()
    return shape


def parse_changes(texts, args):
    """--change ROUND:KEY=VALUE[:KEY=VALUE] as the run model's changes, by round."""
    changes = {}
    for text in texts:
        fields = text.split(":")
        round_number = int(fields[0])
        if round_number < 1:
            raise SystemExit("--change: rounds count from 1")
        change = changes.setdefault(round_number, {})
        for field in fields[1:]:
            key, value = field.split("=")
            if key == "shape":
                change["shape"] = tree_shape(value, args.shape_seed + round_number)
            elif key in ("mode", "depth", "draft"):
                change[key] = int(value, 0)
            else:
                raise SystemExit(f"--change: unknown setting {key}")
        if not 0 <= change.get("mode", 0) <= 3 or not 1 <= change.get("depth", 1) <= 7:
            raise SystemExit(f"--change {text}: mode 0 to 3 and depth 1 to 7")
        if change.get("draft", 1) not in (1, 2) or ("draft" in change and
                                                      not args.second_draft):
            raise SystemExit("--change draft=N needs --second-draft and N of 1 or 2")
        if "draft" in change:
            change["draft"] -= 1
    return changes


def change_lines(run, changes):
    """changes.txt: for every round with a change, the point the testbench waits for and the
    register writes. "steps N" waits until STEPS reads N, which it holds for the whole target
    step of the round before. After adaptive parallel rounds, whose steps depend on timing,
    "generated N" waits until GENERATED is at least N instead."""
    lines = []
    settings = {"mode": run.initial_mode, "depth": run.initial_depth}
    for round_number in sorted(changes):
        if round_number not in run.round_marks:
            break
        steps, generated, timed = run.round_marks[round_number]
        lines.append(f"round {round_number} generated {generated}" if timed
                     else f"round {round_number} steps {steps}")
        change = changes[round_number]
        if "shape" in change:
            lines.append(f"W {TREE_SHAPE:x} {shape_value(change['shape']):x}")
        if "mode" in change or "depth" in change:
            settings.update({key: change[key] for key in ("mode", "depth") if key in change})
            lines.append(f"W 00c {settings['mode'] | settings['depth'] << 4:x}")
        if "draft" in change:
            lines.append(f"draft {change['draft'] + 1}")
    return lines


def launch_lines(run):
    """launches.txt: every step in launch order, with its region where it is not a chain."""
    lines = []
    for ctx, tokens, position, floor, region in run.launches:
        line = f"step {ctx} {position} {len(tokens)} {floor}"
        if region is not None:
            visible = "".join(f"{int(sum(int(bit) << j for j, bit in enumerate(row))):02x}"
                              for row in region.visible)
            line += (f" region {region.base} {''.join(str(v) for v in region.lane_offset)} "
                     f"{''.join(str(v) for v in region.slot_offset)} {visible} "
                     f"{region.packed():x}")
        lines.append(line + " tokens " + " ".join(str(token) for token in tokens))
    return lines


def shape_sizes(args):
    rot_k = (args.ffn // 28).bit_length() - 1
    if args.hidden % 64 or (28 << rot_k) != args.ffn:
        raise SystemExit("--hidden must be a multiple of 64 and --ffn 28 x 2^k")
    if args.ffn_slice and (args.ffn % args.ffn_slice or args.ffn_slice % 128):
        raise SystemExit("--ffn-slice must divide --ffn and be a multiple of 128")
    return {"hidden": args.hidden, "layers": args.layers, "ffn": args.ffn,
            "heads": args.hidden // 64, "rot_k": rot_k, "rot_m": 28, "ffn_slice": args.ffn_slice}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--mode", type=int, default=1)
    parser.add_argument("--depth", type=int, default=3)
    parser.add_argument("--tokens", type=int, default=6, help="MAX_TOKENS")
    parser.add_argument("--prompt", type=int, default=5)
    parser.add_argument("--draft", default="vq", choices=["vq", "random", "coarse", "none"],
                        help="none leaves context 1 unarmed, for target-only runs; coarse is "
                        "the target's VQ copy with half of each codebook's entries")
    parser.add_argument("--perturb", type=float, default=0.0)
    parser.add_argument("--vocab", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kv-cap-log2", type=int, default=7, help="KV_CAP_LOG2 of both contexts")
    parser.add_argument("--no-rotate", action="store_true",
                        help="target without ROTATE: QUANTIZE before the down projection and "
                        "its weights stored unrotated")
    parser.add_argument("--kv-seed", type=int, default=0,
                        help="KV_SEED_LEN of both contexts; the model fills the rings up to it")
    parser.add_argument("--draft-kv-seed", type=int,
                        help="KV_SEED_LEN written for the draft, which the model takes as at most "
                        "PROMPT_LEN - 1; that of --kv-seed by default")
    parser.add_argument("--kv-fill", default="model", choices=["model", "random"],
                        help="how the rings are filled up to KV_SEED_LEN: by the model's prompt "
                        "steps, or with random INT8 entries for seeds too long to run")
    parser.add_argument("--second-draft", action="store_true",
                        help="also write a draft of the other kind for model switches")
    parser.add_argument("--second-kind", choices=["vq", "random", "coarse"],
                        help="kind of the second draft instead of the other kind (vq for coarse)")
    parser.add_argument("--shape", default="deep",
                        help="TREE_SHAPE of mode 3: chain, wide, deep, side, random, a hex value "
                        "or parents joined by dots")
    parser.add_argument("--shape-seed", type=int, default=1,
                        help="seed of random shapes, plus the round for shapes of --change")
    parser.add_argument("--change", action="append", default=[],
                        metavar="ROUND:KEY=VALUE[:KEY=VALUE]",
                        help="settings from target step ROUND after the prompt on: mode, depth, "
                        "shape, draft (1 or 2, a switch of draft program)")
    parser.add_argument("--no-float", action="store_true", help="skip the float64 comparison")
    parser.add_argument("--no-spec-run", action="store_true",
                        help="run only target-only decoding in the model")
    parser.add_argument("--hidden", type=int, default=512, help="hidden size, 64 per head")
    parser.add_argument("--layers", type=int, default=4)
    parser.add_argument("--ffn", type=int, default=1792, help="FFN channels, 28 x 2^k")
    parser.add_argument("--ffn-slice", type=int, default=0,
                        help="FFN channels per gate and up matmul, all of them by default")
    parser.add_argument("--tb-split", type=int, default=16384,
                        help="TB word where the target's window ends and the draft's begins")
    parser.add_argument("--hist-log2", type=int, default=HIST_SIZE_LOG2,
                        help="HIST_SIZE_LOG2, raised to hold the prompt and the generated tokens")
    parser.add_argument("--draft-expect", action="store_true",
                        help="write draft.txt: each draft model's next tokens and KV bytes over "
                        "the target-only stream")
    parser.add_argument("--tensor-steps", type=int, default=-1,
                        help="target steps whose TB tensors are checked, all by default")
    parser.add_argument("--stochastic", action="store_true",
                        help="sample every token by the keyed Gumbel race instead of the argmax")
    parser.add_argument("--sample-seed", type=lambda text: int(text, 0),
                        default=0x5EED_0000_0000_0001, help="64-bit seed of the noise")
    parser.add_argument("--inv-temp", type=float, default=1.0,
                        help="1/T, rounded to FP32, of the stochastic race")
    parser.add_argument("--draft-program", default="decoder", choices=["decoder", "empty"],
                        help="empty gives the draft a program of HANDOFF and END, so every "
                        "tree node carries token 0")
    parser.add_argument("--draft-store", action="store_true",
                        help="the draft program stores one TB word to br5 at STORE_BASES[0], "
                        "the second draft's to br6 with its own BASE5 and BASE6")
    parser.add_argument("--root-token", type=int,
                        help="target's token at the first tree's root, set by the LM head and "
                        "the last prompt token (needs --layers=0)")
    parser.add_argument("--bad-vector", action="store_true",
                        help="put a VECTOR into the draft program whose dest starts inside the "
                        "draft's TB window and runs past it, so decode faults the draft")
    args = parser.parse_args()
    if args.draft == "none" and (args.mode != 0 or args.second_draft or args.bad_vector):
        raise SystemExit("--draft=none needs --mode=0 and no other draft")
    if not 0 < inv_temp_bits(args.inv_temp) >> 23 < 255:
        raise SystemExit("--inv-temp must be a positive normal FP32 number")
    while (1 << args.hist_log2) < args.prompt + args.tokens + 8:
        args.hist_log2 += 1

    changes = parse_changes(args.change, args)
    tree = args.mode == 3 or bool(changes)
    if tree and (args.no_spec_run or args.draft == "none"):
        raise SystemExit("tree mode and changes need a draft and the run of the chosen mode, "
                         "which gives COMMITTED")
    shape = tree_shape(args.shape, args.shape_seed) if tree else None
    rng = np.random.default_rng(args.seed)
    prompt = [int(t) for t in rng.integers(1, args.vocab, args.prompt)]
    machine, target_layout, draft_layout = fd.build_pair(
        target_seed=args.seed, draft_kind=args.draft, draft_seed=args.seed + 1, vocab=args.vocab,
        perturb=args.perturb, capacity_log2=args.kv_cap_log2, rotated=not args.no_rotate,
        rope_rows=args.prompt + args.tokens + 8, sizes=shape_sizes(args), tb_split=args.tb_split)
    bad_vector = insert_bad_vector(machine, draft_layout) if args.bad_vector else None
    if args.draft_program == "empty":
        empty_draft(machine, draft_layout)

    settings = sampling_settings(args) if args.stochastic else []
    if args.stochastic:
        machine.race = fd.sampling_race(args.sample_seed, inv_temp_bits(args.inv_temp))
    target_only = fd.step_function(machine, target_layout)
    checks = []
    if args.root_token is not None:
        root = steer_root(machine, target_layout, target_only, prompt, args.root_token)
        print(f"prompt {prompt}, root {root}, target's token at the root {args.root_token}")

    def target(tokens, position, floor, region=None, ranks=False):
        # Tensors are taken from the run of the chosen mode, whose target steps the RTL repeats
        out = target_only(tokens, position, floor, region, ranks)
        if recording and (args.tensor_steps < 0 or len(checks) < args.tensor_steps):
            step = fd.fm.Step(tokens, position, floor, region)
            start, end = machine.window(0, step)
            checks.append(tensor_lines(machine, target_layout, step, end - start))
        return out
    draft = fd.step_function(machine, draft_layout) if draft_layout else None

    layouts = [layout for layout in (target_layout, draft_layout) if layout]
    if args.second_draft:
        layouts.append(second_draft(machine, target_layout,
                                    args.second_kind or ("random" if args.draft == "vq" else "vq"),
                                    args.seed + 2, args.kv_cap_log2, not args.no_rotate,
                                    args.prompt + args.tokens + 8))
    if args.draft_store:
        add_store(machine, layouts[1], 5, [0, STORE_BASES[0], 0, 0])
        if args.second_draft:
            add_store(machine, layouts[2], 6, [0, STORE_BASES[1], STORE_BASES[2], 0])
        fd.configure(machine, layouts[1])
    drafts = None
    if any("draft" in change for change in changes.values()):
        drafts = [fd.step_function(machine, layout, own_config=True) for layout in layouts[1:]]
        draft = drafts[0]

    # Seeded rings hold what prompt steps up to the seed write, for both contexts
    seed = min(args.kv_seed, args.prompt - 1)
    draft_seed = seed if args.draft_kv_seed is None else min(args.draft_kv_seed, args.prompt - 1)
    if args.draft_kv_seed is not None and args.kv_fill == "random":
        raise SystemExit("--draft-kv-seed needs --kv-fill=model")
    recording = False
    if args.kv_fill == "random":
        fill_rings(machine, layouts, seed,
                   np.random.default_rng([args.seed, 1]))
    fills = ((target_only, seed), (draft, draft_seed)) if args.kv_fill == "model" else ()
    for function, length in fills:
        if function is None:
            continue
        for start in range(0, length, 8):
            function(prompt[start:min(start + 8, length)], start, 0)

    # The image holds the models and seeded rings before any run step
    os.makedirs(args.out, exist_ok=True)
    for index, token in enumerate(prompt):
        machine.lpddr.write_block(HIST_BASE + 4 * index, int(token).to_bytes(4, "little"))
    with open(os.path.join(args.out, "lpddr.img"), "w") as handle:
        handle.write(machine.lpddr.image(32))
    with open(os.path.join(args.out, "nms.img"), "w") as handle:
        handle.write(machine.nms.image(64))

    # A draft that faults at decode never drafts, so the run is target-only throughout
    recording = args.mode == 0 or args.bad_vector
    reference = SeededRun(target, None, prompt, mode=0, max_tokens=args.tokens, seed=seed)
    expected = reference.run()
    speculative = reference
    streamed = expected
    timed = args.mode == 2 or any(change.get("mode") == 2 for change in changes.values())
    if (args.mode != 0 or changes) and not args.no_spec_run:
        # Adaptive parallel steps depend on timing, so only sequential and tree runs are recorded
        recording = args.mode in (1, 3) and not timed
        speculative = SeededRun(target, draft, prompt, mode=args.mode, depth=args.depth,
                                max_tokens=args.tokens, seed=seed, draft_seed=draft_seed,
                                shape=shape, changes=changes,
                                drafts=drafts,
                                windows=[layout.capacity - 16 for layout in layouts[1:]])
        streamed = speculative.run()
    recording = False
    committed = speculative.committed if tree else len(streamed) - 1
    kv = kv_lines(machine, target_layout, committed) if not timed else []
    coupling = None
    if args.stochastic and draft is not None and not args.bad_vector:
        coupling = coupling_figures(machine, target_only, draft_layout, prompt, seed, args,
                                    speculative if args.mode == 1 else None)

    cache = {}
    float_tokens = list(prompt)
    if not args.no_float:
        last = fd.reference_step(target_layout.model, cache, prompt, 0,
                                 target_layout.capacity)[-1]
        float_tokens.append(last)
    while not args.no_float and len(float_tokens) - len(prompt) < args.tokens:
        position = len(float_tokens) - 1
        float_tokens.append(fd.reference_step(target_layout.model, cache,
                                              [float_tokens[-1]], position,
                                              target_layout.capacity)[0])
    generated = expected[len(prompt):]
    agree = sum(a == b for a, b in zip(generated, float_tokens[len(prompt):]))
    print(f"target-only tokens {generated}")
    if not args.no_float:
        print(f"float64 tokens     {float_tokens[len(prompt):]}")
        print(f"agreement with float64: {agree} of {len(generated)}")
    print(f"speculative stream equals target-only: {streamed == expected}")
    print(f"accepted {speculative.accepted}, rejected {speculative.rejected}, "
          f"draft steps {len(speculative.steps[1])}, target steps {len(speculative.steps[0])}")
    drafted = speculative.accepted + speculative.rejected
    if drafted:
        print(f"acceptance rate {speculative.accepted / drafted:.3f}")
    if tree:
        print(f"verifies {speculative.verifies}, trees {speculative.trees}, off-chain "
              f"{speculative.offchain}, pending lanes {speculative.pending_lanes}, trimmed "
              f"{speculative.trimmed}, pending at the end {speculative.pending}, accepted "
              f"below the draft's best {speculative.lower_ranks}")
    if coupling:
        print(f"coupling of target and draft samples: {coupling['mean']:.4f} a token over "
              f"{coupling['positions']} positions")
        if "expected" in coupling:
            print(f"expected acceptance of this run {coupling['expected']:.3f} of "
                  f"{coupling['drafted']} drafts, standard deviation {coupling['spread']:.3f}")

    with open(os.path.join(args.out, "host.txt"), "w") as handle:
        for write in host_writes(layouts[:2], args.mode, args.depth,
                                 args.tokens, len(prompt), seed, args.hist_log2, settings, shape,
                                 args.draft_kv_seed):
            handle.write(" ".join(write[:1] + tuple(f"{v:x}" for v in write[1:])) + "\n")
    with open(os.path.join(args.out, "monitor.txt"), "w") as handle:
        handle.write(f"hist {HIST_BASE:x} {args.hist_log2}\nprompt {len(prompt)}\n")
        handle.write(f"seed 0 {seed}\nseed 1 {draft_seed}\n")
        handle.writelines(f"{line}\n" for line in monitor_lines(layouts))
    with open(os.path.join(args.out, "regions.txt"), "w") as handle:
        s = target_layout.model.shape
        first = min(target_layout.streams.values())
        handle.write(f"streams {first:x} {target_layout.kv_base:x}\n")
        lm_words = fd.Layout._stream_words(target_layout.model.lm)
        handle.write(f"lm {target_layout.streams['lm']:x} "
                     f"{target_layout.streams['lm'] + 32 * lm_words:x}\n")
        handle.write(f"shape {s.layers} {s.heads}\n")
        for number, layout in enumerate(layouts):
            handle.write(f"kv {number} {layout.kv_base:x} {layout.end:x}\n")
            if layout.draft is not None:
                handle.write(f"nms {number} {min(layout.nms.values()):x} "
                             f"{layout.nms_base_register + 0x0100_0000:x}\n")
                for layer in range(s.layers):
                    handle.write(f"nms_wo {number} {layer} {layout.nms[(layer, 'wo')]:x} "
                                 f"{layout.nms[layout.gu_keys(layer)[0]]:x}\n")
    with open(os.path.join(args.out, "settings.txt"), "w") as handle:
        handle.writelines(f"{name} {address:x} {value:x} {mask:x} {other:x}\n"
                          for name, address, value, mask, other in settings)
    for number, layout in enumerate(layouts[1:], 1):
        with open(os.path.join(args.out, f"draft{number}.txt"), "w") as handle:
            handle.writelines(f"{0x400 + offset:x} {value:x}\n"
                              for offset, value in context_config(layout))
    with open(os.path.join(args.out, "expect.txt"), "w") as handle:
        handle.write(f"committed {committed}\ngenerated {len(expected) - len(prompt)}\n")
        handle.write(f"depth {args.depth}\nhist {HIST_BASE:x} {args.hist_log2}\n")
        steps = len(speculative.steps[0]) + len(speculative.steps[1])
        handle.write(f"cycles {CYCLES_PER_STEP * (steps + 1)}\n")
        handle.write(f"mode {args.mode}\n")
        if args.stochastic:
            handle.write(f"sampling {args.sample_seed:x} {inv_temp_bits(args.inv_temp):x}\n")
        if coupling:
            handle.write(f"coupling {coupling['mean']:.6f} {coupling['positions']}\n")
            if "expected" in coupling:
                handle.write(f"coupling_run {coupling['expected']:.6f} {coupling['spread']:.6f} "
                             f"{coupling['drafted']}\n")
        if tree:
            handle.write(f"shape {shape.register():x}\nverifies {speculative.verifies}\n"
                         f"trees {speculative.trees}\noffchain {speculative.offchain}\n"
                         f"pending {speculative.pending_lanes}\n"
                         f"pending_end {speculative.pending}\ntrimmed {speculative.trimmed}\n")
        # Counts of adaptive parallel runs depend on timing
        if not timed:
            handle.write(f"accepted {speculative.accepted}\nrejected {speculative.rejected}\n"
                         f"squashes {speculative.squashes}\nsteps {steps}\n")
        if bad_vector is not None:
            cause, index = draft_fault(machine, draft_layout, prompt)
            assert (cause, index) == (4, bad_vector), (cause, index)
            print(f"draft faults with cause {cause} at instruction {index}")
            handle.write(f"fault 1 {cause} {index}\n")
        if args.draft_kv_seed is not None:
            handle.write(f"start_kv 0 {seed}\nstart_kv 1 {draft_seed}\n")
            if speculative.steps[1]:
                position, count, _ = speculative.steps[1][0]
                handle.write(f"first_draft {position} {count}\n")
        for token in expected:
            handle.write(f"token {token}\n")
        s = target_layout.model.shape
        for layer in range(s.layers):
            for head in range(s.heads):
                base = target_layout.kv_base + target_layout.ring(layer, head, 1)
                handle.write(f"vring 0 {base:x} {target_layout.capacity} {s.head_dim}\n")
    with open(os.path.join(args.out, "tensors.txt"), "w") as handle:
        for number, lines in enumerate(checks):
            handle.writelines(f"{number} {line}\n" for line in lines)
    with open(os.path.join(args.out, "kv.txt"), "w") as handle:
        handle.writelines(f"{line}\n" for line in kv)
    if changes:
        with open(os.path.join(args.out, "changes.txt"), "w") as handle:
            handle.writelines(f"{line}\n" for line in change_lines(speculative, changes))
    if tree:
        with open(os.path.join(args.out, "launches.txt"), "w") as handle:
            handle.writelines(f"{line}\n" for line in launch_lines(speculative))
    if args.draft_expect:
        with open(os.path.join(args.out, "draft.txt"), "w") as handle:
            handle.writelines(f"{line}\n" for line in draft_lines(machine, layouts, expected))
    history = fd.fm.Memory()
    for index, token in enumerate(expected):
        history.write_block(HIST_BASE + 4 * index, int(token).to_bytes(4, "little"))
    with open(os.path.join(args.out, "history.img"), "w") as handle:
        handle.write(history.image(32, [(HIST_BASE, 4 * len(expected))]))
    with open(os.path.join(args.out, "generated"), "w") as handle:
        handle.write(f"generated by dv/model/gen_case.py {' '.join(sys.argv[1:])}\n")
    return 0 if streamed == expected else 1


if __name__ == "__main__":
    sys.exit(main())
