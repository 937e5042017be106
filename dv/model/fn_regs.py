#!/usr/bin/env python3
"""Register map of the interface specification: offsets, reset values and CTX_STATUS fields.

Run as a script it writes the reset state that the register port must read after reset, one
register a line as "offset value name" in hexadecimal, for the reset test of the top level."""
import sys

CTX_BANKS = (0x200, 0x400)

# Global registers: name, offset, readable, reset value (write-only registers read zero)
GLOBAL = [
    ("ID", 0x000, True, 0x464E5055),
    ("VERSION", 0x004, True, 0x00010000),
    ("RUN_CTRL", 0x008, False, 0),
    ("RUN_CFG", 0x00C, True, 0x10),
    ("MAX_TOKENS", 0x010, True, 0),
    ("EOS_ID", 0x014, True, 0),
    ("HIST_BASE_LO", 0x018, True, 0),
    ("HIST_BASE_HI", 0x01C, True, 0),
    ("HIST_SIZE_LOG2", 0x020, True, 6),
    ("PROMPT_LEN", 0x024, True, 1),
    ("COMMITTED", 0x028, True, 0),
    ("GENERATED", 0x02C, True, 0),
    ("STATUS", 0x030, True, 0),
    ("IRQ_STATUS", 0x034, True, 0),
    ("IRQ_ENABLE", 0x038, True, 0),
    ("CTX_ABORT", 0x03C, False, 0),
    ("PERF_CTRL", 0x040, True, 0),
    ("LAST_RESTART", 0x044, True, 0),
]
for _index, _name in enumerate(("CYCLES", "MAC_BUSY", "WEIGHTS", "CB_READS")):
    GLOBAL += [(f"{_name}_LO", 0x050 + 8 * _index, True, 0),
               (f"{_name}_HI", 0x054 + 8 * _index, True, 0)]
for _index, _name in enumerate(("ACCEPTED", "REJECTED", "SQUASHES", "STEPS")):
    GLOBAL.append((_name, 0x070 + 4 * _index, True, 0))
GLOBAL += [
    ("SAMPLE_CTRL", 0x0A0, True, 0),
    ("SAMPLE_SEED_LO", 0x0A4, True, 0),
    ("SAMPLE_SEED_HI", 0x0A8, True, 0),
    ("SAMPLE_INV_TEMP", 0x0AC, True, 0x3F800000),
    ("TREE_SHAPE", 0x0B0, True, 0x00000001),
]

# CTX_STATUS fields: first bit and width
CTX_STATUS_FIELDS = {
    "STATE": (0, 3),
    "EPOCH": (8, 8),
    "ACTIVE_BANK": (16, 1),
    "BANK_VALID": (17, 1),
    "DRAINED": (18, 1),
    "QUEUE_EMPTY": (19, 4),
}
STATE_IDLE, STATE_RUNNING, STATE_SQUASHING, STATE_FAULTED, STATE_PARKED = range(5)
QUEUES = ("LD", "DWL", "CMP", "ST")


def ctx_status(state=STATE_IDLE, epoch=0, active_bank=0, bank_valid=0, counters=None,
               queued=(0, 0, 0, 0)):
    """CTX_STATUS of a context: counters is its 4 x 4 counter matrix (all zero when None) and
    queued the number of instructions in each of its queues."""
    zero = counters is None or all(value == 0 for row in counters for value in row)
    empty = [count == 0 for count in queued]
    value = state | epoch << 8 | active_bank << 16 | bank_valid << 17
    value |= int(zero and all(empty)) << CTX_STATUS_FIELDS["DRAINED"][0]
    for queue, is_empty in enumerate(empty):
        value |= int(is_empty) << (CTX_STATUS_FIELDS["QUEUE_EMPTY"][0] + queue)
    return value


CTX_STATUS_RESET = ctx_status()

# Context registers: name, offset in the bank, readable, reset value
CONTEXT = [
    ("PROG_BASE_LO", 0x000, True, 0),
    ("PROG_BASE_HI", 0x004, True, 0),
    ("PROG_LEN", 0x008, True, 1),
    ("ARM", 0x00C, True, 0),
]
CONTEXT += [(f"LSIZE{n}", 0x010 + 4 * n, True, 0) for n in range(4)]
CONTEXT += [
    ("KV_BASE_LO", 0x020, True, 0),
    ("KV_BASE_HI", 0x024, True, 0),
    ("KV_CAP_LOG2", 0x028, True, 6),
    ("KV_SEED_LEN", 0x02C, True, 0),
    ("KV_LEN", 0x030, True, 0),
    ("TB_WIN_BASE", 0x034, True, 0),
    ("TB_WIN_LIMIT", 0x038, True, 32768),
]
for _n in range(2, 8):
    CONTEXT += [(f"BASE{_n}_LO", 0x040 + 8 * (_n - 2), True, 0),
                (f"BASE{_n}_HI", 0x044 + 8 * (_n - 2), True, 0)]
CONTEXT += [
    ("WDOG_LIMIT", 0x070, True, 0),
    ("RETRY_BUDGET", 0x074, True, 0),
    ("FAULT_INFO", 0x078, True, 0),
    ("FAULT_ADDR_LO", 0x07C, True, 0),
    ("FAULT_ADDR_HI", 0x080, True, 0),
    ("CTX_STATUS", 0x084, True, CTX_STATUS_RESET),
    ("SQUASH_FAULTS", 0x088, True, 0),
    ("ROT_N", 0x090, True, 0),
    ("ROT_UPPER", 0x094, True, 1),
    ("ROT_LOWER", 0x098, True, 1),
]
CONTEXT += [(f"HMAT_UPPER{r}", 0x100 + 4 * r, True, 0) for r in range(32)]
CONTEXT += [(f"HMAT_LOWER{r}", 0x180 + 4 * r, True, 0) for r in range(32)]


def reset_state():
    """(offset, value, name) of every register after reset, both context banks included."""
    out = [(offset, reset, name) for name, offset, _, reset in GLOBAL]
    for ctx, bank in enumerate(CTX_BANKS):
        out += [(bank + offset, reset, f"CTX{ctx}.{name}") for name, offset, _, reset in CONTEXT]
    return out


def main():
    if len(sys.argv) != 2:
        sys.exit(f"usage: {sys.argv[0]} OUT")
    with open(sys.argv[1], "w") as handle:
        for offset, value, name in reset_state():
            handle.write(f"{offset:03x} {value:08x} {name}\n")


if __name__ == "__main__":
    main()
