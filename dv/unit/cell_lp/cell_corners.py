#!/usr/bin/env python3
"""Directed corner vectors for the LP cell testbench, with results from the reference model."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import erm_fp as fp  # noqa: E402
from erm_gen import denormal, finite, infinity, largest, pack, qnan, snan  # noqa: E402

FP32 = fp.FP32_FORMAT
FLOAT_FORMATS = (fp.FMT_BF16, fp.FMT_FP16, fp.FMT_E4M3, fp.FMT_E5M2)


def neg(form, bits):
    return bits ^ (1 << (form.width - 1))


def modes(rng):
    return rng.getrandbits(1), rng.getrandbits(1)


def fp32(sign, exp, frac):
    return pack(FP32, sign, exp, frac)


def inf_times_zero(fmt, form, rng):
    # Infinity and zero (or a denormal read as zero) in one dword
    count = fp.DOT_TERMS[fmt]
    a = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    pos = rng.randrange(count)
    zero = denormal(form, rng, rng.getrandbits(1)) if rng.getrandbits(1) else pack(form, rng.getrandbits(1), 0, 0)
    if rng.getrandbits(1):
        a[pos], b[pos] = infinity(form, rng.getrandbits(1)), zero
    else:
        a[pos], b[pos] = zero, infinity(form, rng.getrandbits(1))
    return a, b, fp32(rng.getrandbits(1), rng.randint(100, 150), rng.getrandbits(23))


def cancellation(fmt, form, rng):
    # Products cancel in pairs, with a zero partial of either sign
    count = fp.DOT_TERMS[fmt]
    a = []
    b = []
    for _ in range(count // 2):
        x = finite(form, rng, rng.getrandbits(1), rng.randint(1, (1 << form.exp_bits) - 2))
        y = finite(form, rng, rng.getrandbits(1), rng.randint(1, (1 << form.exp_bits) - 2))
        a += [x, neg(form, x)]
        b += [y, y]
    return a, b, pack(FP32, rng.getrandbits(1), 0, 0)


def flush_tiny(fmt, form, rng):
    # Denormal elements and partials, results near and below 2^-126
    count = fp.DOT_TERMS[fmt]
    a = [denormal(form, rng, rng.getrandbits(1)) if rng.getrandbits(1) else finite(form, rng, rng.getrandbits(1), 1)
         for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), rng.randint(1, 3)) for _ in range(count)]
    pick = rng.randrange(3)
    if pick == 0:
        c = fp32(rng.getrandbits(1), 0, rng.randint(1, (1 << 23) - 1))
    elif pick == 1:
        c = fp32(rng.getrandbits(1), 1, rng.getrandbits(23))
    else:
        c = pack(FP32, rng.getrandbits(1), 0, 0)
    return a, b, c


def overflow(fmt, form, rng):
    count = fp.DOT_TERMS[fmt]
    sign = rng.getrandbits(1)
    a = [largest(form, sign) for _ in range(count)]
    b = [largest(form, 0) for _ in range(count)]
    return a, b, fp32(sign, 254, rng.choice((0x7FFFFF, rng.getrandbits(23))))


def nan_inputs(fmt, form, rng):
    count = fp.DOT_TERMS[fmt]
    a = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    c = fp32(rng.getrandbits(1), 127, rng.getrandbits(23))
    pick = rng.randrange(3)
    nan = qnan if rng.getrandbits(1) else snan
    if pick == 0:
        a[rng.randrange(count)] = nan(form, rng, rng.getrandbits(1))
    elif pick == 1:
        b[rng.randrange(count)] = nan(form, rng, rng.getrandbits(1))
    else:
        top = (1 << 23) - 1
        c = fp32(rng.getrandbits(1), 255, rng.randint(1, top) | (rng.getrandbits(1) << 22))
    return a, b, c


def shift_distance(fmt, form, rng):
    # The partial sits a chosen distance above or below the products, so that
    # shifts of 47, 48, 49, 63, 64 and beyond are taken
    count = fp.DOT_TERMS[fmt]
    ea = form.bias + rng.randint(-1, 1)
    a = [finite(form, rng, rng.getrandbits(1), ea) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    gap = rng.choice((46, 47, 48, 49, 50, 62, 63, 64, 65, 100, 200))
    if rng.getrandbits(1):
        exp = min(127 + 2 + gap, 254)
    else:
        exp = max(127 + 2 - gap, 1)
    return a, b, fp32(rng.getrandbits(1), exp, rng.getrandbits(23) | 1)


def sticky_each(fmt, form, rng):
    # One addend far above the others, so every other addend loses low bits
    count = fp.DOT_TERMS[fmt]
    a = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias) for _ in range(count)]
    big = rng.randrange(count + 1)
    if big == count:
        c = fp32(rng.getrandbits(1), min(127 + rng.randint(40, 60), 254), rng.getrandbits(23))
    else:
        a[big] = finite(form, rng, rng.getrandbits(1), (1 << form.exp_bits) - 2)
        b[big] = finite(form, rng, rng.getrandbits(1), (1 << form.exp_bits) - 2)
        c = fp32(rng.getrandbits(1), 127, rng.getrandbits(23) | 1)
    for i in range(count):
        if i != big:
            a[i] |= 1
    return a, b, c


FLOAT_CORNERS = (inf_times_zero, cancellation, flush_tiny, overflow, nan_inputs, shift_distance, sticky_each)


def int8_wrap(rng):
    # Partials at the INT32 limits with products that push across them
    a_signed, b_signed = modes(rng)
    a = [rng.choice((0x7F, 0x80, 0xFF, 0x81)) for _ in range(4)]
    b = [rng.choice((0x7F, 0x80, 0xFF, 0x81)) for _ in range(4)]
    c = rng.choice((0x7FFFFFFF, 0x80000000, 0x7FFF0000, 0x80000001, 0xFFFFFFFF, 0))
    return a_signed, b_signed, fp.join_dword(fp.FMT_INT8, a), fp.join_dword(fp.FMT_INT8, b), c


def corner_lines(seed, repeat):
    rng = random.Random(seed)
    lines = []
    for _ in range(repeat):
        for fmt in FLOAT_FORMATS:
            form = fp.ELEM_FORMATS[fmt]
            for corner in FLOAT_CORNERS:
                a, b, c = corner(fmt, form, rng)
                in_flush, out_flush = modes(rng)
                a_word = fp.join_dword(fmt, a)
                b_word = fp.join_dword(fmt, b)
                r, flags = fp.lp_stage(fmt, in_flush, out_flush, 0, 0, a_word, b_word, c)
                lines.append(f"{fmt:x} {in_flush} {out_flush} 0 0 {a_word:08x} {b_word:08x} {c:08x} {r:08x} {flags:x}")
        a_signed, b_signed, a_word, b_word, c = int8_wrap(rng)
        in_flush, out_flush = modes(rng)
        r, flags = fp.lp_stage(fp.FMT_INT8, in_flush, out_flush, a_signed, b_signed, a_word, b_word, c)
        lines.append(f"{fp.FMT_INT8:x} {in_flush} {out_flush} {a_signed} {b_signed} {a_word:08x} {b_word:08x} {c:08x} {r:08x} {flags:x}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=100)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.out, "w") as out:
        out.write("# LP cell corners from cell_corners.py\n")
        out.write("\n".join(corner_lines(args.seed, args.repeat)) + "\n")


if __name__ == "__main__":
    main()
