#!/usr/bin/env python3
"""Vector generator for the DP cell unit testbench."""

import argparse
import random

import softfloatpy as sf

FMT_FP64 = 8
FMT_FP32 = 9

FLAG_NV = 1
FLAG_OF = 2
FLAG_UF = 4
FLAG_NX = 8


class Form:
    def __init__(self, code, exp_bits, frac_bits):
        self.code = code
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.width = 1 + exp_bits + frac_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.exp_max = (1 << exp_bits) - 1
        self.frac_mask = (1 << frac_bits) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.qnan = (self.exp_max << frac_bits) | (1 << (frac_bits - 1))

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_bits) | (frac & self.frac_mask)

    def fields(self, bits):
        sign = bits >> (self.width - 1)
        return sign, (bits >> self.frac_bits) & self.exp_max, bits & self.frac_mask

    def is_denormal(self, bits):
        _, exp, frac = self.fields(bits)
        return exp == 0 and frac != 0

    def is_nan(self, bits):
        _, exp, frac = self.fields(bits)
        return exp == self.exp_max and frac != 0


FP64 = Form(FMT_FP64, 11, 52)
FP32 = Form(FMT_FP32, 8, 23)


def sf_flags():
    raw = sf.get_exception_flags()
    flags = 0
    if raw & sf.ExceptionFlag.INVALID:
        flags |= FLAG_NV
    if raw & sf.ExceptionFlag.OVERFLOW:
        flags |= FLAG_OF
    if raw & sf.ExceptionFlag.UNDERFLOW:
        flags |= FLAG_UF
    if raw & sf.ExceptionFlag.INEXACT:
        flags |= FLAG_NX
    return flags


def sf_fma(form, a, b, c):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if form is FP64:
        kind = sf.Float64
        result = sf.f64_mul_add(*(kind.from_bytes(x.to_bytes(8, "big")) for x in (a, b, c)))
    else:
        kind = sf.Float32
        result = sf.f32_mul_add(*(kind.from_bytes(x.to_bytes(4, "big")) for x in (a, b, c)))
    return int.from_bytes(result.to_bytes(), "big"), sf_flags()


def sf_mul(form, a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_exception_flags(0)
    if form is FP64:
        result = sf.f64_mul(*(sf.Float64.from_bytes(x.to_bytes(8, "big")) for x in (a, b)))
    else:
        result = sf.f32_mul(*(sf.Float32.from_bytes(x.to_bytes(4, "big")) for x in (a, b)))
    return int.from_bytes(result.to_bytes(), "big")


def reference(form, in_flush, out_flush, a, b, c):
    """fma with the denormal modes applied around SoftFloat."""
    if in_flush:
        a, b, c = (x & form.sign_bit if form.is_denormal(x) else x for x in (a, b, c))
    r, flags = sf_fma(form, a, b, c)
    if form.is_nan(r):
        r = form.qnan
    elif out_flush and form.is_denormal(r):
        r &= form.sign_bit
        flags |= FLAG_UF | FLAG_NX
    return r, flags


class Picker:
    def __init__(self, rng, form):
        self.rng = rng
        self.form = form

    def sign(self):
        return self.rng.getrandbits(1)

    def frac(self):
        f = self.form
        kind = self.rng.randrange(6)
        if kind == 0:
            return 0
        if kind == 1:
            return f.frac_mask
        if kind == 2:
            return 1 << self.rng.randrange(f.frac_bits)
        if kind == 3:
            # Short significand, so products are often exact or ties
            bits = self.rng.randrange(1, (f.frac_bits + 1) // 2)
            return (self.rng.getrandbits(bits) << (f.frac_bits - bits)) & f.frac_mask
        return self.rng.getrandbits(f.frac_bits)

    def finite(self, exp_lo=1, exp_hi=None):
        f = self.form
        if exp_hi is None:
            exp_hi = f.exp_max - 1
        return f.pack(self.sign(), self.rng.randint(exp_lo, exp_hi), self.frac())

    def denormal(self):
        f = self.form
        return f.pack(self.sign(), 0, self.frac() or 1)

    def special(self):
        f = self.form
        kind = self.rng.randrange(12)
        if kind == 0:
            return f.pack(self.sign(), 0, 0)
        if kind == 1:
            return f.pack(self.sign(), f.exp_max, 0)
        if kind == 2:
            quiet = 1 << (f.frac_bits - 1)
            return f.pack(self.sign(), f.exp_max, quiet | self.rng.getrandbits(8))
        if kind == 3:
            return f.pack(self.sign(), f.exp_max, self.rng.randint(1, (1 << (f.frac_bits - 1)) - 1))
        if kind == 4:
            return self.denormal()
        if kind == 5:
            return f.pack(self.sign(), 0, 1)
        if kind == 6:
            return f.pack(self.sign(), 1, 0)
        if kind == 7:
            return f.pack(self.sign(), f.exp_max - 1, f.frac_mask)
        if kind == 8:
            return f.pack(self.sign(), f.bias, 0)
        return self.finite()

    def any(self):
        kind = self.rng.randrange(4)
        if kind == 0:
            return self.special()
        if kind == 1:
            return self.finite(max(1, self.form.bias - 20), self.form.bias + 20)
        return self.finite()


def case(rng, form):
    """One (a, b, c) triple from a mix of corner classes."""
    p = Picker(rng, form)
    bias = form.bias
    kind = rng.randrange(16)
    if kind == 0:
        return p.any(), p.any(), p.any()
    if kind == 1:
        # Exact or massive cancellation against the rounded product
        a = p.finite(bias - 40, bias + 40)
        b = p.finite(bias - 40, bias + 40)
        c = sf_mul(form, a, b) ^ form.sign_bit
        if rng.randrange(2):
            c ^= rng.getrandbits(3)
        return a, b, c
    if kind == 2:
        # Overflow
        a = p.finite(form.exp_max - 40, form.exp_max - 1)
        b = p.finite(bias, bias + 40)
        return a, b, p.any()
    if kind == 3:
        # Sums near the smallest normal number
        c = form.pack(p.sign(), rng.choice((0, 1, 1, 2)), rng.choice(
            (0, 1, 2, form.frac_mask, form.frac_mask - 1, rng.getrandbits(form.frac_bits))))
        lo = bias - form.frac_bits - 8
        a = p.finite(bias - 4, bias + 4)
        b = p.finite(1, 9)
        if rng.randrange(2):
            b = form.pack(p.sign(), rng.randint(1, 3), p.frac())
        if rng.randrange(3) == 0:
            a = p.finite(max(1, lo), bias - form.frac_bits + 8)
        return a, b, c
    if kind == 4:
        # Products on the denormal boundary
        e = rng.randint(-form.frac_bits - 4, 4)
        ea = rng.randint(max(1, bias - 30), bias + 30)
        eb = max(1, min(form.exp_max - 1, 1 + e + bias - ea))
        a = form.pack(p.sign(), ea, p.frac())
        b = form.pack(p.sign(), eb, p.frac())
        c = rng.choice((p.denormal(), form.pack(p.sign(), 0, 0), p.finite(1, 3)))
        return a, b, c
    if kind == 5:
        # Denormal operands
        return (rng.choice((p.denormal(), p.finite())), rng.choice((p.denormal(), p.finite())),
                rng.choice((p.denormal(), p.any())))
    if kind == 6:
        # Huge exponent gaps either way
        big = p.finite(form.exp_max - 300 if form is FP64 else 200, form.exp_max - 1)
        small = p.finite(1, 60)
        if rng.randrange(2):
            return p.finite(bias - 10, bias + 10), p.finite(bias - 10, bias + 10), rng.choice(
                (big, small))
        return big, p.finite(bias - 10, bias + 10), small
    if kind == 7:
        # Ties, short significands
        a = form.pack(p.sign(), rng.randint(bias - 10, bias + 10),
                      rng.getrandbits(form.frac_bits // 2 + 1) << (form.frac_bits // 2 - 1))
        b = form.pack(p.sign(), rng.randint(bias - 10, bias + 10),
                      rng.getrandbits(form.frac_bits // 2 + 2) << (form.frac_bits // 2 - 2))
        c = rng.choice((0, form.sign_bit, p.finite(bias - 60, bias + 10)))
        return a, b, c
    if kind == 8:
        # Infinity times zero, with or without a NaN addend
        inf = form.pack(p.sign(), form.exp_max, 0)
        zero = rng.choice((form.pack(p.sign(), 0, 0), p.denormal()))
        c = rng.choice((p.special(), form.qnan, form.qnan | form.sign_bit,
                        form.pack(p.sign(), form.exp_max, 1)))
        return (inf, zero, c) if rng.randrange(2) else (zero, inf, c)
    if kind == 9:
        # Zeros of both signs
        def zero():
            return form.pack(p.sign(), 0, 0)

        return (rng.choice((zero(), p.any())), rng.choice((zero(), p.any())),
                rng.choice((zero(), p.denormal())))
    if kind == 11:
        # Just below the smallest normal number, where tininess after rounding
        # differs from tininess before it
        k = rng.randint(0, 20)
        a = form.pack(p.sign(), bias - 1 - k, form.frac_mask - rng.randrange(4))
        b = form.pack(p.sign(), 1 + k, rng.randrange(3))
        c = rng.choice((0, form.sign_bit, form.pack(p.sign(), 0, rng.randint(1, 3))))
        return (a, b, c) if rng.randrange(2) else (b, a, c)
    if kind == 10:
        # Addend just above or below the product
        a = p.finite(bias - 30, bias + 30)
        b = p.finite(bias - 30, bias + 30)
        prod = sf_mul(form, a, b)
        _, pe, _ = form.fields(prod)
        ce = max(1, min(form.exp_max - 1, pe + rng.randint(-2 * form.frac_bits - 8,
                                                            2 * form.frac_bits + 8)))
        return a, b, form.pack(p.sign(), ce, p.frac())
    return p.finite(), p.finite(), p.finite()


# Operations of the flip campaign, first in the file: an effective
# subtraction, an addend with sticky bits, a result below the denormal grid,
# a binary32 operation, a partial far above the product, and two small
# products with a zero partial (a zero B and the smallest denormal A), where a
# cleared pair bit turns the sum negative
FLIP_OPS = (
    (FP64, 0x3FF8123456789ABC, 0x40045555AAAA3333, 0xC01F0F0F12345678),
    (FP64, 0x4010000000000001, 0x3FF123456789ABCD, 0x3C80000000000003),
    (FP64, 0x0018000000000001, 0x3CD0000000000007, 0x0000000000000000),
    (FP32, 0x123456783FC00001, 0x9ABCDEF040490FDB, 0x55555555C0A00003),
    (FP64, 0x3FF0000000000003, 0x3FF0000000000005, 0x4340000000000001),
    (FP64, 0x3FF5555555555555, 0x0000000000000000, 0x0000000000000000),
    (FP64, 0x0000000000000001, 0x3FFAAAAAAAAAAAAB, 0x0000000000000000),
)


def directed(form):
    """Corner triples written ahead of the random ones."""
    bias = form.bias
    fb = form.frac_bits
    top = form.exp_max - 1

    def num(sign, exp, frac=0):
        return form.pack(sign, exp, frac)

    one = num(0, bias)
    two = num(0, bias + 1)
    half = num(0, bias - 1)
    three_halves = num(0, bias, 1 << (fb - 1))
    three = num(0, bias + 1, 1 << (fb - 1))
    inf = num(0, form.exp_max)
    qnan = form.qnan
    snan = num(0, form.exp_max, 1)
    zero = 0
    neg_zero = form.sign_bit
    max_finite = num(0, top, form.frac_mask)
    min_normal = num(0, 1)
    min_denormal = num(0, 0, 1)
    max_denormal = num(0, 0, form.frac_mask)
    neg = form.sign_bit
    cases = [
        # Infinity times zero, beside every kind of addend
        (inf, zero, one), (zero, inf | neg, qnan), (inf, neg_zero, snan), (inf, zero, inf | neg),
        (max_denormal, inf, one),
        # Exact cancellation and the sign of zero
        (three_halves, two, three | neg), (three_halves | neg, two, three), (zero, one, neg_zero),
        (neg_zero, one, neg_zero), (neg_zero, one, zero), (zero | neg, neg_zero, zero),
        (one, one, one | neg), (max_finite, one, max_finite | neg),
        # Results on both sides of the denormal boundary
        (min_normal, half, zero), (min_normal, half, neg_zero), (min_normal | neg, half, zero),
        (max_denormal, one, min_denormal), (min_normal, one, min_denormal | neg),
        (num(0, bias, form.frac_mask), min_normal, zero),
        (num(0, bias - 1, form.frac_mask), min_normal, zero),
        (min_denormal, half, zero), (min_denormal, num(0, bias - 2), min_denormal),
        # Overflow threshold
        (max_finite, one, num(0, top - fb - 1)), (max_finite, one, num(0, top - fb - 2)),
        (max_finite, one, num(0, top - fb - 1, 1)), (max_finite, two, zero),
        (max_finite, one, max_finite), (max_finite | neg, one, max_finite | neg),
        (num(0, top, form.frac_mask - 1), one, num(0, top - fb - 1)),
        # NaN inputs, quiet and signaling, in every position
        (qnan, one, one), (one, qnan | neg, one), (one, one, qnan), (snan, one, one),
        (one, snan | neg, one), (one, one, snan), (qnan, snan, qnan), (snan, inf, zero),
        (inf, one, inf | neg), (inf | neg, one, inf),
        # Largest alignment distances both ways
        (max_finite, max_finite, min_denormal), (min_denormal, min_denormal, max_finite),
        (min_denormal, min_denormal, max_finite | neg), (max_finite, one, min_denormal | neg),
        (min_denormal, min_denormal, min_denormal), (min_denormal, one, max_finite),
        # Products far below the denormal range with a zero addend
        (min_denormal, min_denormal, zero), (min_denormal | neg, min_denormal, neg_zero),
        (min_normal, min_normal, zero), (min_normal, min_denormal, neg_zero),
        (min_denormal, half, neg_zero), (max_denormal, min_normal, zero),
        # Sticky-only addends at and past the frame edge
        (one, one, num(0, bias - 2 * fb - 3)), (one, one, num(1, bias - 2 * fb - 4)),
        (one, one, num(0, max(1, bias - 110), form.frac_mask)),
        (one, one, num(1, max(1, bias - 111), 1)), (one, one, num(0, max(1, bias - 112))),
        (one, one, num(0, max(1, bias - 164))), (three, three, num(1, max(1, bias - 200))),
    ]
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    with open(args.out, "w", encoding="ascii") as out:
        out.write("# fmt inflush outflush a b c r flags\n")
        for form, a, b, c in FLIP_OPS:
            mask = (1 << form.width) - 1
            r, flags = reference(form, 0, 0, a & mask, b & mask, c & mask)
            out.write(f"{form.code:x} 0 0 {a:016x} {b:016x} {c:016x} {r:016x} {flags:x}\n")
        for form in (FP64, FP32):
            for a, b, c in directed(form):
                for in_flush in (0, 1):
                    for out_flush in (0, 1):
                        r, flags = reference(form, in_flush, out_flush, a, b, c)
                        out.write(f"{form.code:x} {in_flush} {out_flush} "
                                  f"{a:016x} {b:016x} {c:016x} {r:016x} {flags:x}\n")
        for _ in range(args.count):
            form = FP64 if rng.randrange(3) else FP32
            in_flush = rng.randrange(3) == 0
            out_flush = rng.randrange(3) == 0
            a, b, c = case(rng, form)
            r, flags = reference(form, in_flush, out_flush, a, b, c)
            if form is FP32:
                # The high half of every binary32 operand is ignored
                a |= rng.getrandbits(32) << 32
                b |= rng.getrandbits(32) << 32
                c |= rng.getrandbits(32) << 32
            out.write(f"{form.code:x} {int(in_flush)} {int(out_flush)} "
                      f"{a:016x} {b:016x} {c:016x} {r:016x} {flags:x}\n")


if __name__ == "__main__":
    main()
