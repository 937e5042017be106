#!/usr/bin/env python3
"""Writes draft matrices into an NMS image and their weight streams, as the model decodes them."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
import fn_machine as fm  # noqa: E402

NMS_BASE = 0x2_0000_0000
MATRIX_PITCH = 0x10_0000
LANE_CHOICES = [1, 2, 4, 8, 16, 32]
CYCLE_BUDGET = 24_000

# Small matrices of different K, G and span, whose reads all fit in the index and codebook FIFOs,
# so that five can be queued while the tensor engine takes nothing
QUEUE_SHAPES = [(100, 16, 32, 20), (128, 24, 16, 20), (40, 8, 32, 2), (128, 32, 8, 20),
                (64, 20, 32, 3)]


def row_cycles(k_size, span, lanes):
    """Rough cost of one matrix row: the stream or the codebook writer, whichever is slower."""
    return max(min(span, k_size), 2048 // lanes + 24)


def random_matrix(rng):
    while True:
        n_size = int(rng.integers(1, 400))
        k_size = int(rng.integers(1, 400))
        lanes = int(rng.choice(LANE_CHOICES))
        span_log2 = int(rng.choice([0, 1, 2, 3, 5, 6, 7, 8, 9, 20]))
        span = 1 << min(span_log2, 18)
        tiles = -(-n_size // 128)
        rows = tiles * -(-k_size // span)
        if rows * row_cycles(k_size, span, lanes) <= CYCLE_BUDGET:
            return n_size, k_size, lanes, span_log2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--matrices", type=int, default=14)
    parser.add_argument("--rate", action="store_true", help="1,024 x 1,024 at G = 32, spans 128 and 1,024")
    parser.add_argument("--sweep", action="store_true", help="256 x 1,024 at several G and spans")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    nms = fm.Memory()

    if args.rate:
        shapes = [(1024, 1024, 32, 7), (1024, 1024, 32, 10)]
    elif args.sweep:
        shapes = [(256, 1024, lanes, span_log2) for lanes, span_log2 in
                  [(32, 4), (32, 5), (32, 6), (16, 6), (16, 7), (8, 7), (8, 8), (4, 8), (4, 9),
                   (1, 10)]]
    else:
        shapes = [random_matrix(rng) for _ in range(args.matrices)] + QUEUE_SHAPES

    os.makedirs(args.out, exist_ok=True)
    spans = []
    with open(os.path.join(args.out, "matrices.txt"), "w") as listing:
        for number, (n_size, k_size, lanes, span_log2) in enumerate(shapes):
            span = 1 << span_log2
            tiles = -(-n_size // 128)
            blocks = -(-k_size // span)
            base = NMS_BASE + number * MATRIX_PITCH + 64 * int(rng.integers(0, 64))
            index_bytes = 32 * tiles * k_size
            book_offset = -(-index_bytes // 64) * 64 + 64 * int(rng.integers(0, 16))
            book_bytes = 512 * tiles * blocks * (32 // lanes)
            nms.write_block(base, rng.integers(0, 256, index_bytes, dtype=np.uint8).tobytes())
            nms.write_block(base + book_offset,
                            rng.integers(0, 256, book_bytes, dtype=np.uint8).tobytes())
            spans += [(base, index_bytes), (base + book_offset, book_bytes)]

            weights = fm.decode_draft(nms, base, book_offset, k_size, n_size, lanes, span)
            padded = fm.decode_draft(nms, base, book_offset, k_size, tiles * 128, lanes, span)
            assert (padded[:n_size] == weights).all()
            listing.write(f"{base:x} {book_offset:x} {k_size} {n_size} {lanes} {span_log2} "
                          f"{tiles * k_size} {tiles * blocks * (32 // lanes)}\n")
            with open(os.path.join(args.out, f"weights{number}.hex"), "w") as stream:
                for tile in range(tiles):
                    nibbles = padded[tile * 128:(tile + 1) * 128].astype(np.int64) & 0xF
                    for k in range(k_size):
                        value = 0
                        for channel in range(127, -1, -1):
                            value = (value << 4) | int(nibbles[channel, k])
                        stream.write(f"{value:0128x}\n")

    with open(os.path.join(args.out, "nms.img"), "w") as handle:
        handle.write(nms.image(64, spans))


if __name__ == "__main__":
    main()
