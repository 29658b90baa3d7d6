#!/usr/bin/env python3
"""Row vectors of the LP stage unit testbench, from the reference model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import erm_fp as fp  # noqa: E402
from erm_gen import cell_operands  # noqa: E402


def row(rng, fmt, lanes):
    # Every lane takes the stage's one A dword, so the other lanes keep only B and C of their draw
    in_flush, out_flush, a_signed, b_signed, a, b, c = cell_operands(fmt, rng)
    words = []
    for lane in range(lanes):
        if lane:
            _, _, _, _, _, b, c = cell_operands(fmt, rng)
        r, flags = fp.lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a, b, c)
        words.append(f"{b:08x} {c:08x} {r:08x} {flags:x}")
    return f"{fmt:x} {in_flush} {out_flush} {a_signed} {b_signed} {a:08x} " + " ".join(words)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Every format in turn first, then at random
    rng = random.Random(args.seed)
    lines = [row(rng, fmt, args.lanes) for _ in range(8) for fmt in fp.LP_FORMATS]
    lines += [row(rng, rng.choice(fp.LP_FORMATS), args.lanes) for _ in range(args.count)]
    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
