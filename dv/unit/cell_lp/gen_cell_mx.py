#!/usr/bin/env python3
"""E2M1, E2M3, E3M2 and block-scaled rows for the LP cell testbench, with results from the reference model."""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import erm_fp as fp  # noqa: E402
from erm_gen import pack, random_int8_elem, random_value  # noqa: E402
from gen_cell_lp import FP32, Places, Row, place_in_runs, random_modes  # noqa: E402

SCALE_NAN = fp.SCALE_NAN
NEW_FORMATS = (fp.FMT_E2M1, fp.FMT_E2M3, fp.FMT_E3M2)
MX_FORMATS = fp.MX_FORMATS


class MxRow(Row):
    """A cell row with the mx bit and the two scales of its stage and lane."""

    def __init__(self, fmt, modes, sr, r, a, b, c, mx=0, xa=127, xb=127):
        super().__init__(fmt, modes, sr, r, a, b, c)
        self.mx = mx
        self.xa = xa
        self.xb = xb

    def evaluate(self, position):
        r = fp.sr_random(self.seed, *position)
        return fp.lp_stage(self.fmt, self.in_flush, self.out_flush, self.a_signed, self.b_signed, self.a,
                           self.b, self.c, sr=self.sr, r=r, mx=self.mx, xa=self.xa, xb=self.xb)

    def cell_line(self):
        row, stage, lane = self.position
        return (f"{self.modes()} {self.sr} {self.seed:04x} {row:x} {stage:x} {lane:x} "
                f"{self.mx} {self.xa:02x} {self.xb:02x} "
                f"{self.a:08x} {self.b:08x} {self.c:08x} {self.result:08x} {self.flags:x}")


def fp32(sign, exp, frac):
    return pack(FP32, sign, exp, frac)


# Elements of the formats without infinity or NaN. The two spare bits of an
# E2M3 or E3M2 byte are random, because the cell must ignore them.
def finite_code(fmt, rng):
    form = fp.ELEM_FORMATS[fmt]
    sign = rng.getrandbits(1)
    top = (1 << form.exp_bits) - 1
    pick = rng.random()
    if pick < 0.1:
        exp, frac = 0, 0
    elif pick < 0.25:
        exp, frac = 0, rng.randint(1, (1 << form.frac_bits) - 1)
    elif pick < 0.35:
        exp, frac = top, (1 << form.frac_bits) - 1
    else:
        exp, frac = rng.randint(0, top), rng.getrandbits(form.frac_bits)
    code = pack(form, sign, exp, frac)
    if fmt != fp.FMT_E2M1:
        code |= rng.getrandbits(2) << 6
    return code


def element(fmt, rng):
    if fmt in NEW_FORMATS:
        return finite_code(fmt, rng)
    if fmt == fp.FMT_INT8:
        return random_int8_elem(rng)
    return random_value(fp.ELEM_FORMATS[fmt], rng)


def dwords(fmt, rng):
    count = fp.DOT_TERMS[fmt]
    a = fp.join_dword(fmt, [element(fmt, rng) for _ in range(count)])
    b = fp.join_dword(fmt, [element(fmt, rng) for _ in range(count)])
    return a, b


def scale(rng):
    pick = rng.random()
    if pick < 0.55:
        return 127 + rng.randint(-8, 8)
    if pick < 0.8:
        return rng.randint(0, 254)
    if pick < 0.95:
        return rng.choice((0, 1, 2, 252, 253, 254))
    return SCALE_NAN


def partial(rng, shift):
    """An FP32 partial, often near the scaled products so that both count."""
    pick = rng.random()
    sign = rng.getrandbits(1)
    if pick < 0.1:
        return fp32(sign, 0, 0)
    if pick < 0.18:
        return fp32(sign, 0, rng.randint(1, (1 << 23) - 1))
    if pick < 0.22:
        return fp32(sign, 255, rng.choice((0, rng.randint(1, (1 << 23) - 1))))
    if pick < 0.7:
        exp = min(max(127 + shift + rng.randint(-30, 30), 1), 254)
        return fp32(sign, exp, rng.getrandbits(23))
    return fp32(sign, rng.randint(1, 254), rng.getrandbits(23))


def random_rows(rng, count):
    rows = []
    for _ in range(count):
        mx = int(rng.randrange(4) != 0)
        fmt = rng.choice(MX_FORMATS if mx else NEW_FORMATS)
        xa, xb = scale(rng), scale(rng)
        shift = xa + xb - 254 if mx and SCALE_NAN not in (xa, xb) else 0
        a, b = dwords(fmt, rng)
        sr = int(rng.randrange(4) == 0)
        if not mx:
            xa, xb = rng.getrandbits(8), rng.getrandbits(8)
        rows.append(MxRow(fmt, random_modes(rng), sr, rng.getrandbits(16), a, b, partial(rng, shift), mx, xa, xb))
    return rows


def directed_rows(rng):
    rows = []
    plain = (0, 0, 0, 0)
    e2m1 = fp.FMT_E2M1
    int8 = fp.FMT_INT8

    # Products +36 and -36 cancel exactly, so c = 2^-60 is the exact result
    for mx in (0, 1):
        rows.append(MxRow(e2m1, plain, 0, 0, 0x00000077, 0x000000F7, fp32(0, 67, 0), mx))

    # MXINT8 products that cancel, above a tiny partial
    for _ in range(20):
        x, y = rng.randint(1, 127), rng.randint(1, 127)
        a = fp.join_dword(int8, [x, x, rng.getrandbits(8), rng.getrandbits(8)])
        b = fp.join_dword(int8, [y, (-y) & 0xFF, 0, 0])
        rows.append(MxRow(int8, random_modes(rng), 0, 0, a, b, fp32(rng.getrandbits(1), rng.randint(1, 40),
                                                                      rng.getrandbits(23)), 1))

    # E2M1 negative zeros, with 0.5 read as zero under input flush
    for a, b, in_flush in ((0x88888888, 0x00000000, 0), (0x11111111, 0x99999999, 1), (0x11111111, 0x99999999, 0),
                           (0x88880000, 0x00008888, 0)):
        for c in (fp32(1, 0, 0), fp32(0, 0, 0), fp32(1, 0, 1)):
            for mx in (0, 1):
                modes = (in_flush, rng.getrandbits(1), 0, 0)
                rows.append(MxRow(e2m1, modes, 0, 0, a, b, c, mx, 127, 127))

    # MXINT8 at the ends of its sum and with a zero sum
    for a, b in ((0x80808080, 0x80808080), (0x80808080, 0x7F7F7F7F), (0x7F7F7F7F, 0x7F7F7F7F), (0, 0)):
        for c in (fp32(0, 0, 0), fp32(1, 0, 0), fp32(0, 140, 0x123456)):
            rows.append(MxRow(int8, random_modes(rng), 0, 0, a, b, c, 1, scale(rng), scale(rng)))

    # NaN scales beside every kind of partial, signaling NaNs included
    for fmt in MX_FORMATS:
        for c in (fp32(0, 255, 1), fp32(1, 255, 0x400000), fp32(0, 255, 0), fp32(1, 130, 5), fp32(0, 0, 0)):
            a, b = dwords(fmt, rng)
            xa, xb = rng.choice(((SCALE_NAN, 127), (127, SCALE_NAN), (SCALE_NAN, SCALE_NAN), (SCALE_NAN, 0)))
            rows.append(MxRow(fmt, random_modes(rng), 0, 0, a, b, c, 1, xa, xb))

    # Scale sums that overflow and that push every product below the window
    for fmt in MX_FORMATS:
        for _ in range(10):
            a, b = dwords(fmt, rng)
            rows.append(MxRow(fmt, random_modes(rng), rng.getrandbits(1), rng.getrandbits(16), a, b,
                              fp32(rng.getrandbits(1), rng.randint(200, 254), rng.getrandbits(23)), 1, 254, 254))
            rows.append(MxRow(fmt, random_modes(rng), rng.getrandbits(1), rng.getrandbits(16), a, b,
                              fp32(rng.getrandbits(1), rng.randint(1, 127), rng.getrandbits(23)), 1,
                              rng.randint(0, 3), rng.randint(0, 3)))
            rows.append(MxRow(fmt, random_modes(rng), rng.getrandbits(1), rng.getrandbits(16), a, b, fp32(0, 0, 0), 1,
                              rng.randint(0, 40), rng.randint(0, 40)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40000)
    parser.add_argument("--run", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(f"mx-{args.seed}")
    places = Places(rng)
    rows = place_in_runs(directed_rows(rng), rng, places, args.run)
    rows += place_in_runs(random_rows(rng, args.count), rng, places, args.run)

    with open(args.out, "w", encoding="ascii") as out:
        out.write("# LP cell rows of the block-scaled formats from gen_cell_mx.py\n")
        out.write("\n".join(row.cell_line() for row in rows) + "\n")


if __name__ == "__main__":
    main()
