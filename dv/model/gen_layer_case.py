#!/usr/bin/env python3
"""Writes the verify-layer case: one 8-token prompt step of a 1,024 x 4,096 W4 matmul."""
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
    args = parser.parse_args()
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
