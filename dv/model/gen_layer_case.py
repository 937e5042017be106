#!/usr/bin/env python3
"""Writes the layer cases of the rate tests: the target's verify layer or a draft layer."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fn_fp as fp  # noqa: E402
import fn_isa as isa  # noqa: E402
import fn_machine as fm  # noqa: E402
import fn_spec  # noqa: E402

N_OUT = 1024
K_IN = 4096
GROUP = 128
TOKENS = 8

PROGRAM = 0x1000_0000
ACTIVATIONS = 0x1001_0000
WEIGHTS = 0x1100_0000
OUTPUT = 0x1200_0000
HIST_BASE = 0x0800_0000
HIST_SIZE_LOG2 = 6

TB_ACT = 0
TB_ACT_SCALE = K_IN // 4
TB_OUT = 2048

CTX0 = 0x200
CTX1 = 0x400

# Draft layer: DLOAD and its MATMUL in context 1, with a target step that only hands over
DRAFT_N = 1024
DRAFT_K = 1024
DRAFT_PROGRAM = 0x1000_4000
TARGET_PROGRAM = 0x1000_8000
NMS_BASE = 0x0200_0000
DRAFT_SCALE = 0x2000


def step_program(stream_words):
    ld, cmp_ = 1 << isa.QUEUE_LD, 1 << isa.QUEUE_CMP
    st = 1 << isa.QUEUE_ST
    return [
        isa.encode("LOAD2D", signal=cmp_, base=0, offset=ACTIVATIONS, tb_addr=TB_ACT,
                   row_words=K_IN // 4 + 1, rows=1),
        isa.encode("WLOAD", base=0, offset=WEIGHTS, words=stream_words),
        isa.encode("MATMUL", wait=ld, signal=st, act_addr=TB_ACT, act_scale_addr=TB_ACT_SCALE,
                   dest_addr=TB_OUT, k=isa.size_imm(K_IN), n=isa.size_imm(N_OUT),
                   weight_src=isa.W_FROM_WB, weight_fmt=isa.FMT_INT4,
                   group_mode=isa.GROUP_128, scale_mode=isa.SCALE_STREAM,
                   out_mode=isa.OUT_TB),
        isa.encode("STORE2D", wait=cmp_, base=0, offset=OUTPUT, tb_addr=TB_OUT,
                   row_words=N_OUT, rows=1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


def draft_program(n_size, k_size, lanes, span_log2, codebook_offset):
    ld, cmp_ = 1 << isa.QUEUE_LD, 1 << isa.QUEUE_CMP
    st = 1 << isa.QUEUE_ST
    return [
        isa.encode("LOAD2D", signal=cmp_, base=0, offset=ACTIVATIONS, tb_addr=TB_ACT,
                   row_words=k_size // 4 + 1, rows=1),
        isa.encode("DLOAD", base=2, index_offset=0, codebook_offset=codebook_offset,
                   k=isa.size_imm(k_size), n=isa.size_imm(n_size), block_lanes=lanes,
                   block_span_log2=span_log2),
        isa.encode("MATMUL", wait=ld, signal=st, act_addr=TB_ACT,
                   act_scale_addr=TB_ACT + k_size // 4, dest_addr=TB_OUT, scale=DRAFT_SCALE,
                   k=isa.size_imm(k_size), n=isa.size_imm(n_size), weight_src=isa.W_FROM_DRAFT,
                   weight_fmt=isa.FMT_INT4, group_mode=isa.GROUP_128,
                   scale_mode=isa.SCALE_IMMEDIATE, out_mode=isa.OUT_TB),
        isa.encode("STORE2D", wait=cmp_, base=0, offset=OUTPUT, tb_addr=TB_OUT,
                   row_words=n_size, rows=1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


def handoff_program():
    return [isa.encode("HANDOFF", kind=0), isa.encode("END")]


def draft_matrix(rng, n_size, k_size, lanes, span_log2):
    """Random codebooks and indices in the NMS layout, and the weights they stand for."""
    span = 1 << span_log2
    tiles = -(-n_size // 128)
    blocks = -(-k_size // span)
    groups = 32 // lanes
    books = rng.integers(-8, 8, (tiles, blocks, groups, 256, 4))
    indices = rng.integers(0, 256, (tiles, k_size, 32)).astype(np.uint8)
    weights = np.zeros((tiles * 128, k_size), dtype=np.int64)
    for t in range(tiles):
        for k in range(k_size):
            for lane in range(32):
                entry = books[t, k // span, lane // lanes, indices[t, k, lane]]
                weights[t * 128 + 4 * lane:t * 128 + 4 * lane + 4, k] = entry
    nibbles = books & 0xF
    entries = (nibbles[..., 0] | nibbles[..., 1] << 4 | nibbles[..., 2] << 8 |
               nibbles[..., 3] << 12).astype("<u2")
    return weights[:n_size], indices.tobytes(), entries.tobytes(), tiles * blocks * groups


def draft_host_writes(programs, prompt_len):
    writes = []
    for bank, (base, words) in zip((CTX0, CTX1), programs):
        writes += [("W", bank + 0x000, base & 0xFFFF_FFFF), ("W", bank + 0x004, base >> 32),
                   ("W", bank + 0x008, words)]
    writes += [("W", CTX1 + 0x040, NMS_BASE & 0xFFFF_FFFF), ("W", CTX1 + 0x044, NMS_BASE >> 32)]
    for bank in (CTX0, CTX1):
        writes += [("W", bank + 0x00C, 1), ("P", bank + 0x00C, 1, 0)]
    writes += [("W", 0x00C, 0x11), ("W", 0x010, 2), ("W", 0x018, HIST_BASE),
               ("W", 0x01C, 0), ("W", 0x020, HIST_SIZE_LOG2), ("W", 0x024, prompt_len)]
    return writes


def draft_case(args):
    """Sequential run of PROMPT_LEN tokens and MAX_TOKENS 2 at depth 1: the draft runs its
    prompt step of every token and one step of one token, each a DLOAD and its MATMUL."""
    rng = np.random.default_rng(args.seed)
    n_size, k_size = DRAFT_N, DRAFT_K
    tokens = args.tokens
    weights, indices, books, blocks = draft_matrix(rng, n_size, k_size, args.lanes,
                                                   args.span_log2)
    codebook_offset = len(indices)
    act = rng.integers(-128, 128, (k_size, 8)).astype(np.int8)
    ascale = fp.fp32_to_fp16(rng.uniform(0.5, 2.0, 8).astype(np.float32) / 127)
    prompt = [int(t) for t in rng.integers(1, 4096, tokens)]

    code = draft_program(n_size, k_size, args.lanes, args.span_log2, codebook_offset)
    target_code = handoff_program()
    for program in (code, target_code):
        balance = isa.check_balance(program)
        assert all(value == 0 for row in balance for value in row), balance

    machine = fm.Machine()
    scale_word = np.zeros(16, dtype=np.uint16)
    scale_word[:8] = ascale
    machine.lpddr.write_block(DRAFT_PROGRAM, isa.program_bytes(code))
    machine.lpddr.write_block(TARGET_PROGRAM, isa.program_bytes(target_code))
    machine.lpddr.write_block(ACTIVATIONS, act.tobytes() + scale_word.tobytes())
    for index, token in enumerate(prompt):
        machine.lpddr.write_block(HIST_BASE + 4 * index, token.to_bytes(4, "little"))
    machine.nms.write_block(NMS_BASE, indices)
    machine.nms.write_block(NMS_BASE + codebook_offset, books)
    machine.config[1].bases[0] = NMS_BASE

    # The model's decompression against the weights the codebooks were drawn for
    decoded = fm.decode_draft(machine.nms, NMS_BASE, codebook_offset, k_size, n_size, args.lanes,
                              1 << args.span_log2)
    if not (decoded == weights).all():
        print("draft decompression differs from the drawn weights")
        return 1

    def target(step_tokens, position, floor):
        return [0] * len(step_tokens)

    def draft(step_tokens, position, floor):
        step = fm.Step(step_tokens, position, floor)
        return machine.run_step(1, code, step)[-1][:len(step_tokens)]

    run = fn_spec.Run(target, draft, prompt, mode=1, depth=1, max_tokens=2)
    history = run.run()
    draft_steps = [n for _, n, _ in run.steps[1]]
    assert draft_steps == [tokens, 1], draft_steps

    out = machine.read_rows(TB_OUT, n_size, isa.ELEM_FP32)
    reference = weights.astype(np.float64) @ act.astype(np.float64)
    reference *= float(fp.fp16_to_fp32(np.uint16(DRAFT_SCALE)))
    reference *= fp.fp16_to_fp32(ascale).astype(np.float64)[None, :]
    error = np.abs(out - reference).max() / np.abs(reference).max()
    if error > 1e-5:
        print(f"model output differs from float64 by {error:.2e}")
        return 1

    spans = [(DRAFT_PROGRAM, len(isa.program_bytes(code))),
             (TARGET_PROGRAM, len(isa.program_bytes(target_code))),
             (ACTIVATIONS, k_size * 8 + fm.WORD), (HIST_BASE, 4 << HIST_SIZE_LOG2)]
    os.makedirs(args.out, exist_ok=True)
    write_text(os.path.join(args.out, "lpddr.img"), machine.lpddr.image(fm.WORD, spans))
    write_text(os.path.join(args.out, "nms.img"), machine.nms.image(
        64, [(NMS_BASE, len(indices) + len(books))]))
    write_text(os.path.join(args.out, "out.img"), machine.lpddr.image(
        fm.WORD, [(OUTPUT, n_size * fm.WORD)]))
    record = fm.Memory()
    for index, token in enumerate(history):
        record.write_block(HIST_BASE + 4 * index, int(token).to_bytes(4, "little"))
    write_text(os.path.join(args.out, "history.img"),
               record.image(fm.WORD, [(HIST_BASE, 4 << HIST_SIZE_LOG2)]))
    programs = [(TARGET_PROGRAM, len(target_code)), (DRAFT_PROGRAM, len(code))]
    write_text(os.path.join(args.out, "host.txt"), "".join(
        " ".join([kind] + [f"{value:x}" for value in values]) + "\n"
        for kind, *values in draft_host_writes(programs, len(prompt))))
    steps = len(run.steps[0]) + len(run.steps[1])
    tiles = -(-n_size // 128)
    write_text(os.path.join(args.out, "expect.txt"),
               f"mode draft\ncommitted {run.committed}\ngenerated {run.generated}\n"
               f"steps {steps}\naccepted {run.accepted}\nrejected {run.rejected}\n"
               f"mac_cycles {len(draft_steps) * tiles * k_size}\n"
               f"draft_weights {n_size * k_size}\nblocks {blocks}\n"
               f"indices {NMS_BASE:x} {len(indices)}\n"
               f"codebooks {NMS_BASE + codebook_offset:x} {len(books)}\n"
               f"output {OUTPUT:x} {n_size * fm.WORD}\n"
               + "".join(f"draft_step {n}\n" for n in draft_steps))
    print(f"draft layer {n_size} x {k_size}, G = {args.lanes}, span 2^{args.span_log2}, "
          f"{blocks} codebooks, steps of {draft_steps} tokens, output max error against float64 "
          f"{error:.2e}, history {history}")
    return 0


def host_writes(program_words, prompt_len):
    writes = [("W", CTX0 + 0x000, PROGRAM & 0xFFFF_FFFF), ("W", CTX0 + 0x004, PROGRAM >> 32),
              ("W", CTX0 + 0x008, program_words), ("W", CTX0 + 0x00C, 1),
              ("P", CTX0 + 0x00C, 1, 0)]
    writes += [("W", 0x00C, 0x10), ("W", 0x010, 1), ("W", 0x018, HIST_BASE),
               ("W", 0x01C, 0), ("W", 0x020, HIST_SIZE_LOG2), ("W", 0x024, prompt_len)]
    return writes


def write_text(path, text):
    with open(path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--draft", action="store_true",
                        help="draft layer: DLOAD and MATMUL of 1,024 x 1,024 in context 1")
    parser.add_argument("--tokens", type=int, default=8,
                        help="prompt length, the token count of the draft's first step")
    parser.add_argument("--lanes", type=int, default=32, help="lookup lanes per block (G)")
    parser.add_argument("--span-log2", type=int, default=7, help="input channels per block")
    args = parser.parse_args()
    if args.draft:
        return draft_case(args)
    rng = np.random.default_rng(args.seed)

    # Operands
    weights = rng.integers(-8, 8, (N_OUT, K_IN))
    groups = K_IN // GROUP
    wscale = fp.fp32_to_fp16(rng.uniform(0.5, 2.0, (groups, N_OUT)).astype(np.float32) / 64)
    act = rng.integers(-128, 128, (K_IN, TOKENS)).astype(np.int8)
    ascale = fp.fp32_to_fp16(rng.uniform(0.5, 2.0, TOKENS).astype(np.float32) / 127)
    prompt = [int(t) for t in rng.integers(1, 4096, TOKENS)]

    stream = fm.weight_stream(weights, wscale, GROUP, isa.FMT_INT4)
    assert len(stream) % fm.WORD == 0
    stream_words = len(stream) // fm.WORD
    code = step_program(stream_words)
    balance = isa.check_balance(code)
    assert all(value == 0 for row in balance for value in row), balance

    machine = fm.Machine()
    scale_word = np.zeros(16, dtype=np.uint16)
    scale_word[:TOKENS] = ascale
    machine.lpddr.write_block(PROGRAM, isa.program_bytes(code))
    machine.lpddr.write_block(ACTIVATIONS, act.tobytes() + scale_word.tobytes())
    machine.lpddr.write_block(WEIGHTS, stream)
    for index, token in enumerate(prompt):
        machine.lpddr.write_block(HIST_BASE + 4 * index, token.to_bytes(4, "little"))
    spans = [(PROGRAM, len(isa.program_bytes(code))), (ACTIVATIONS, K_IN * TOKENS + fm.WORD),
             (WEIGHTS, len(stream)), (HIST_BASE, 4 << HIST_SIZE_LOG2)]
    os.makedirs(args.out, exist_ok=True)
    write_text(os.path.join(args.out, "lpddr.img"), machine.lpddr.image(fm.WORD, spans))

    def target(tokens, position, floor):
        step = fm.Step(tokens, position, floor)
        return machine.run_step(0, code, step)[-1][:len(tokens)]

    run = fn_spec.Run(target, None, prompt, mode=0, max_tokens=1)
    history = run.run()

    # The stream layout against a plain float64 product
    out = machine.read_rows(TB_OUT, N_OUT, isa.ELEM_FP32)
    dequant = weights.reshape(N_OUT, groups, GROUP) * \
        fp.fp16_to_fp32(wscale).T.astype(np.float64)[:, :, None]
    reference = dequant.reshape(N_OUT, K_IN) @ act.astype(np.float64)
    reference *= fp.fp16_to_fp32(ascale).astype(np.float64)[None, :]
    error = np.abs(out - reference).max() / np.abs(reference).max()
    if error > 1e-5:
        print(f"model output differs from float64 by {error:.2e}")
        return 1

    write_text(os.path.join(args.out, "out.img"), machine.lpddr.image(
        fm.WORD, [(OUTPUT, N_OUT * fm.WORD)]))
    record = fm.Memory()
    for index, token in enumerate(history):
        record.write_block(HIST_BASE + 4 * index, int(token).to_bytes(4, "little"))
    write_text(os.path.join(args.out, "history.img"),
               record.image(fm.WORD, [(HIST_BASE, 4 << HIST_SIZE_LOG2)]))
    write_text(os.path.join(args.out, "host.txt"), "".join(
        " ".join([kind] + [f"{value:x}" for value in values]) + "\n"
        for kind, *values in host_writes(len(code), len(prompt))))
    write_text(os.path.join(args.out, "expect.txt"),
               f"committed {run.committed}\ngenerated {run.generated}\nsteps 1\n"
               f"mac_cycles {-(-N_OUT // 128) * K_IN}\n"
               f"weights {WEIGHTS:x} {len(stream)}\noutput {OUTPUT:x} {N_OUT * fm.WORD}\n")
    print(f"stream {stream_words} words, output max error against float64 {error:.2e}, "
          f"history {history}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
