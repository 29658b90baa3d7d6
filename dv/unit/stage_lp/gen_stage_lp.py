#!/usr/bin/env python3
"""Row vectors of the LP stage unit testbench, from the reference model."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "cell_lp"))

import erm_fp as fp  # noqa: E402
from erm_gen import cell_operands, junk_pad, mx_cell_operands, random_int32, random_scale  # noqa: E402
from gen_cell_lp import d_operands, int4_dword  # noqa: E402

FORMATS = fp.FLOAT_FORMATS + fp.INT_FORMATS
STAGES = 8
GROUP_STAGES = 4
LANES = 16
ROWS = 8

# Stochastic rows must tell the stage, every lane and every row index from
# the others at least this often, or the generator fails
MIN_TELLS = 3

# Kinds of D rows whose result depends on r
RANDOM_KINDS = ("ffff", "ffff_sticky", "one", "half", "carry")


def operands(fmt, rng, mx=0):
    """Modes and a, b, c of one lane."""
    if fmt == fp.FMT_INT4:
        modes = tuple(rng.getrandbits(1) for _ in range(4))
        return modes, int4_dword(rng), int4_dword(rng), random_int32(rng)
    make = mx_cell_operands if mx else cell_operands
    in_flush, out_flush, a_signed, b_signed, a, b, c = make(fmt, rng)
    return (in_flush, out_flush, a_signed, b_signed), junk_pad(fmt, rng, a), junk_pad(fmt, rng, b), c


class StageRow:
    """One row of the stage: the shared A dword and the B and C of every lane,
    with the row's two A scales and the B scale of every lane. A row without
    mx carries scales too, which the stage must ignore."""

    def __init__(self, fmt, modes, sr, seed, row, a, lanes, mx=0, ascales=(127, 127), bscales=None):
        self.fmt = fmt
        self.modes = modes
        self.sr = sr
        self.seed = seed
        self.row = row
        self.a = a
        self.lanes = lanes
        self.mx = mx
        self.ascales = ascales
        self.bscales = bscales or [127] * len(lanes)

    def results(self, stage, lane_numbers=None, row=None):
        row = self.row if row is None else row
        numbers = lane_numbers or range(len(self.lanes))
        in_flush, out_flush, a_signed, b_signed = self.modes
        xa = self.ascales[stage // GROUP_STAGES]
        return [fp.lp_stage(self.fmt, in_flush, out_flush, a_signed, b_signed, self.a, b, c, sr=self.sr,
                            r=fp.sr_random(self.seed, row, stage, number), mx=self.mx, xa=xa, xb=xb)
                for number, (b, c), xb in zip(numbers, self.lanes, self.bscales)]

    def line(self, stage):
        words = [f"{b:08x} {c:08x} {r:08x} {flags:x}" for (b, c), (r, flags) in zip(self.lanes, self.results(stage))]
        head = " ".join(str(m) for m in self.modes)
        scales = f"{self.mx} {self.ascales[1]:02x}{self.ascales[0]:02x} " + " ".join(f"{xb:02x}" for xb in self.bscales)
        return f"{self.fmt:x} {head} {self.sr} {self.seed:04x} {self.row:x} {self.a:08x} " + " ".join(words) + " " + scales


def random_row(rng, fmt, lanes, sr, mx=0):
    modes, a, b, c = operands(fmt, rng, mx)
    cells = [(b, c)]
    for _ in range(1, lanes):
        _, _, b, c = operands(fmt, rng, mx)
        cells.append((b, c))
    ascales = (random_scale(rng), random_scale(rng))
    bscales = [random_scale(rng) for _ in range(lanes)]
    return StageRow(fmt, modes, sr, rng.getrandbits(16), rng.randrange(ROWS), a, cells, mx, ascales, bscales)


def same_lanes_row(rng, fmt, lanes, stage):
    """A row with a chosen D and the same B and C in every lane, so only r tells the lanes apart."""
    made = None
    while made is None:
        made = d_operands(fmt, rng.choice(RANDOM_KINDS), rng)
    modes, a, b, c, d = made
    row = rng.randrange(ROWS)
    seed = fp.seed_for(rng.choice((0, fp.SR_MASK, fp.SR_MASK + 1 - d if d else 0)), row, stage, 0)
    return StageRow(fmt, modes, 1, seed, row, a, [(b, c)] * lanes)


def tells(rows, stage, lanes):
    """Stochastic rows whose results change when the stage, a lane number or the row index changes."""
    counts = {"stage": [0] * STAGES, "lane": [0] * LANES, "row": [0] * ROWS, "same lanes": 0}
    for row in rows:
        if not row.sr or row.fmt not in fp.FLOAT_FORMATS:
            continue
        own = row.results(stage)
        if len(set(own)) > 1 and len(set(row.lanes)) == 1:
            counts["same lanes"] += 1
        for other in range(STAGES):
            counts["stage"][other] += other != stage and row.results(other) != own
        for other in range(LANES):
            moved = [other if number == 0 else number for number in range(lanes)]
            counts["lane"][other] += other != 0 and row.results(stage, moved) != own
        for other in range(ROWS):
            counts["row"][other] += other != row.row and row.results(stage, row=other) != own
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=3000)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--stage", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Every format in turn first, with and without stochastic rounding and
    # block scaling, then at random
    rng = random.Random(args.seed)
    rows = [random_row(rng, fmt, args.lanes, sr) for _ in range(4) for sr in (0, 1) for fmt in FORMATS]
    rows += [same_lanes_row(rng, fmt, args.lanes, args.stage) for _ in range(4) for fmt in fp.FLOAT_FORMATS]
    rows += [random_row(rng, fmt, args.lanes, sr, mx) for _ in range(4) for sr in (0, 1)
             for fmt in fp.MX_FORMATS for mx in (0, 1) if mx or fmt in fp.MXFP_FORMATS]
    for _ in range(args.count):
        fmt = rng.choice(FORMATS + fp.MXFP_FORMATS)
        if fmt in fp.FLOAT_FORMATS and rng.randrange(8) == 0:
            rows.append(same_lanes_row(rng, fmt, args.lanes, args.stage))
        else:
            mx = int(fmt in fp.MX_FORMATS and rng.randrange(3) != 0)
            rows.append(random_row(rng, fmt, args.lanes, rng.getrandbits(1), mx))

    # Position coverage, from the first few hundred stochastic rows
    counts = tells(rows[:600], args.stage, args.lanes)
    short = [f"{name} {index}" for name in ("stage", "lane", "row") for index, count in enumerate(counts[name])
             if count < MIN_TELLS and not (name == "stage" and index == args.stage) and not (name == "lane" and index == 0)]
    other_stages = [count for index, count in enumerate(counts["stage"]) if index != args.stage]
    print(f"gen_stage_lp.py: stochastic rows that change at another stage {min(other_stages)}, "
          f"another lane {min(counts['lane'][1:])}, another row index {min(counts['row'])} at least, "
          f"{counts['same lanes']} rows with equal lanes and different results")
    if short or counts["same lanes"] < MIN_TELLS:
        sys.exit(f"gen_stage_lp.py: too few stochastic rows that tell apart: {', '.join(short) or 'equal lanes'}")

    with open(args.out, "w", encoding="ascii") as out:
        out.write("\n".join(row.line(args.stage) for row in rows) + "\n")


if __name__ == "__main__":
    main()
