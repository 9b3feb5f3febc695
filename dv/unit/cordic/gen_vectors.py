#!/usr/bin/env python3
"""Vectors for the CORDIC testbench, with the exact phase of every input.

Each line of the output holds I, Q, the exact phase atan2(Q, I) / (2 pi)
modulo 1 in units of 2**-32 of a turn, rounded to nearest, and the phase that
the Levee-USBL datapath specification (section Carrier phase) gives bit for
bit. The exact phase comes from the math library and owes nothing to the
CORDIC algorithm. The bit-exact phase keeps the specification and the block
in step.
"""

import argparse
import math
import pathlib
import random
import sys

from cordic_model import specified_phase

ACC_W = 35
FULL = (1 << (ACC_W - 1)) - 1
MOST_NEGATIVE = -(1 << (ACC_W - 1))
EXACT_W = 32


def exact_phase(i, q):
    if i == 0 and q == 0:
        return 0
    turns = math.atan2(q, i) / (2.0 * math.pi)
    return int(math.floor(turns * 2**EXACT_W + 0.5)) % (1 << EXACT_W)


def directed():
    """Axes, diagonals, equal magnitudes and the extremes of the input range."""
    vectors = [(0, 0)]
    magnitudes = [1, 2, 3, 7, 255, 1 << 11, (1 << 23) - 1, 1 << 23, (1 << 33) + 1, FULL, 1 << (ACC_W - 1)]
    for m in magnitudes:
        for sx, sy in ((1, 0), (0, 1), (-1, 0), (0, -1), (1, 1), (-1, 1), (-1, -1), (1, -1)):
            vectors.append((sx * m, sy * m))
    # Equal magnitudes at other angles, from Pythagorean triples
    for a, b, c in ((3, 4, 5), (5, 12, 13), (8, 15, 17), (7, 24, 25), (20, 21, 29)):
        for scale in (1, 1 << 10, (1 << 29)):
            for sx in (1, -1):
                for sy in (1, -1):
                    vectors += [(sx * a * scale, sy * b * scale), (sx * b * scale, sy * a * scale)]
            vectors += [(c * scale, 0), (0, -c * scale)]
    # Smallest and largest parts in every combination
    edges = [MOST_NEGATIVE, MOST_NEGATIVE + 1, -FULL // 2, -1, 0, 1, FULL // 2, FULL - 1, FULL]
    vectors += [(i, q) for i in edges for q in edges]
    # Near the half-plane boundary and the negative axis
    for q in (1, -1, 2, -2, 1 << 20):
        vectors += [(MOST_NEGATIVE, q), (-1, q * (1 << 13)), (-FULL, q), (-(1 << 20), q)]
    return [v for v in vectors if MOST_NEGATIVE <= v[0] <= FULL and MOST_NEGATIVE <= v[1] <= FULL]


def random_vectors(count, rng):
    vectors = []
    for k in range(count):
        if k % 4 == 3:
            # Parts of independent sizes give angles near the axes
            widths = (rng.randint(1, ACC_W), rng.randint(1, ACC_W))
        else:
            width = rng.randint(1, ACC_W)
            widths = (width, width)
        vectors.append(tuple(rng.randint(-(1 << (w - 1)), (1 << (w - 1)) - 1) for w in widths))
    return vectors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True, help="output folder")
    parser.add_argument("--random", type=int, default=120000, help="random vectors")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    vectors = directed()
    print(f"gen_vectors: {len(vectors)} directed vectors")
    vectors += random_vectors(args.random, rng)
    print(f"gen_vectors: {args.random} random vectors, seed {args.seed}")

    args.out.mkdir(parents=True, exist_ok=True)
    path = args.out / "vectors.txt"
    with path.open("w") as handle:
        for i, q in vectors:
            handle.write(f"{i & ((1 << ACC_W) - 1):09x} {q & ((1 << ACC_W) - 1):09x} {exact_phase(i, q):08x} {specified_phase(i, q):04x}\n")
    print(f"gen_vectors: wrote {len(vectors)} vectors to {path.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
