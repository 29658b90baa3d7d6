#!/usr/bin/env python3
"""Vectors of the review_fifo test: a row with flags followed by rows without."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import erm_fp as fp  # noqa: E402
import erm_gen as gen  # noqa: E402
import erm_model as model  # noqa: E402

FLAGS_LSB = 1
FLAGS_MASK = 0xF
TARGET_ROWS = 4


def row_flags(word, a_row, b_beats, c_row, c_zero):
    """Flags the model gives one row on its own."""
    a = [model.Beat(1, 0, a_row)]
    b = [model.Beat(int(i == len(b_beats) - 1), 0, data) for i, data in enumerate(b_beats)]
    c = [] if c_zero else [model.Beat(1, 0, c_row)]
    single = model.encode_command(word & 0xF, 1, 0, c_zero=c_zero)
    single |= word & 0x0F00
    outcomes, _, _ = model.run([single], a, b, c, model.Geometry())
    return (outcomes[0].beats[0].tuser >> FLAGS_LSB) & FLAGS_MASK


def target_item(rng, tag):
    """Row 0 raises a flag, rows 1 to 3 raise none, all on one B.

    A zero A row adds exact zero products, so its C passes through unrounded
    and the model finds no flag, which we check rather than assume.
    """
    for _ in range(200):
        fmt = rng.choice([fp.FMT_E4M3, fp.FMT_E5M2, fp.FMT_BF16])
        a_rows, b_beats, c_rows = gen.random_operands(fmt, TARGET_ROWS, rng, False)
        for row in range(1, TARGET_ROWS):
            a_rows[row] = 0
        word = model.encode_command(fmt, TARGET_ROWS, tag)
        flags = [row_flags(word, a_rows[k], b_beats, c_rows[k], 0) for k in range(TARGET_ROWS)]
        if flags[0] and not any(flags[1:]):
            item = gen.Item(word, f"row 0 flags {flags[0]:x}, rows 1 to 3 none")
            item.add_packet("a", tag, a_rows)
            item.add_packet("b", tag, b_beats)
            item.add_packet("c", tag, c_rows)
            return item
    raise SystemExit("no instruction with one flagged row and three clean rows found")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=41)
    parser.add_argument("--count", type=int, default=8)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tags = gen.TagCounter(0x40)
    items = []
    for _ in range(args.count):
        items.append(gen.good_item(rng, fp.FMT_BF16, rng.randint(3, 5), tags.next()))
        items.append(target_item(rng, tags.next()))
    gen.write_lines(args.out, gen.vec_lines("review_fifo", items))
    return 0


if __name__ == "__main__":
    sys.exit(main())
