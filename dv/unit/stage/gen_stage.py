#!/usr/bin/env python3
"""Row vectors of the DP stage unit testbench, from SoftFloat."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cell_dp"))
from gen_cell_dp import FP32, FP64, case, directed, reference  # noqa: E402


def lane(rng, form, in_flush, out_flush, a, b, c):
    r, flags = reference(form, in_flush, out_flush, a, b, c)
    if form is FP32:
        # The high half of every binary32 word is ignored by the cell
        b |= rng.getrandbits(32) << 32
        c |= rng.getrandbits(32) << 32
    return f"{b:016x} {c:016x} {r:016x} {flags:x}"


def row(rng, form, lanes, first=None):
    in_flush = rng.randrange(3) == 0
    out_flush = rng.randrange(3) == 0
    a, b, c = first if first else case(rng, form)
    # Every lane takes the stage's one A element, so only lane 0 keeps its own triple
    words = [lane(rng, form, in_flush, out_flush, a, b, c)]
    for _ in range(1, lanes):
        _, b, c = case(rng, form)
        words.append(lane(rng, form, in_flush, out_flush, a, b, c))
    if form is FP32:
        a |= rng.getrandbits(32) << 32
    # The DP cells have no stochastic rounding, so sr, seed and row index are noise
    side = f"{rng.getrandbits(1)} {rng.getrandbits(16):04x} {rng.randrange(8):x}"
    return f"{form.code:x} {int(in_flush)} {int(out_flush)} 0 0 {side} {a:016x} " + " ".join(words)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--lanes", type=int, default=3)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for form in (FP64, FP32):
        for triple in directed(form):
            lines.append(row(rng, form, args.lanes, triple))
    for _ in range(args.count):
        lines.append(row(rng, FP64 if rng.randrange(3) else FP32, args.lanes))
    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
