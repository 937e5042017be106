#!/usr/bin/env python3
"""Writes the ROTATE cases of the top-level rotation testbench."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fn_decoder as fd  # noqa: E402
import fn_fp as fp  # noqa: E402
import fn_isa as isa  # noqa: E402
import fn_machine as fm  # noqa: E402
import fn_spec  # noqa: E402

WORD = fm.WORD
CTX_BANK = (0x200, 0x400)
HIST_BASE = 0x0800_0000
HIST_SIZE_LOG2 = 6
TARGET_DB = 70.0

# Memory
PROGRAM = (0x1000_0000, 0x1001_0000)
SOURCE = (0x1100_0000, 0x1180_0000)
GATE = (0x1200_0000, 0x1201_0000, 0x1202_0000)
OUTPUT = (0x1400_0000, 0x1401_0000, 0x1500_0000)
OUTPUT_WORK = 0x1480_0000
POSITION_PITCH_LOG2 = 12

# Scratchpad, target below 16,384 and draft above
TB_SOURCE = (0, 16384)
TB_GATE = (896, 16640)
TB_GATE2 = 904
TB_DEST = (1024, 16704)
TB_DEST2 = 1536
TB_WORK = (2048, 16896)
TB_TOKENS = 4096
TB_WINDOW = ((0, 16384), (16384, 32768))

N_MAX = 1792
N_DRAFT = 512

LD, CMP, ST = 1 << isa.QUEUE_LD, 1 << isa.QUEUE_CMP, 1 << isa.QUEUE_ST


# Settings

def paley_one(q):
    squares = {(i * i) % q for i in range(1, q)}
    chi = lambda a: 0 if a % q == 0 else (1 if a % q in squares else -1)
    core = np.zeros((q + 1, q + 1), dtype=np.int64)
    core[0, 1:] = 1
    core[1:, 0] = -1
    core[1:, 1:] = [[chi(j - i) for j in range(q)] for i in range(q)]
    return core + np.eye(q + 1, dtype=np.int64)


def order_matrix(m, rng):
    """A Hadamard matrix of order m with random row and column signs, or a random ±1 matrix
    of full rank where none exists."""
    if m & (m - 1) == 0:
        h = fm.hadamard(m)
    elif m == 28:
        h = fd.paley_hadamard_28()
    elif m % 4 == 0 and all((m - 1) % p for p in range(2, int(math.sqrt(m - 1)) + 1)):
        h = paley_one(m - 1)
    else:
        best = None
        for _ in range(200):
            h = rng.choice([-1, 1], (m, m))
            condition = np.linalg.cond(h.astype(np.float64))
            if best is None or condition < best[0]:
                best = (condition, h)
        return best[1]
    assert (h @ h.T == m * np.eye(m)).all()
    return h * rng.choice([-1, 1], m)[:, None] * rng.choice([-1, 1], m)[None, :]


class Settings:
    def __init__(self, n, upper, lower, rng):
        self.n = n
        self.upper = upper
        self.lower = lower
        self.hmat = [fd.hmat_rows(order_matrix(m, rng)) + [0] * (32 - m)
                     for _, m, _ in (upper, lower)]

    def config(self, config):
        config.rot_n = self.n % 16384
        config.rot_upper = self.upper
        config.rot_lower = self.lower
        config.hmat_upper, config.hmat_lower = self.hmat
        config.layer_sizes = [self.n, 1, 1, 1]

    def writes(self, ctx):
        bank = CTX_BANK[ctx]
        field = lambda k, m, blocks: k | (m - 1) << 8 | blocks << 16
        out = [(bank + 0x010, self.n), (bank + 0x090, self.n % 16384),
               (bank + 0x094, field(*self.upper)), (bank + 0x098, field(*self.lower))]
        out += [(bank + 0x100 + 4 * row, value) for row, value in enumerate(self.hmat[0])]
        out += [(bank + 0x180 + 4 * row, value) for row, value in enumerate(self.hmat[1])]
        return out

    def __str__(self):
        width = lambda k, m, blocks: blocks * (m << k)
        overlap = width(*self.upper) + width(*self.lower) - self.n
        return f"n {self.n} upper {self.upper} lower {self.lower} overlap {overlap}"


# Inputs

FP16_MAX = 0x7BFF


def token_rows(rng, n, kind):
    """FP16 bits of one token's vector of n channels."""
    if kind == 0:
        return fp.fp32_to_fp16(rng.standard_normal(n).astype(np.float32))
    if kind == 1:
        heavy = rng.standard_t(2, n) * np.where(rng.random(n) < 0.01, 300.0, 1.0)
        return fp.fp32_to_fp16(np.clip(heavy, -6e4, 6e4).astype(np.float32))
    if kind == 2:
        return np.zeros(n, dtype=np.uint16)
    if kind == 3:
        return (rng.integers(1, 0x400, n) | (rng.integers(0, 2, n) << 15)).astype(np.uint16)
    if kind == 4:
        return (FP16_MAX | (rng.integers(0, 2, n) << 15)).astype(np.uint16)
    if kind == 5:
        bits = np.where(rng.random(n) < 0.5, FP16_MAX, rng.integers(1, 0x400, n))
        return (bits | (rng.integers(0, 2, n) << 15)).astype(np.uint16)
    if kind == 6:
        bits = np.zeros(n, dtype=np.uint16)
        bits[rng.integers(0, n)] = fp.fp32_to_fp16(np.float32(rng.uniform(-100, 100)))
        return bits
    bits = fp.fp32_to_fp16((rng.standard_normal(n) * 8).astype(np.float32))
    bits[:n // 2] = 0
    return bits


def channel_rows(rng, n):
    """[n, 8] FP16 bits, one kind of token per lane."""
    return np.stack([token_rows(rng, n, kind) for kind in range(8)], axis=1)


# Programs

def store(tb_addr, ext, words, wait=CMP):
    return isa.encode("STORE2D", wait=wait, base=0, offset=ext, tb_addr=tb_addr,
                      row_words=words, rows=1)


def overlap_program(n, work):
    code = [
        isa.encode("GATHER", signal=CMP, base=0, offset=SOURCE[0], tb_addr=TB_TOKENS,
                   row_words=n // 16, tb_stride=n // 16, index=isa.GATHER_BY_POSITION,
                   pitch_log2=POSITION_PITCH_LOG2),
        isa.encode("VECTOR", wait=LD, func=isa.VEC_FUNCS["TRANSPOSE"], src_a=TB_TOKENS,
                   dest=TB_SOURCE[0], length=isa.size_imm(n), imm=0, elem=isa.ELEM_FP16),
        isa.encode("ROTATE", signal=ST, src=TB_SOURCE[0], dest=TB_DEST[0], work=TB_WORK[0],
                   length=isa.size_imm(n)),
        store(TB_DEST[0], OUTPUT[0], n // 4 + 1),
    ]
    if work:
        code.append(store(TB_WORK[0], OUTPUT_WORK, n, wait=0))
    return code + [isa.encode("HANDOFF", kind=0), isa.encode("END")]


# Free TB words of the target's window that a DMA load fills while ROTATE runs, its source, and
# where the last words of it are stored back for the check
TB_BUSY = 5120
BUSY_WORDS = 2048
BUSY_ROWS = 5
BUSY_SOURCE = 0x1300_0000
BUSY_OUTPUT = 0x1410_0000
BUSY_CHECKED = 256


def busy_program(n):
    """The overlap program with a long LOAD2D behind the GATHER, which writes the TB banks that
    ROTATE writes while it runs, and a store of the last loaded words."""
    code = overlap_program(n, work=False)[:-2]
    code.insert(1, isa.encode("LOAD2D", signal=ST, base=0, offset=BUSY_SOURCE, tb_addr=TB_BUSY,
                              row_words=BUSY_WORDS, rows=BUSY_ROWS, ext_stride=BUSY_WORDS * WORD,
                              tb_stride=BUSY_WORDS))
    last = TB_BUSY + BUSY_WORDS * BUSY_ROWS - BUSY_CHECKED
    code.append(isa.encode("STORE2D", wait=LD, base=0, offset=BUSY_OUTPUT, tb_addr=last,
                           row_words=BUSY_CHECKED, rows=1))
    return code + [isa.encode("HANDOFF", kind=0), isa.encode("END")]


def full_size_program(n):
    """One ROTATE of n channel rows, moved in rows of 2,048 words (1,024 where n needs it)."""
    rows = 2048 if n % 8192 == 0 else 1024
    source, dest, work = 0, n // 2, n // 2 + n // 4 + 512
    return [
        isa.encode("LOAD2D", signal=CMP, base=0, offset=SOURCE[0], tb_addr=source,
                   row_words=rows, rows=n // 2 // rows, ext_stride=rows * WORD, tb_stride=rows),
        isa.encode("ROTATE", wait=LD, signal=ST, src=source, dest=dest, work=work,
                   length=isa.size_imm(n)),
        isa.encode("STORE2D", wait=CMP, base=0, offset=OUTPUT[0], tb_addr=dest, row_words=rows,
                   rows=n // 4 // rows + 1, ext_stride=rows * WORD, tb_stride=rows),
        isa.encode("STORE2D", base=0, offset=OUTPUT_WORK, tb_addr=work, row_words=rows,
                   rows=n // rows, ext_stride=rows * WORD, tb_stride=rows),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ], dest, work


def full_size_case(folder, rng, n=16384):
    """n = 16,384, written as ROT_N = 0, with passes of 12 blocks of 2^6 x 20 and 2 blocks of
    2^5 x 28 overlapping over channels 14,592 to 15,359. For the 8B FFN width of 14,336
    (2^9 x 28) the passes are 7 blocks of 2^6 x 28 and 3 blocks of 2^5 x 28, overlapping over
    channels 11,648 to 12,543."""
    if n == 16384:
        settings = Settings(n, (6, 20, 12), (5, 28, 2), rng)
    elif n == 14336:
        settings = Settings(n, (6, 28, 7), (5, 28, 3), rng)
    else:
        raise ValueError(f"no full-size settings for n = {n}")
    case = Case(folder)
    code, dest, work = full_size_program(n)
    case.load(0, code, settings, window=(0, 32768))
    prompt = [int(t) for t in rng.integers(1, 1000, 8)]
    case.run_settings(0, 1, 1, prompt)
    rows = channel_rows(rng, n)
    case.source(SOURCE[0], rows.tobytes())
    case.machine.run_step(0, code, fm.Step(prompt, 0, 0))
    case.quantized_check(0, dest, OUTPUT[0], n, 8)
    case.rows_check(0, work, OUTPUT_WORK, n, 8, isa.ELEM_FP32)
    x = fp.fp16_to_fp32(rows.T)
    model = fm.rotate_int(x, case.machine.config[0])
    assert (fp.bits(case.machine.read_rows(work, n, isa.ELEM_FP32).T) == fp.bits(model)).all()
    reference = fm.rotate_float64(x, case.machine.config[0])
    for channel in range(n):
        values = " ".join(f"{int(np.float64(v).view(np.uint64)):016x}"
                          for v in reference[:, channel])
        case.expect.append(f"ref 0 {OUTPUT_WORK + WORD * channel:x} ff {values}")
    live = np.any(x != 0, axis=1)
    worst = float(snr_db(reference[live], model[live]).min())
    print(f"{settings}: model {worst:.2f} dB")
    case.write(f"committed 8\ngenerated 1\nsteps 1\ncycles 600000\nsnr_min {TARGET_DB}\n")
    return 0 if worst >= TARGET_DB else 1


def arm_target_program():
    """Two ROTATEs of one step, with a read between them that the testbench can hold."""
    length = isa.size_ind(0)
    return [
        isa.encode("LOAD2D", base=0, offset=SOURCE[0], tb_addr=TB_SOURCE[0],
                   row_words=N_MAX // 2, rows=1),
        isa.encode("GATHER", signal=CMP, base=0, offset=GATE[0], tb_addr=TB_GATE[0],
                   row_words=1, tb_stride=1, index=isa.GATHER_BY_POSITION, pitch_log2=5),
        isa.encode("ROTATE", wait=LD, signal=ST | LD, src=TB_SOURCE[0], dest=TB_DEST[0],
                   work=TB_WORK[0], length=length),
        store(TB_DEST[0], OUTPUT[0], N_MAX // 4 + 1),
        isa.encode("GATHER", wait=CMP, signal=CMP, base=0, offset=GATE[1], tb_addr=TB_GATE2,
                   row_words=1, tb_stride=1, index=isa.GATHER_BY_POSITION, pitch_log2=5),
        isa.encode("ROTATE", wait=LD, signal=ST, src=TB_SOURCE[0], dest=TB_DEST2,
                   work=TB_WORK[0], length=length),
        store(TB_DEST2, OUTPUT[1], N_MAX // 4 + 1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


def draft_program():
    return [
        isa.encode("LOAD2D", base=0, offset=SOURCE[1], tb_addr=TB_SOURCE[1],
                   row_words=N_DRAFT // 2, rows=1),
        isa.encode("GATHER", signal=CMP, base=0, offset=GATE[2], tb_addr=TB_GATE[1],
                   row_words=1, tb_stride=1, index=isa.GATHER_BY_POSITION, pitch_log2=5),
        isa.encode("ROTATE", wait=LD, signal=ST, src=TB_SOURCE[1], dest=TB_DEST[1],
                   work=TB_WORK[1], length=isa.size_imm(N_DRAFT)),
        store(TB_DEST[1], OUTPUT[2], N_DRAFT // 4 + 1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


def fault_program(length):
    return [
        isa.encode("LOAD2D", signal=CMP, base=0, offset=SOURCE[0], tb_addr=TB_SOURCE[0],
                   row_words=N_MAX // 2, rows=1),
        isa.encode("NOP"),
        isa.encode("ROTATE", wait=LD, signal=ST, src=TB_SOURCE[0], dest=TB_DEST[0],
                   work=TB_WORK[0], length=isa.size_imm(length)),
        store(TB_DEST[0], OUTPUT[0], N_MAX // 4 + 1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


# Case files

class Case:
    def __init__(self, folder):
        self.folder = folder
        self.machine = fm.Machine()
        self.host = []
        self.expect = []
        self.phases = []
        self.spans = []

    def load(self, ctx, code, settings, window=None):
        window = window or TB_WINDOW[ctx]
        assert isa.check_balance(code) == [[0] * 4 for _ in range(4)]
        data = isa.program_bytes(code)
        self.machine.lpddr.write_block(PROGRAM[ctx], data)
        self.spans.append((PROGRAM[ctx], len(data)))
        bank = CTX_BANK[ctx]
        writes = [(bank + 0x000, PROGRAM[ctx]), (bank + 0x004, 0), (bank + 0x008, len(code)),
                  (bank + 0x034, window[0]), (bank + 0x038, window[1]),
                  (bank + 0x074, 0)]
        writes += settings.writes(ctx)
        self.host += [("W", addr, value) for addr, value in writes]
        self.host += [("W", bank + 0x00C, 1), ("P", bank + 0x00C, 1, 0)]
        settings.config(self.machine.config[ctx])
        self.machine.config[ctx].tb_win_base, self.machine.config[ctx].tb_win_limit = window

    def run_settings(self, mode, depth, max_tokens, prompt):
        self.host += [("W", 0x00C, mode | depth << 4), ("W", 0x010, max_tokens),
                      ("W", 0x018, HIST_BASE), ("W", 0x01C, 0), ("W", 0x020, HIST_SIZE_LOG2),
                      ("W", 0x024, len(prompt))]
        for index, token in enumerate(prompt):
            self.machine.lpddr.write_block(HIST_BASE + 4 * index, int(token).to_bytes(4, "little"))
        self.spans.append((HIST_BASE, 4 << HIST_SIZE_LOG2))

    def source(self, addr, data):
        data = bytes(data)
        self.machine.lpddr.write_block(addr, data)
        self.spans.append((addr, len(data)))

    def rows_check(self, step, tb_addr, ext, rows, lanes, elem):
        """Words of a stored TB region for the lanes below the step's token count."""
        size = {isa.ELEM_FP32: 4, isa.ELEM_INT8: 1}[elem]
        per_word = 32 // (8 * size)
        words = -(-rows // per_word)
        for word in range(words):
            mask = 0
            for slot in range(per_word):
                if word * per_word + slot < rows:
                    for lane in range(lanes):
                        for byte in range(size):
                            mask |= 1 << ((slot * 8 + lane) * size + byte)
            data = self.machine.words(tb_addr + word, 1).tobytes()
            self.expect.append(f"write {step} {ext + WORD * word:x} {data[::-1].hex()} {mask:08x}")

    def quantized_check(self, step, tb_addr, ext, n, lanes):
        self.rows_check(step, tb_addr, ext, n, lanes, isa.ELEM_INT8)
        data = self.machine.words(tb_addr + n // 4, 1).tobytes()
        mask = (1 << (2 * lanes)) - 1
        self.expect.append(f"write {step} {ext + WORD * (n // 4):x} {data[::-1].hex()} "
                           f"{mask:08x}")

    def write(self, mode_line):
        os.makedirs(self.folder, exist_ok=True)
        with open(os.path.join(self.folder, "lpddr.img"), "w") as handle:
            handle.write(self.machine.lpddr.image(WORD, self.spans))
        with open(os.path.join(self.folder, "host.txt"), "w") as handle:
            for kind, *values in self.host:
                handle.write(" ".join([kind] + [f"{value:x}" for value in values]) + "\n")
        with open(os.path.join(self.folder, "expect.txt"), "w") as handle:
            handle.write(mode_line)
            handle.writelines(f"{line}\n" for line in self.expect)
        with open(os.path.join(self.folder, "phases.txt"), "w") as handle:
            for lo, hi, next_lo, next_hi, writes, ctx in self.phases:
                handle.write(f"phase {lo:x} {hi:x} {next_lo:x} {next_hi:x} {ctx}\n")
                handle.writelines(f"W {addr:x} {value:x}\n" for addr, value in writes)
                handle.write("end\n")


def snr_db(reference, value):
    error = np.sum((reference - value.astype(np.float64)) ** 2, axis=1)
    signal = np.sum(reference ** 2, axis=1)
    return np.where(error == 0, np.inf, 10 * np.log10(signal / np.where(error == 0, 1, error)))


def overlap_case(folder, rng, settings, steps, work, busy=False):
    """Target-only prompt steps of eight tokens, each GATHERed by position and rotated."""
    n = settings.n
    case = Case(folder)
    code = busy_program(n) if busy else overlap_program(n, work)
    case.load(0, code, settings)
    prompt = [int(t) for t in rng.integers(1, 1000, 8 * steps)]
    case.run_settings(0, 1, 1, prompt)
    if busy:
        data = rng.integers(0, 256, BUSY_WORDS * BUSY_ROWS * WORD, dtype=np.uint8)
        case.source(BUSY_SOURCE, data.tobytes())
    tokens = {}
    for position in range(8 * steps):
        tokens[position] = token_rows(rng, n, position % 8)
        case.source(SOURCE[0] + (position << POSITION_PITCH_LOG2), tokens[position].tobytes())

    worst = [np.inf, None]
    count = [0]

    def target(ids, position, floor):
        step = fm.Step(ids, position, floor)
        out = case.machine.run_step(0, code, step)[-1][:len(ids)]
        number = count[0]
        count[0] += 1
        case.quantized_check(number, TB_DEST[0], OUTPUT[0], n, step.n)
        if busy:
            case.rows_check(number, TB_BUSY + BUSY_WORDS * BUSY_ROWS - BUSY_CHECKED, BUSY_OUTPUT,
                            BUSY_CHECKED, 8, isa.ELEM_FP32)
        rotated = case.machine.read_rows(TB_WORK[0], n, isa.ELEM_FP32) if work else None
        x = fp.fp16_to_fp32(np.stack([tokens[position + lane] for lane in range(8)]))
        model = fm.rotate_int(x, case.machine.config[0])
        reference = fm.rotate_float64(x, case.machine.config[0])
        if work:
            assert (fp.bits(rotated.T[:step.n]) == fp.bits(model[:step.n])).all()
            case.rows_check(number, TB_WORK[0], OUTPUT_WORK, n, step.n, isa.ELEM_FP32)
            for channel in range(n):
                values = " ".join(f"{int(np.float64(v).view(np.uint64)):016x}"
                                  for v in reference[:, channel])
                case.expect.append(f"ref {number} {OUTPUT_WORK + WORD * channel:x} "
                                   f"{(1 << step.n) - 1:02x} {values}")
        live = np.any(x[:step.n] != 0, axis=1)
        figures = snr_db(reference[:step.n][live], model[:step.n][live])
        if figures.size and figures.min() < worst[0]:
            worst[:] = [float(figures.min()), (number, int(np.argmin(figures)))]
        return out

    run = fn_spec.Run(target, None, prompt, mode=0, max_tokens=1)
    run.run()
    print(f"{settings}: model {worst[0]:.2f} dB at step and token {worst[1]}")
    if worst[0] < TARGET_DB:
        print(f"model below {TARGET_DB} dB")
        return 1
    case.write(f"committed {run.committed}\ngenerated {run.generated}\nsteps {count[0]}\n"
               f"cycles {400_000 * count[0]}\nsnr_min {TARGET_DB}\n")
    return 0


def arm_case(folder, rng, depth, max_tokens):
    """Sequential run with the target's settings re-armed while the draft runs and in mid-step."""
    settings = [Settings(1792, (6, 28, 1), (6, 28, 0), rng),
                Settings(1728, (3, 12, 14), (5, 20, 1), rng),
                Settings(1792, (4, 32, 3), (6, 4, 2), rng)]
    draft_settings = Settings(N_DRAFT, (5, 12, 1), (4, 20, 1), rng)
    case = Case(folder)
    target_code = arm_target_program()
    draft_code = draft_program()
    case.load(0, target_code, settings[0])
    case.load(1, draft_code, draft_settings)
    prompt = [int(t) for t in rng.integers(1, 1000, 8)]
    case.run_settings(1, depth, max_tokens, prompt)
    case.source(SOURCE[0], channel_rows(rng, N_MAX).tobytes())
    case.source(SOURCE[1], channel_rows(rng, N_DRAFT).tobytes())
    for base in GATE:
        case.source(base, bytes(32 * (max_tokens + 2 * len(prompt) + 8)))

    # A dry run finds the order of the launches. The first draft step after the first verify
    # and the fourth target step are the ones held.
    launches = []

    def dry_step(ctx):
        def run(ids, position, floor):
            launches.append((ctx, position))
            return [0] * len(ids)
        return run

    dry = fn_spec.Run(dry_step(0), dry_step(1), prompt, mode=1, depth=depth,
                      max_tokens=max_tokens)
    dry.run()
    targets = dry.steps[0]
    drafts = dry.steps[1]
    assert len(targets) >= 5, "the run needs five target steps"
    between = 1
    inside = 3
    def drafts_after(target_step):
        after = launches.index((0, targets[target_step][0]))
        found = [position for ctx, position in launches[after:] if ctx == 1]
        for position in found[:2]:
            assert sum(p <= position < p + count for p, count, _ in drafts) == 1
        return found

    gate = lambda base, position: (base + 32 * position, base + 32 * position + 32)
    held_draft, next_draft = drafts_after(between)[:2]
    held_target = targets[inside][0]
    case.phases.append(gate(GATE[2], held_draft) + gate(GATE[2], next_draft) +
                       (settings[1].writes(0), 0))
    case.phases.append(gate(GATE[1], held_target) + gate(GATE[2], drafts_after(inside)[0]) +
                       (settings[2].writes(0), 0))

    # Settings of each target step: the first arm is taken at target step 2, the mid-step arm
    # of step 3 at step 4
    schedule = [0] * (between + 1) + [1] * (inside - between) + \
        [2] * (len(targets) - inside - 1)
    count = {0: 0, 1: 0}

    def stepper(ctx, code):
        def run(ids, position, floor):
            number = count[ctx]
            count[ctx] += 1
            if ctx == 0:
                settings[schedule[number]].config(case.machine.config[0])
            step = fm.Step(ids, position, floor)
            out = case.machine.run_step(ctx, code, step)[-1][:len(ids)]
            if ctx == 0:
                n = settings[schedule[number]].n
                case.quantized_check(number, TB_DEST[0], OUTPUT[0], n, step.n)
                case.quantized_check(number, TB_DEST2, OUTPUT[1], n, step.n)
            else:
                case.quantized_check(number, TB_DEST[1], OUTPUT[2], N_DRAFT, step.n)
            return out
        return run

    run = fn_spec.Run(stepper(0, target_code), stepper(1, draft_code), prompt, mode=1,
                      depth=depth, max_tokens=max_tokens)
    run.run()
    assert run.steps == dry.steps
    print(f"target steps {len(targets)} with settings {schedule}, draft steps {len(drafts)}")
    print(f"held draft position {held_draft}, held target position {held_target}")
    for index, item in enumerate(settings):
        print(f"settings {index}: {item}")
    case.write(f"committed {run.committed}\ngenerated {run.generated}\n"
               f"steps {len(targets) + len(drafts)}\n"
               f"cycles {60_000 * (len(targets) + len(drafts)) + 200_000}\n")
    return 0


def unused_operand_program():
    """COPY leaves src_b unused at 0, below the context's TB window."""
    return [
        isa.encode("LOAD2D", signal=CMP, base=0, offset=SOURCE[0], tb_addr=TB_WORK[0],
                   row_words=N_MAX // 2, rows=1),
        isa.encode("VECTOR", wait=LD, func=isa.VEC_FUNCS["COPY"], src_a=TB_WORK[0], src_b=0,
                   dest=TB_TOKENS, length=isa.size_imm(N_MAX), elem=isa.ELEM_FP16),
        isa.encode("ROTATE", signal=ST, src=TB_TOKENS, dest=TB_DEST[0], work=TB_WORK[0],
                   length=isa.size_imm(N_MAX)),
        store(TB_DEST[0], OUTPUT[0], N_MAX // 4 + 1),
        isa.encode("HANDOFF", kind=0),
        isa.encode("END"),
    ]


FAULTS = [
    ("length above ROT_N", 1792, 1856, (6, 28, 1), (6, 28, 0)),
    ("length below ROT_N", 1792, 1728, (6, 28, 1), (6, 28, 0)),
    ("passes leave channels", 1792, 1792, (6, 5, 3), (5, 12, 2)),
    ("upper pass past n", 1792, 1792, (6, 5, 6), (5, 12, 0)),
    ("lower pass past n", 1792, 1792, (1, 1, 0), (6, 1, 29)),
    ("n not a multiple of 64", 1800, 1800, (2, 1, 225), (2, 1, 225)),
    ("legal", 1792, 1792, (6, 5, 3), (5, 12, 3)),
    ("legal with src_b outside the window", 1792, 1792, (6, 28, 1), (6, 28, 0)),
]


def fault_case(folder, rng, number):
    """One ROTATE whose settings decode must refuse, or the legal control."""
    what, n, length, upper, lower = FAULTS[number]
    settings = Settings(n, upper, lower, rng)
    case = Case(folder)
    window = "window" in what
    code = unused_operand_program() if window else fault_program(length)
    case.load(0, code, settings, window=(TB_DEST[0], TB_WINDOW[0][1]) if window else None)
    prompt = [int(t) for t in rng.integers(1, 1000, 8)]
    case.run_settings(0, 1, 1, prompt)
    case.source(SOURCE[0], channel_rows(rng, N_MAX).tobytes())
    index = next(i for i, word in enumerate(code) if isa.decode(word)["name"] == "ROTATE")
    try:
        case.machine.run_step(0, code, fm.Step(prompt, 0, 0))
        fault = None
    except fm.ModelFault as error:
        fault = error
    print(f"{what}: {settings} length {length}: {fault or 'no fault'}")
    if fault is None:
        case.quantized_check(0, TB_DEST[0], OUTPUT[0], n, 8)
        case.write("committed 8\ngenerated 1\nsteps 1\ncycles 400000\n")
    else:
        assert fault.cause == 3 and fault.index == index
        case.write(f"fault {fault.cause} {fault.index}\ncycles 400000\n")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--test", choices=["overlap", "overlap_m5", "busy", "full", "arm",
                                           "fault", "window"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--steps", type=int, default=3, help="prompt steps of the overlap case")
    parser.add_argument("--work", action="store_true",
                        help="store the FP32 rows of the work area and check them")
    parser.add_argument("--depth", type=int, default=7)
    parser.add_argument("--channels", type=int, default=16384, help="n of the full case")
    parser.add_argument("--tokens", type=int, default=33, help="MAX_TOKENS of the arm case")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.test == "overlap":
        # Blocks of 96 and 640 overlap over channels 512 to 1,055, cutting a block of each
        settings = Settings(1792, (3, 12, 11), (5, 20, 2), rng)
        return overlap_case(args.out, rng, settings, args.steps, args.work)
    if args.test == "overlap_m5":
        settings = Settings(1792, (6, 5, 3), (5, 12, 3), rng)
        return overlap_case(args.out, rng, settings, args.steps, args.work)
    if args.test == "busy":
        # An order-m stage of m = 2 turns out two rows a cycle, as fast as the write lanes take them
        settings = Settings(1792, (6, 2, 14), (1, 1, 0), rng)
        return overlap_case(args.out, rng, settings, args.steps, False, busy=True)
    if args.test == "full":
        return full_size_case(args.out, rng, args.channels)
    if args.test == "arm":
        return arm_case(args.out, rng, args.depth, args.tokens)
    status = 0
    numbers = [number for number, item in enumerate(FAULTS)
               if ("window" in item[0]) == (args.test == "window")]
    for number in numbers:
        status |= fault_case(os.path.join(args.out, f"run{number}"), rng, number)
    with open(os.path.join(args.out, "runs.txt"), "w") as handle:
        handle.writelines(f"run{number}\n" for number in numbers)
    return status


if __name__ == "__main__":
    sys.exit(main())
