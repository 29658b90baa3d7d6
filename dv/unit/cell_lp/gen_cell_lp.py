#!/usr/bin/env python3
"""Stochastic rounding and INT4 rows for the LP cell testbench, with results from the reference model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import erm_fp as fp  # noqa: E402
from erm_gen import cell_operands, pack, random_int32  # noqa: E402

FP32 = fp.FP32_FORMAT
SR_MAX = fp.SR_MASK
STAGES = 8
LANES = 16
ROWS = 8
INT4_EXTREMES = (0x0, 0x1, 0x7, 0x8, 0x9, 0xF)


class Row:
    """One stage operation of one lane. The random value r is fixed first, and
    the seed that gives it follows from the position the row is placed at."""

    def __init__(self, fmt, modes, sr, r, a, b, c):
        self.fmt = fmt
        self.in_flush, self.out_flush, self.a_signed, self.b_signed = modes
        self.sr = sr
        self.r = r
        self.a, self.b, self.c = a, b, c
        self.seed = None
        self.position = None
        self.result = None
        self.flags = None

    def place(self, position):
        self.position = position
        self.seed = fp.seed_for(self.r, *position)
        if fp.sr_random(self.seed, *position) != self.r:
            sys.exit(f"gen_cell_lp.py: seed_for({self.r:#06x}, {position}) does not invert sr_random")
        self.result, self.flags = self.evaluate(position)
        return self

    def evaluate(self, position):
        r = fp.sr_random(self.seed, *position)
        return fp.lp_stage(self.fmt, self.in_flush, self.out_flush, self.a_signed, self.b_signed, self.a,
                           self.b, self.c, sr=self.sr, r=r)

    def modes(self):
        return f"{self.fmt:x} {self.in_flush} {self.out_flush} {self.a_signed} {self.b_signed}"

    def cell_line(self):
        row, stage, lane = self.position
        return (f"{self.modes()} {self.sr} {self.seed:04x} {row:x} {stage:x} {lane:x} "
                f"{self.a:08x} {self.b:08x} {self.c:08x} {self.result:08x} {self.flags:x}")


def random_modes(rng):
    return tuple(rng.getrandbits(1) for _ in range(4))


# Elements as powers of two, normal in every format
def normal_range(form):
    top = (1 << form.exp_bits) - 1 if form.fn_nan else (1 << form.exp_bits) - 2
    return 1 - form.bias, top - form.bias


def power(form, sign, exp):
    return pack(form, sign, exp + form.bias, 0)


def power_pair(form, rng, sign, exp):
    """Elements a and b, both normal, with a * b = (-1)^sign * 2^exp."""
    low, high = normal_range(form)
    ea = rng.randint(max(low, exp - high), min(high, exp - low))
    return power(form, sign, ea), power(form, 0, exp - ea)


# Rows with a chosen D. The partial c = 2^m * 1.f sets the kept LSB 2^L with
# L = m - 23, and one or two products add powers of two at and below it. The
# window starts at 2^(L - 24), so a product placed lower than that reaches D
# only through its sticky bit.
D_KINDS = ("ffff", "ffff_sticky", "zero_exact", "zero_inexact", "one", "half", "carry")


def d_terms(kind, rng, lowest):
    """Products as (negative, exponent relative to L) and the D they give.

    lowest is the smallest product exponent of the format relative to L.
    """
    if kind == "ffff":
        return [(0, 0), (1, rng.randint(max(-24, lowest), -16))], SR_MAX
    if kind == "ffff_sticky":
        if lowest > -25:
            return None
        return [(0, 0), (1, rng.randint(lowest, -25))], SR_MAX
    if kind == "zero_exact":
        return [(0, 0)], 0
    if kind == "zero_inexact":
        return [(0, rng.randint(max(-24, lowest), -17))], 0
    if kind == "one":
        return [(0, -16)], 1
    if kind == "half":
        return [(0, -1)], 0x8000
    return [(0, -1), (0, -2)], 0xC000


def d_operands(fmt, kind, rng):
    """Modes, a, b and c of a row with the D of its kind, or None when the format cannot hold it."""
    form = fp.ELEM_FORMATS[fmt]
    count = fp.DOT_TERMS[fmt]
    low, high = normal_range(form)
    big = rng.randint(max(2 * low + 24, -149), min(2 * high, 104))
    made = d_terms(kind, rng, 2 * low - big)
    if made is None:
        return None
    terms, d = made

    # The carry kind fills the fraction so that rounding up moves the exponent
    sign = rng.getrandbits(1)
    frac = (1 << 23) - 1 if kind == "carry" or rng.randrange(4) == 0 else rng.getrandbits(23)
    c = pack(FP32, sign, big + 23 + 127, frac)
    a = [0] * count
    b = [power(form, 0, rng.randint(low, high)) for _ in range(count)]
    for slot, (negative, exp) in zip(rng.sample(range(count), len(terms)), terms):
        a[slot], b[slot] = power_pair(form, rng, negative ^ sign, big + exp)
    a_word = fp.join_dword(fmt, a)
    b_word = fp.join_dword(fmt, b)
    modes = random_modes(rng)

    cand = fp.sr_candidates(fmt, modes[0], modes[1], a_word, b_word, c)
    if cand.fixed or cand.d != d:
        sys.exit(f"gen_cell_lp.py: {kind} row fmt {fmt} a {a_word:08x} b {b_word:08x} c {c:08x}: "
                 f"model D {cand.d:#06x}, built {d:#06x}")
    return modes, a_word, b_word, c, d


def r_corners(d, rng):
    """r = 0 and 0xFFFF, and with D > 0 the two values either side of the threshold."""
    picks = [0, SR_MAX, rng.getrandbits(16)]
    if d:
        picks += [SR_MAX + 1 - d, SR_MAX - d]
    return picks


def corner_rows(rng, repeat):
    rows = []
    for _ in range(repeat):
        for fmt in fp.FLOAT_FORMATS:
            for kind in D_KINDS:
                made = d_operands(fmt, kind, rng)
                if made is None:
                    continue
                modes, a, b, c, d = made
                rows += [Row(fmt, modes, 1, r, a, b, c) for r in r_corners(d, rng)]
    return rows + special_rows(rng)


def bf16(sign, exp, frac):
    return pack(fp.ELEM_FORMATS[fp.FMT_BF16], sign, exp + 127, frac)


def special_rows(rng):
    """BF16 rows of the design document and of ranges that the D rows do not reach."""
    bf = fp.FMT_BF16
    one = bf16(0, 0, 0)
    plain = (0, 0, 0, 0)

    # D = 0 with an exact sum, D = 0x0200 that rounds up from r = 0xFE00, and
    # a sticky bit carried into D = 1
    rows = [Row(bf, plain, 1, r, one, one, 0x3F800000) for r in (0, SR_MAX)]
    rows += [Row(bf, plain, 1, r, bf16(0, -30, 0), one, 0x3F800001) for r in (0xFDFF, 0xFE00)]
    a = fp.join_dword(bf, [bf16(0, -40, 0x7F), bf16(0, -60, 0)])
    b = fp.join_dword(bf, [one, bf16(0, -40, 0)])
    rows += [Row(bf, plain, 1, r, a, b, 0x3F800000) for r in (0, SR_MAX - 1, SR_MAX)]

    # Round up to infinity from the largest finite magnitude
    for sign in (0, 1):
        for r in (0, SR_MAX, rng.getrandbits(16)):
            exp = rng.randint(88, 103)
            a = fp.join_dword(bf, [bf16(sign, 40, 0), 0])
            b = fp.join_dword(bf, [bf16(0, exp - 40, 0), one])
            rows.append(Row(bf, random_modes(rng), 1, r, a, b, pack(FP32, sign, 254, (1 << 23) - 1)))

    # Tiny sums on the denormal grid, with and without output flush
    for _ in range(200):
        a = fp.join_dword(bf, [bf16(rng.getrandbits(1), rng.randint(-80, -60), rng.getrandbits(7)) for _ in range(2)])
        b = fp.join_dword(bf, [bf16(rng.getrandbits(1), rng.randint(-90, -60), rng.getrandbits(7)) for _ in range(2)])
        c = pack(FP32, rng.getrandbits(1), rng.randint(0, 2), rng.getrandbits(23))
        rows.append(Row(bf, (0, rng.getrandbits(1), 0, 0), 1, rng.getrandbits(16), a, b, c))
    return rows


# Tiny sums that the other rows rarely reach: a round-up that carries from the
# denormal range into 2^-126, and sums so small that the rounding step shifts
# right. Each is taken at r either side of its threshold.
def threshold_rows(fmt, modes, a, b, c, want):
    cand = fp.sr_candidates(fmt, modes[0], modes[1], a, b, c)
    if cand.fixed or not cand.d or cand.up == cand.down or not want(cand):
        return []
    return [Row(fmt, modes, 1, r, a, b, c) for r in (SR_MAX + 1 - cand.d, SR_MAX - cand.d)]


def right_shift(fmt, modes, a, b, c):
    """True when the kept LSB of the sum lies 28 or more bits above the window's LSB."""
    trace = fp.StageTrace()
    fp.lp_stage_fp(fmt, modes[0], modes[1], a, b, c, trace)
    if trace.special or trace.sum == 0:
        return False
    base = trace.top - fp.LP_WIN
    msb = abs(trace.sum).bit_length() - 1 + base
    return max(msb - 23, -149) - base >= 28


def rows_until(count, make, kind):
    """Rows from make() until count draws gave some, or exit when the draws keep failing."""
    rows = []
    made = 0
    for _ in range(100 * count):
        new = make()
        rows += new
        made += bool(new)
        if made == count:
            return rows
    sys.exit(f"gen_cell_lp.py: no {kind} rows in {100 * count} draws")


def edge_rows(rng, count):
    bf = fp.FMT_BF16
    rows = []
    for sign in (0, 1):
        # c is the largest denormal, and a product of the same sign fills D
        def denormal_carry(modes):
            a = fp.join_dword(bf, [bf16(sign, -75, rng.getrandbits(7)), 0])
            b = fp.join_dword(bf, [bf16(0, rng.randint(-88, -76), rng.getrandbits(7)), 0])
            return threshold_rows(bf, modes, a, b, pack(FP32, sign, 0, (1 << 23) - 1),
                                  lambda cand: (cand.up[0] & 0x7FFFFFFF) == 0x00800000)

        # Two products below 2^-129 and a zero partial. Output flush would
        # write both candidates as zero, so it stays clear here.
        def below_grid():
            ea = rng.randint(-80, -65)
            a = fp.join_dword(bf, [bf16(sign, ea, rng.getrandbits(7)),
                                   bf16(sign, ea - rng.randint(1, 30), rng.getrandbits(7))])
            b = fp.join_dword(bf, [bf16(0, rng.randint(-80, -65), rng.getrandbits(7)),
                                   bf16(0, rng.randint(-80, -65), rng.getrandbits(7))])
            c = pack(FP32, sign, 0, 0)
            if not right_shift(bf, (0, 0, 0, 0), a, b, c):
                return []
            return threshold_rows(bf, (0, 0, 0, 0), a, b, c, lambda cand: True)

        for out_flush in (0, 1):
            rows += rows_until(count, lambda: denormal_carry((0, out_flush, 0, 0)), "denormal carry")
        rows += rows_until(2 * count, below_grid, "right-shift")
    return rows


# Random rows of every floating format, most of them with sr set
def random_sr_rows(rng, count):
    rows = []
    for _ in range(count):
        fmt = rng.choice(fp.FLOAT_FORMATS)
        in_flush, out_flush, a_signed, b_signed, a, b, c = cell_operands(fmt, rng)
        sr = int(rng.randrange(8) != 0)
        rows.append(Row(fmt, (in_flush, out_flush, a_signed, b_signed), sr, rng.getrandbits(16), a, b, c))
    return rows


def int4_dword(rng):
    return fp.join_dword(fp.FMT_INT4, [rng.choice(INT4_EXTREMES) if rng.randrange(3) == 0 else rng.getrandbits(4)
                                       for _ in range(8)])


def int4_rows(rng, count):
    """Every value pair at each element position in the four signedness modes, then random rows."""
    rows = []
    for elem in range(8):
        keep = ~(0xF << (4 * elem)) & fp.MASK32
        for a_signed in (0, 1):
            for b_signed in (0, 1):
                for x in range(16):
                    for y in range(16):
                        a = rng.getrandbits(32) & keep | (x << (4 * elem))
                        b = rng.getrandbits(32) & keep | (y << (4 * elem))
                        modes = (rng.getrandbits(1), rng.getrandbits(1), a_signed, b_signed)
                        rows.append(Row(fp.FMT_INT4, modes, rng.getrandbits(1), rng.getrandbits(16), a, b,
                                        random_int32(rng)))
    for _ in range(count):
        rows.append(Row(fp.FMT_INT4, random_modes(rng), rng.getrandbits(1), rng.getrandbits(16), int4_dword(rng),
                        int4_dword(rng), random_int32(rng)))
    return rows


def decisions(rows):
    """Per floating format: stochastic rows, rows that r decides, and of them rounded up."""
    table = {}
    for row in rows:
        if row.fmt not in fp.FLOAT_FORMATS or not row.sr:
            continue
        cand = fp.sr_candidates(row.fmt, row.in_flush, row.out_flush, row.a, row.b, row.c)
        count = table.setdefault(row.fmt, [0, 0, 0])
        count[0] += 1
        if not cand.fixed and cand.d and cand.up != cand.down:
            count[1] += 1
            count[2] += int((row.result, row.flags) == cand.up)
    return table


class Places:
    """Stages and lanes in a shuffled order that takes every pair before it repeats one."""

    def __init__(self, rng):
        self.rng = rng
        self.order = []

    def next(self):
        if not self.order:
            self.order = [(stage, lane) for stage in range(STAGES) for lane in range(LANES)]
            self.rng.shuffle(self.order)
        return self.order.pop()


def place_in_runs(rows, rng, places, run):
    """Rows in runs of one stage and lane, because the cell takes both as constants."""
    for start in range(0, len(rows), run):
        stage, lane = places.next()
        for row in rows[start:start + run]:
            row.place((rng.randrange(ROWS), stage, lane))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sr-count", type=int, default=40000)
    parser.add_argument("--int4-count", type=int, default=10000)
    parser.add_argument("--repeat", type=int, default=20)
    parser.add_argument("--run", type=int, default=64)
    parser.add_argument("--edge-count", type=int, default=4)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    places = Places(rng)
    corners = place_in_runs(corner_rows(rng, args.repeat), rng, places, args.run)
    randoms = place_in_runs(random_sr_rows(rng, args.sr_count), rng, places, args.run)
    ints = place_in_runs(int4_rows(rng, args.int4_count), rng, places, args.run)

    # The edge rows draw from a stream of their own, so the rows above stay the
    # same for a given seed
    edge_rng = random.Random(f"edges-{args.seed}")
    edges = place_in_runs(edge_rows(edge_rng, args.edge_count), edge_rng, Places(edge_rng), args.run)

    # Every format must have rows whose r rounds up and rows whose r rounds down
    failed = False
    for name, rows in (("corner", corners), ("random", randoms)):
        for fmt, (total, decided, up) in sorted(decisions(rows).items()):
            print(f"gen_cell_lp.py: {name} {fp.FMT_NAMES[fmt]}: {total} stochastic rows, "
                  f"{decided} decided by r, {up} rounded up")
            if decided == 0 or up == 0 or up == decided:
                failed = True
    if failed:
        sys.exit("gen_cell_lp.py: a format lacks rows that r rounds up or down")

    with open(args.out, "w", encoding="ascii") as out:
        out.write("# LP cell stochastic rounding and INT4 rows from gen_cell_lp.py\n")
        out.write("\n".join(row.cell_line() for row in corners + randoms + ints + edges) + "\n")


if __name__ == "__main__":
    main()
