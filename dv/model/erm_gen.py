#!/usr/bin/env python3
"""Vector generator for the Ermine-DPAS cell and top-level testbenches."""

import argparse
import os
import random
import sys
from fractions import Fraction

import erm_fp as fp
import erm_model as model

FP32_MAX_EXP = 254
FP64_FORMAT = fp.ElemFormat("fp64", 64, 11, 52, False)
DP_FORMS = {fp.FMT_FP64: FP64_FORMAT, fp.FMT_FP32: fp.FP32_FORMAT}

# Stochastic rounding fields of the LP command word
CMD_SR_BIT = 13
CMD_SEED_LSB = 24

# Formats of release 1.0, which keep the older vector sets unchanged
RELEASE_LP_FORMATS = (fp.FMT_BF16, fp.FMT_FP16, fp.FMT_E4M3, fp.FMT_E5M2, fp.FMT_INT8)
FP_LP_FORMATS = (fp.FMT_BF16, fp.FMT_FP16, fp.FMT_E4M3, fp.FMT_E5M2)
INT_FORMATS = (fp.FMT_INT8, fp.FMT_INT4)


def sr_fields(sr, seed):
    return (sr << CMD_SR_BIT) | ((seed & 0xFFFF) << CMD_SEED_LSB)


def pack(form, sign, exp, frac):
    return (sign << (form.width - 1)) | (exp << form.frac_bits) | frac


def exp_max(form):
    """Largest biased exponent of a finite value."""
    if form.fn_nan or form.finite:
        return (1 << form.exp_bits) - 1
    return (1 << form.exp_bits) - 2


def frac_max(form, exp):
    if form.fn_nan and exp == (1 << form.exp_bits) - 1:
        return (1 << form.frac_bits) - 2
    return (1 << form.frac_bits) - 1


def finite(form, rng, sign, exp):
    """Finite value with the biased exponent clamped to the normal range."""
    exp = min(max(exp, 1), exp_max(form))
    return pack(form, sign, exp, rng.randint(0, frac_max(form, exp)))


def denormal(form, rng, sign):
    return pack(form, sign, 0, rng.randint(1, (1 << form.frac_bits) - 1))


def qnan(form, rng, sign):
    # The formats without a NaN give their largest value instead
    if form.finite:
        return largest(form, sign)
    top = (1 << form.exp_bits) - 1
    if form.fn_nan:
        return pack(form, sign, top, (1 << form.frac_bits) - 1)
    low = rng.randint(0, (1 << (form.frac_bits - 1)) - 1)
    return pack(form, sign, top, (1 << (form.frac_bits - 1)) | low)


def snan(form, rng, sign):
    if form.fn_nan or form.finite:
        return qnan(form, rng, sign)
    top = (1 << form.exp_bits) - 1
    return pack(form, sign, top, rng.randint(1, (1 << (form.frac_bits - 1)) - 1))


def infinity(form, sign):
    # E4M3 has no infinity, so its largest value stands in
    if form.fn_nan or form.finite:
        return pack(form, sign, exp_max(form), frac_max(form, exp_max(form)))
    return pack(form, sign, (1 << form.exp_bits) - 1, 0)


def largest(form, sign):
    exp = exp_max(form)
    return pack(form, sign, exp, frac_max(form, exp))


def random_value(form, rng, special_rate=0.08):
    """One value of a format from a mix weighted towards the corners."""
    sign = rng.getrandbits(1)
    pick = rng.random()
    if pick < special_rate:
        kind = rng.randrange(4)
        if kind == 0:
            return infinity(form, sign)
        if kind == 1:
            return qnan(form, rng, sign)
        if kind == 2:
            return snan(form, rng, sign)
        return largest(form, sign)
    pick = rng.random()
    if pick < 0.08:
        return pack(form, sign, 0, 0)
    if pick < 0.18:
        return denormal(form, rng, sign)
    if pick < 0.26:
        return finite(form, rng, sign, rng.choice((1, 2, exp_max(form), exp_max(form) - 1)))
    if pick < 0.70:
        return finite(form, rng, sign, form.bias + rng.randint(-3, 3))
    return finite(form, rng, sign, rng.randint(1, exp_max(form)))


def random_int8_elem(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.choice((0x00, 0x01, 0x7F, 0x80, 0x81, 0xFF))
    return rng.getrandbits(8)


def random_int4_elem(rng):
    if rng.random() < 0.3:
        return rng.choice((0x0, 0x1, 0x7, 0x8, 0x9, 0xF))
    return rng.getrandbits(4)


def random_int32(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.choice((0, 1, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0x7FFF0000, 0xFFFF8000))
    return rng.getrandbits(32)


def fp32_exact_bits(value):
    """FP32 bits of a rational value if it is exactly representable, else None."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    mag = abs(value)
    num, den = mag.numerator, mag.denominator
    if den & (den - 1):
        return None
    lsb_exp = -(den.bit_length() - 1)
    bits, flags = fp.round_fp32(sign, num, lsb_exp, False, False)
    if flags:
        return None
    return bits


def product_value(fmt, a_elem, b_elem):
    da = fp.decode_elem(fmt, a_elem, False)
    db = fp.decode_elem(fmt, b_elem, False)
    sign, sig, top, width = fp.product_addend(fmt, da, db)
    value = Fraction(sig) * Fraction(2) ** (top - width)
    return -value if sign else value


# Cell scenarios
def scenario_random(fmt, form, rng, count):
    a = [random_value(form, rng) for _ in range(count)]
    b = [random_value(form, rng) for _ in range(count)]
    return a, b, random_value(fp.FP32_FORMAT, rng, 0.05)


def scenario_cluster(fmt, form, rng, count):
    a = [finite(form, rng, rng.getrandbits(1), form.bias + rng.randint(-2, 2)) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias + rng.randint(-2, 2)) for _ in range(count)]
    if rng.random() < 0.2:
        c = pack(fp.FP32_FORMAT, rng.getrandbits(1), 0, 0)
    else:
        c = finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), 127 + rng.randint(-3, 4))
    return a, b, c


def scenario_cancel(fmt, form, rng, count):
    a, b, c = scenario_cluster(fmt, form, rng, count)
    if rng.random() < 0.5:
        # Pairwise cancelling products
        for i in range(0, count, 2):
            a[i + 1] = a[i] ^ (1 << (form.width - 1))
            b[i + 1] = b[i]
        c = pack(fp.FP32_FORMAT, rng.getrandbits(1), 0, 0)
        return a, b, c
    # C cancels the product sum
    total = sum(product_value(fmt, x, y) for x, y in zip(a, b))
    bits = fp32_exact_bits(-total)
    if bits is None:
        return a, b, c
    return a, b, bits


def scenario_infzero(fmt, form, rng, count):
    a, b, c = scenario_random(fmt, form, rng, count)
    pos = rng.randrange(count)
    inf_elem = infinity(form, rng.getrandbits(1))
    zero_elem = pack(form, rng.getrandbits(1), 0, 0) if rng.random() < 0.6 else denormal(form, rng, rng.getrandbits(1))
    if rng.getrandbits(1):
        a[pos], b[pos] = inf_elem, zero_elem
    else:
        a[pos], b[pos] = zero_elem, inf_elem
    return a, b, c


def scenario_overflow(fmt, form, rng, count):
    sign = rng.getrandbits(1)
    top = exp_max(form)
    a = [finite(form, rng, sign if rng.random() < 0.8 else rng.getrandbits(1), top - rng.randint(0, 2)) for _ in range(count)]
    b = [finite(form, rng, 0, top - rng.randint(0, 2)) for _ in range(count)]
    c = finite(fp.FP32_FORMAT, rng, sign, fp32_top_exp(rng))
    return a, b, c


def fp32_top_exp(rng):
    return FP32_MAX_EXP - rng.randint(0, 2)


def scenario_tiny(fmt, form, rng, count):
    a = []
    b = []
    for i in range(count):
        sign = rng.getrandbits(1)
        if fmt == fp.FMT_BF16:
            # Product exponent near the bottom of the FP32 range
            target = rng.randint(-160, -118)
            ea = rng.randint(max(-126, target - 127), min(127, target + 126))
            eb = target - ea
            a.append(finite(form, rng, sign, form.bias + ea))
            b.append(finite(form, rng, rng.getrandbits(1), form.bias + eb))
        else:
            a.append(random_value(form, rng, 0.0))
            b.append(pack(form, rng.getrandbits(1), 0, 0))
    if fmt != fp.FMT_BF16 and rng.random() < 0.5:
        a[1] = a[0] ^ (1 << (form.width - 1))
        b[0] = b[1] = finite(form, rng, 0, form.bias)
    if rng.random() < 0.6:
        c = denormal(fp.FP32_FORMAT, rng, rng.getrandbits(1))
    else:
        c = finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), rng.randint(1, 3))
    return a, b, c


def scenario_gap(fmt, form, rng, count):
    a = [finite(form, rng, rng.getrandbits(1), form.bias + rng.randint(-2, 2)) for _ in range(count)]
    b = [finite(form, rng, rng.getrandbits(1), form.bias + rng.randint(-2, 2)) for _ in range(count)]
    prod_top = 2
    gap = rng.choice((46, 47, 48, 49, 50, 60, 80, 120))
    pick = rng.randrange(3)
    if pick == 0:
        # C far above the products
        c = finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), min(prod_top + 126 + gap, FP32_MAX_EXP))
    elif pick == 1:
        # C far below the products
        c = finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), max(prod_top + 126 - gap, 1))
    else:
        # One product far above the rest
        big = exp_max(form)
        a[0] = finite(form, rng, rng.getrandbits(1), big)
        b[0] = finite(form, rng, rng.getrandbits(1), big)
        for i in range(1, count):
            a[i] = finite(form, rng, rng.getrandbits(1), rng.randint(1, 3))
        c = finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), rng.randint(1, 100))
    return a, b, c


def scenario_zeros(fmt, form, rng, count):
    a = []
    b = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.5:
            a.append(pack(form, rng.getrandbits(1), 0, 0))
            b.append(random_value(form, rng, 0.0))
        elif pick < 0.8:
            a.append(random_value(form, rng, 0.0))
            b.append(pack(form, rng.getrandbits(1), 0, 0))
        else:
            a.append(denormal(form, rng, rng.getrandbits(1)))
            b.append(denormal(form, rng, rng.getrandbits(1)))
    if rng.random() < 0.7:
        c = pack(fp.FP32_FORMAT, rng.getrandbits(1), 0, 0)
    else:
        c = denormal(fp.FP32_FORMAT, rng, rng.getrandbits(1))
    return a, b, c


def scenario_denormal(fmt, form, rng, count):
    a = [denormal(form, rng, rng.getrandbits(1)) if rng.random() < 0.6 else random_value(form, rng, 0.0) for _ in range(count)]
    b = [denormal(form, rng, rng.getrandbits(1)) if rng.random() < 0.6 else random_value(form, rng, 0.0) for _ in range(count)]
    c = denormal(fp.FP32_FORMAT, rng, rng.getrandbits(1)) if rng.random() < 0.6 else random_value(fp.FP32_FORMAT, rng, 0.0)
    return a, b, c


SCENARIOS = (
    (scenario_random, 25),
    (scenario_cluster, 12),
    (scenario_cancel, 12),
    (scenario_infzero, 6),
    (scenario_overflow, 8),
    (scenario_tiny, 10),
    (scenario_gap, 12),
    (scenario_zeros, 7),
    (scenario_denormal, 8),
)


def cell_operands(fmt, rng):
    """One stage's operands (a dword, b dword, c) and modes for one lane."""
    in_flush = rng.getrandbits(1)
    out_flush = rng.getrandbits(1)
    a_signed = rng.getrandbits(1)
    b_signed = rng.getrandbits(1)
    if fmt == fp.FMT_INT8:
        a = fp.join_dword(fmt, [random_int8_elem(rng) for _ in range(4)])
        b = fp.join_dword(fmt, [random_int8_elem(rng) for _ in range(4)])
        return (in_flush, out_flush, a_signed, b_signed, a, b, random_int32(rng))
    if fmt == fp.FMT_INT4:
        a = fp.join_dword(fmt, [random_int4_elem(rng) for _ in range(8)])
        b = fp.join_dword(fmt, [random_int4_elem(rng) for _ in range(8)])
        return (in_flush, out_flush, a_signed, b_signed, a, b, random_int32(rng))
    form = fp.ELEM_FORMATS[fmt]
    count = fp.DOT_TERMS[fmt]
    funcs = [f for f, _ in SCENARIOS]
    weights = [w for _, w in SCENARIOS]
    scenario = rng.choices(funcs, weights)[0]
    a, b, c = scenario(fmt, form, rng, count)
    return (in_flush, out_flush, a_signed, b_signed, fp.join_dword(fmt, a), fp.join_dword(fmt, b), c)


# Block-scaled cell rows
MX_CELL_FORMATS = (fp.FMT_E4M3, fp.FMT_E5M2, fp.FMT_INT8) + fp.MXFP_FORMATS
MX_CELL_NAMES = {"e2m1": fp.FMT_E2M1, "e2m3": fp.FMT_E2M3, "e3m2": fp.FMT_E3M2, "mxint8": fp.FMT_INT8}
CELL_STAGES = 8
CELL_LANES = 16
CELL_ROWS = 8
CELL_RUN = 64


def random_scale(rng):
    """An E8M0 scale, mostly near 2^0, with the ends and the NaN code."""
    pick = rng.random()
    if pick < 0.3:
        return fp.SCALE_BIAS
    if pick < 0.45:
        return rng.choice((0, 1, 126, 128, 253, 254, fp.SCALE_NAN))
    if pick < 0.85:
        return fp.SCALE_BIAS + rng.randint(-24, 24)
    return rng.randint(0, 254)


def mx_cell_operands(fmt, rng):
    """Modes, a, b and c of one block-scaled stage. MXINT8 takes an FP32 partial."""
    if fmt != fp.FMT_INT8:
        return cell_operands(fmt, rng)
    a = fp.join_dword(fmt, [random_int8_elem(rng) for _ in range(4)])
    b = fp.join_dword(fmt, [random_int8_elem(rng) for _ in range(4)])
    pick = rng.random()
    if pick < 0.3:
        c = moderate_value(fp.FP32_FORMAT, rng, 6)
    elif pick < 0.4:
        # C cancels the product sum
        total = sum(fp.int8_signed(x) * fp.int8_signed(y) for x, y in zip(fp.split_dword(fmt, a), fp.split_dword(fmt, b)))
        c = fp32_exact_bits(Fraction(-total, 1 << 12))
    elif pick < 0.47:
        # Zero products are +0, so a -0 partial must not survive
        a = 0
        c = 0x80000000
    else:
        c = random_value(fp.FP32_FORMAT, rng, 0.05)
    modes = tuple(rng.getrandbits(1) for _ in range(4))
    return modes + (a, b, c)


def mx_cell_lines(fmt_name, seed, count):
    """Rows with the stage's scale bytes, placed in runs of one stage and lane
    as the cell testbench takes them:
    fmt in_flush out_flush a_signed b_signed sr seed row stage lane mx xa xb a b c result flags
    """
    rng = random.Random(seed)
    places = []
    lines = []
    for index in range(count):
        if index % CELL_RUN == 0:
            if not places:
                places = [(stage, lane) for stage in range(CELL_STAGES) for lane in range(CELL_LANES)]
                rng.shuffle(places)
            stage, lane = places.pop()
        if fmt_name == "mx":
            fmt = rng.choice(MX_CELL_FORMATS)
            mx = int(rng.random() < 0.9 or fmt == fp.FMT_INT8)
        else:
            fmt = MX_CELL_NAMES[fmt_name]
            mx = int(fmt == fp.FMT_INT8 or rng.random() < 0.75)
        in_flush, out_flush, a_signed, b_signed, a, b, c = mx_cell_operands(fmt, rng)
        a = junk_pad(fmt, rng, a)
        b = junk_pad(fmt, rng, b)
        xa = random_scale(rng)
        xb = random_scale(rng)
        if fp.SCALE_NAN in (xa, xb) and rng.random() < 0.3:
            c = snan(fp.FP32_FORMAT, rng, rng.getrandbits(1))
        sr = rng.getrandbits(1)
        r = rng.getrandbits(16)
        row = rng.randrange(CELL_ROWS)
        seed_word = fp.seed_for(r, row, stage, lane)
        result, flags = fp.lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a, b, c, sr=sr, r=r, mx=mx, xa=xa, xb=xb)
        lines.append(
            f"{fmt:x} {in_flush} {out_flush} {a_signed} {b_signed} {sr} {seed_word:04x} {row:x} {stage:x} {lane:x} "
            f"{mx} {xa:02x} {xb:02x} {a:08x} {b:08x} {c:08x} {result:08x} {flags:x}"
        )
    return lines


def cell_vectors(fmt_name, seed, count):
    if fmt_name in MX_CELL_NAMES or fmt_name == "mx":
        return mx_cell_lines(fmt_name, seed, count)
    rng = random.Random(seed)
    lines = []
    for _ in range(count):
        if fmt_name == "mixed":
            fmt = rng.choice(RELEASE_LP_FORMATS)
        else:
            fmt = fp.FMT_CODES[fmt_name]
        in_flush, out_flush, a_signed, b_signed, a, b, c = cell_operands(fmt, rng)
        r, flags = fp.lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a, b, c)
        lines.append(f"{fmt:x} {in_flush} {out_flush} {a_signed} {b_signed} {a:08x} {b:08x} {c:08x} {r:08x} {flags:x}")
    return lines



# Top-level operand data
def moderate_value(form, rng, spread):
    pick = rng.random()
    sign = rng.getrandbits(1)
    if pick < 0.03:
        return pack(form, sign, 0, 0)
    if pick < 0.04:
        return denormal(form, rng, sign)
    return finite(form, rng, sign, form.bias + rng.randint(-spread, spread))


def lp_element(fmt, rng, spicy):
    if fmt == fp.FMT_INT8:
        return random_int8_elem(rng)
    if fmt == fp.FMT_INT4:
        return random_int4_elem(rng)
    form = fp.ELEM_FORMATS[fmt]
    if spicy and rng.random() < 0.03:
        return random_value(form, rng, 0.5)
    return moderate_value(form, rng, 4 if form.exp_bits > 4 else 2)


def lp_c_value(fmt, rng, spicy):
    if fmt in INT_FORMATS:
        return random_int32(rng)
    if spicy and rng.random() < 0.05:
        return random_value(fp.FP32_FORMAT, rng, 0.3)
    return moderate_value(fp.FP32_FORMAT, rng, 8)


def lp_dword(fmt, rng, spicy):
    width = fp.ELEM_WIDTH[fmt]
    return fp.join_dword(fmt, [lp_element(fmt, rng, spicy) for _ in range(32 // width)])


def pack_words(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


class Item:
    """One instruction block of a vector file: its command and the packets sent with it."""

    def __init__(self, word, comment=""):
        self.word = word
        self.comment = comment
        self.packets = {"a": [], "b": [], "c": []}

    def add_packet(self, port, tid, rows, users=None):
        users = users or [0] * len(rows)
        beats = [model.Beat(int(i == len(rows) - 1), tid, data, user) for i, (data, user) in enumerate(zip(rows, users))]
        self.packets[port].append(beats)


def random_operands(fmt, rows, rng, spicy):
    if fmt in fp.DP_FORMATS:
        return dp_operands(fmt, rows, rng, spicy)
    a_rows = [pack_words([lp_dword(fmt, rng, spicy) for _ in range(8)], 32) for _ in range(rows)]
    b_beats = [pack_words([lp_dword(fmt, rng, spicy) for _ in range(16)], 32) for _ in range(8)]
    c_rows = [pack_words([lp_c_value(fmt, rng, spicy) for _ in range(16)], 32) for _ in range(rows)]
    return a_rows, b_beats, c_rows


# DP operand data
def dp_scale(fmt, rng):
    """Exponent window of one DP instruction: centre of A, centre of B, spread."""
    form = DP_FORMS[fmt]
    pick = rng.random()
    if pick < 0.6:
        return 0, 0, 4
    # Products and partials near the bottom of the normal range
    low = 1 - form.bias
    if pick < 0.8:
        return low // 2 - 8, low // 2 - 8, 3
    # Products near the overflow threshold
    high = form.bias + 1
    return high // 2, high // 2 - 1, 2


def dp_value(fmt, rng, centre, spread, spicy):
    form = DP_FORMS[fmt]
    if spicy and rng.random() < 0.03:
        return random_value(form, rng, 0.5)
    pick = rng.random()
    sign = rng.getrandbits(1)
    if pick < 0.03:
        return pack(form, sign, 0, 0)
    if pick < 0.05:
        return denormal(form, rng, sign)
    return finite(form, rng, sign, form.bias + centre + rng.randint(-spread, spread))


def dp_word(fmt, rng, value):
    """A binary32 value sits in the low half, and the high half carries junk."""
    if fmt == fp.FMT_FP32:
        return (rng.getrandbits(32) << 32) | value
    return value


def dp_operands(fmt, rows, rng, spicy):
    a_exp, b_exp, spread = dp_scale(fmt, rng)
    c_exp = a_exp + b_exp

    def word(centre):
        return dp_word(fmt, rng, dp_value(fmt, rng, centre, spread, spicy))

    a_rows = [pack_words([word(a_exp) for _ in range(8)], 64) for _ in range(rows)]
    b_beats = [pack_words([word(b_exp) for _ in range(8)], 64) for _ in range(4)]
    c_rows = [pack_words([word(c_exp) for _ in range(4)], 64) for _ in range(rows)]
    return a_rows, b_beats, c_rows


def good_item(rng, fmt, rows, tag, c_zero=0, spicy=None, comment="", extra=0):
    """A legal instruction with random modes and data."""
    if spicy is None:
        spicy = rng.random() < 0.25
    word = model.encode_command(
        fmt,
        rows,
        tag,
        in_flush=rng.getrandbits(1),
        out_flush=rng.getrandbits(1),
        a_signed=rng.getrandbits(1),
        b_signed=rng.getrandbits(1),
        c_zero=c_zero,
        extra=extra,
    )
    item = Item(word, comment)
    a_rows, b_beats, c_rows = random_operands(fmt, rows, rng, spicy)
    item.add_packet("a", tag, a_rows)
    item.add_packet("b", tag, b_beats)
    if not c_zero:
        item.add_packet("c", tag, c_rows)
    return item


class TagCounter:
    def __init__(self, start=0):
        self.value = start

    def next(self):
        tag = self.value
        self.value = (self.value + 1) & 0xFF
        return tag


def random_stream(seed, count, formats, c_zero_rate=0.2, rows=None, sr_rate=None):
    """Random instructions. With sr_rate given, that share of them rounds
    stochastically, and every command carries a seed, which a command without
    sr must ignore."""
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    items = []
    for _ in range(count):
        fmt = rng.choice(formats)
        m = rows if rows else rng.randint(1, 8)
        c_zero = int(rng.random() < c_zero_rate)
        extra = 0
        if sr_rate is not None:
            extra = sr_fields(int(rng.random() < sr_rate), rng.getrandbits(16))
        items.append(good_item(rng, fmt, m, tags.next(), c_zero, extra=extra))
    return items


# Transposed and block-scaled instructions
def lane_major(geometry, b_beats):
    """The bt packet that stands for a stage-major B packet, every field kept."""
    full = model.Geometry(geometry.variant)
    return model.b_packet(full, 1, model.b_store(full, 0, b_beats))


def junk_pad(fmt, rng, dword):
    """Random bits 7:6 in each byte of an E2M3 or E3M2 dword, which the block ignores."""
    if fmt not in (fp.FMT_E2M3, fp.FMT_E3M2):
        return dword
    return dword | (rng.getrandbits(32) & 0xC0C0C0C0)


def near_scale(rng, nan_rate=0.02):
    """An E8M0 scale within a few binades of 2^0, the extremes now and then."""
    pick = rng.random()
    if pick < nan_rate:
        return fp.SCALE_NAN
    if pick < 0.06:
        return rng.choice((0, 1, 254))
    return fp.SCALE_BIAS + rng.randint(-6, 6)


def scaled_item(rng, fmt, rows, tag, bt=0, mx=0, c_zero=0, geometry=None, extra=0, comment=""):
    """A legal instruction with random data, its B packet lane-major with bt and
    random block scales on the A and B TUSER with mx."""
    geometry = geometry or model.Geometry()
    flags = (bt << model.CMD_BT_BIT) | (mx << model.CMD_MX_BIT)
    item = good_item(rng, fmt, rows, tag, c_zero, comment=comment, extra=extra | flags)
    a_beats = item.packets["a"][0]
    b_beats = item.packets["b"][0]
    if geometry.variant == model.VARIANT_LP:
        for beat in a_beats + b_beats:
            words = [junk_pad(fmt, rng, model.field(beat.data, index, 32)) for index in range(16)]
            beat.data = pack_words(words, 32)
    if bt:
        for beat, data in zip(b_beats, lane_major(geometry, [beat.data for beat in b_beats])):
            beat.data = data
    if mx:
        for beat in a_beats:
            beat.user = model.a_user_word([near_scale(rng) for _ in range(2)])
        users = model.b_user_words([[near_scale(rng) for _ in range(2)] for _ in range(16)])
        for beat, user in zip(b_beats, users):
            beat.user = user
    elif rng.random() < 0.5:
        # Scales without mx must be ignored
        for beat in a_beats + b_beats:
            beat.user = rng.getrandbits(model.A_USER_W if beat in a_beats else model.B_USER_W)
    return item


def scaled_stream(seed, count, geometry=None, bt_rate=0.5, sr_rate=0.3):
    """Random bt and mx instructions over every format of the build."""
    geometry = geometry or model.Geometry()
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    items = []
    for _ in range(count):
        fmt = rng.choice(geometry.formats)
        bt = int(rng.random() < bt_rate)
        mx = int(fmt in fp.MX_FORMATS and geometry.has_mx and rng.random() < 0.8)
        extra = 0
        if geometry.has_sr:
            extra = sr_fields(int(rng.random() < sr_rate), rng.getrandbits(16))
        c_zero = int(rng.random() < 0.2)
        items.append(scaled_item(rng, fmt, rng.randint(1, 8), tags.next(), bt, mx, c_zero, geometry, extra))
    return items


def review_items(names=("mx1", "mx2", "mx4"), bt_both=True):
    """The block scaling review cases as vector file items."""
    words, streams, cases = model.review_stream(names, bt_both)
    items = []
    offsets = {port: 0 for port in "abc"}
    for word, (case, bt) in zip(words, cases):
        item = Item(word, f"{case.name}{' bt' if bt else ''}")
        command = model.Command(word, model.Geometry())
        for port in "abc":
            count = command.beats(port, model.Geometry())
            item.packets[port].append(streams[port][offsets[port] : offsets[port] + count])
            offsets[port] += count
        items.append(item)
    return items


# Protocol error stream
LP_ILLEGAL = (
    (1 << 7, fp.FMT_BF16, 0, "illegal, reserved bit 7"),
    (0, 11, 0, "illegal, format 11"),
    (0, fp.FMT_FP64, 1, "illegal, binary64 format in the LP build"),
    (1 << 15, fp.FMT_FP16, 1, "illegal, mx with FP16"),
    (1 << 15, fp.FMT_INT4, 0, "illegal, mx with INT4"),
    (1 << 40, fp.FMT_E4M3, 0, "illegal, reserved bit 40"),
    ((1 << 63) | sr_fields(1, 0x1234), fp.FMT_BF16, 0, "illegal, reserved bit 63 beside sr and a seed"),
    (0, 0xF, 0, "illegal, format 15"),
)

DP_ILLEGAL = (
    (1 << 7, fp.FMT_FP64, 0, "illegal, reserved bit 7"),
    (0, fp.FMT_BF16, 0, "illegal, BF16 format in the DP build"),
    (0, fp.FMT_INT8, 1, "illegal, INT8 format in the DP build"),
    (1 << 13, fp.FMT_FP32, 1, "illegal, reserved bit 13"),
    (1 << 40, fp.FMT_FP64, 0, "illegal, reserved bit 40"),
    (0, 10, 0, "illegal, format 10"),
    (0, 0xF, 0, "illegal, format 15"),
    (0, fp.FMT_INT4, 0, "illegal, INT4 format in the DP build"),
    (1 << 13, fp.FMT_FP64, 0, "illegal, sr in the DP build"),
    (1 << 15, fp.FMT_FP32, 0, "illegal, mx in the DP build"),
) + tuple(
    (1 << bit, (fp.FMT_FP64, fp.FMT_FP32)[bit % 2], bit % 3 == 0, f"illegal, seed bit {bit} in the DP build")
    for bit in range(24, 40)
)


def proto_items(seed, geometry=None):
    geometry = geometry or model.Geometry()
    dp = geometry.variant == model.VARIANT_DP
    main_fmt = fp.FMT_FP64 if dp else fp.FMT_BF16
    b_count = geometry.b_beats
    rng = random.Random(seed)
    tags = TagCounter(0x40)
    items = []

    def good(count=1, rows=None):
        for _ in range(count):
            fmt = rng.choice(fp.DP_FORMATS) if dp else fp.FMT_BF16
            items.append(good_item(rng, fmt, rows or rng.randint(1, 4), tags.next(), int(rng.random() < 0.2)))

    def sized(port, tag, item, beats):
        a_rows, b_beats, c_rows = random_operands(main_fmt, 8, rng, False)
        source = {"a": a_rows, "b": b_beats + b_beats, "c": c_rows}[port]
        rows = (source * 4)[:beats]
        item.add_packet(port, tag, rows)

    def operands(item, tag, rows, c_zero, skip=()):
        for port, count in (("a", rows), ("b", b_count), ("c", 0 if c_zero else rows)):
            if port in skip or count == 0:
                continue
            sized(port, tag, item, count)

    good(2)

    # Illegal commands
    for extra, fmt, c_zero, comment in DP_ILLEGAL if dp else LP_ILLEGAL:
        tag = tags.next()
        rows = rng.randint(1, 4)
        item = Item(model.encode_command(fmt, rows, tag, c_zero=c_zero, extra=extra), comment)
        operands(item, tag, rows, c_zero)
        items.append(item)
        good(2)

    # Short and long packets
    for port in ("a", "b", "c"):
        for kind in ("short", "long"):
            tag = tags.next()
            rows = rng.randint(2, 6) if port != "b" else rng.randint(1, 4)
            count = b_count if port == "b" else rows
            beats = rng.randint(1, count - 1) if kind == "short" else count + rng.randint(1, 3)
            item = Item(model.encode_command(main_fmt, rows, tag), f"{port} {kind}, {beats} beats of {count}")
            operands(item, tag, rows, 0, skip=(port,))
            sized(port, tag, item, beats)
            items.append(item)
            good(2)

    # Long packet of one beat with M = 1
    tag = tags.next()
    item = Item(model.encode_command(main_fmt, 1, tag), "a long, 2 beats of 1")
    operands(item, tag, 1, 0, skip=("a",))
    sized("a", tag, item, 2)
    items.append(item)
    good(2)

    # C packet sent for a c_zero command
    for rows in (2, 5):
        tag = tags.next()
        item = Item(model.encode_command(main_fmt, rows, tag, c_zero=1), "stray c packet with a c_zero command")
        operands(item, tag, rows, 1)
        sized("c", tag, item, rows)
        items.append(item)
        good(2)

    # Stray packets with a wrong TID
    for port in ("a", "b", "c", "a"):
        tag = tags.next()
        rows = rng.randint(1, 4)
        stray_tid = tag ^ 0x80
        stray_beats = rng.randint(1, 9)
        item = Item(model.encode_command(main_fmt, rows, tag), f"{port} stray, tid {stray_tid:02x}")
        sized(port, stray_tid, item, stray_beats)
        operands(item, tag, rows, 0)
        items.append(item)
        good(2)

    # Errors back to back
    tag = tags.next()
    item = Item(model.encode_command(main_fmt, 3, tag, extra=1 << 7), "illegal and a short")
    operands(item, tag, 3, 0, skip=("a",))
    sized("a", tag, item, 1)
    items.append(item)
    tag = tags.next()
    item = Item(model.encode_command(main_fmt, 2, tag), "b long after a short")
    operands(item, tag, 2, 0, skip=("b",))
    sized("b", tag, item, 10)
    items.append(item)
    good(4)
    return items


# Stochastic rounding directed rows
def product_pair(fmt, value):
    """Elements a and b with a * b equal to a signed power-of-two multiple."""
    form = fp.ELEM_FORMATS[fmt]
    mag = abs(Fraction(value))
    odd, power = mag.numerator, -(mag.denominator.bit_length() - 1)
    while odd % 2 == 0:
        odd //= 2
        power += 1
    for shift in sorted(range(-300, 300), key=lambda k: abs(2 * k - power)):
        a = exact_bits(form, odd * Fraction(2) ** shift)
        b = exact_bits(form, Fraction(2) ** (power - shift))
        if a is not None and b is not None:
            return a | (int(value < 0) << (form.width - 1)), b
    raise SystemExit(f"{form.name} has no element pair for {value}")


class SrCase:
    """One stage operation at a chosen r. Taking r at both ends tells whether
    D is zero, so up says which neighbour r must pick and differs whether the
    two neighbours differ in the final result."""

    def __init__(self, fmt, label, c, products, r, up, differs, out_flush=0, elems=None):
        self.fmt = fmt
        self.label = label
        self.c = exact_bits(fp.FP32_FORMAT, c)
        if self.c is None:
            raise SystemExit(f"{label}: C {c} is not an FP32 value")
        count = fp.DOT_TERMS[fmt]
        if elems is None:
            pairs = [product_pair(fmt, value) for value in products]
            elems = ([a for a, _ in pairs], [b for _, b in pairs])
        self.a = list(elems[0]) + [0] * (count - len(elems[0]))
        self.b = list(elems[1]) + [0] * (count - len(elems[1]))
        self.r = r
        self.up = up
        self.differs = differs
        self.out_flush = out_flush


# Base exponent of C per format, so that the 16 bits below the FP32 LSB
# (2^(m-39) upwards) are reachable by one product of two elements
SR_BASE_EXP = {fp.FMT_BF16: 0, fp.FMT_FP16: 0, fp.FMT_E4M3: 24, fp.FMT_E5M2: 10}


def sr_cases(fmt):
    two = Fraction(2)
    m = SR_BASE_EXP[fmt]
    q = m - 23
    ulp = two**q
    base = Fraction(3, 2) * two**m
    top = (2 - two**-23) * two**m
    denorm = 5 * two**-149
    cases = [
        SrCase(fmt, "exact sum at r 0xffff", base, [ulp], 0xFFFF, False, False),
        SrCase(fmt, "exact sum at r 0", base, [ulp], 0x0000, False, False),
        SrCase(fmt, "D 0xffff at r 0", base, [-(two ** (q - 16))], 0x0000, False, True),
        SrCase(fmt, "D 0xffff at r 1", base, [-(two ** (q - 16))], 0x0001, True, True),
        SrCase(fmt, "D 0xffff at r 0xffff", base, [-(two ** (q - 16))], 0xFFFF, True, True),
        SrCase(fmt, "D 0x8000 at r 0x8000", base, [two ** (q - 1)], 0x8000, True, True),
        SrCase(fmt, "D 0x8000 at r 0x7fff", base, [two ** (q - 1)], 0x7FFF, False, True),
        SrCase(fmt, "D 1 at r 0xffff", base, [two ** (q - 16)], 0xFFFF, True, True),
        SrCase(fmt, "D 1 at r 0xfffe", base, [two ** (q - 16)], 0xFFFE, False, True),
        SrCase(fmt, "D 0x0200 from two products at r 0xfe00", base + ulp, [two ** (q - 8), two ** (q - 8)], 0xFE00, True, True),
        SrCase(fmt, "D 0x0200 from two products at r 0xfdff", base + ulp, [two ** (q - 8), two ** (q - 8)], 0xFDFF, False, True),
        SrCase(fmt, "negative, D 0x8000 at r 0x8000", -base, [-(two ** (q - 1))], 0x8000, True, True),
        SrCase(fmt, "negative, D 0x8000 at r 0x7fff", -base, [-(two ** (q - 1))], 0x7FFF, False, True),
        SrCase(fmt, "round-up carries into the exponent", top, [two ** (q - 1)], 0xFFFF, True, True),
        SrCase(fmt, "no round-up below the binade", top, [two ** (q - 1)], 0x0000, False, True),
        SrCase(fmt, "total cancellation", Fraction(-3, 2), [Fraction(1), Fraction(1, 2)], 0xFFFF, False, False),
        SrCase(fmt, "exact denormal under output flush", denorm, [], 0xFFFF, False, False, out_flush=1),
    ]
    if fmt != fp.FMT_BF16:
        return cases

    # Overflow and the denormal grid are out of reach of the other formats'
    # products next to an FP32 partial
    flt_max = (2 - two**-23) * two**127
    one = exact_bits(fp.ELEM_FORMATS[fmt], 1)
    review = (
        [exact_bits(fp.ELEM_FORMATS[fmt], Fraction(255, 128) * two**-40), exact_bits(fp.ELEM_FORMATS[fmt], two**-60)],
        [one, exact_bits(fp.ELEM_FORMATS[fmt], two**-40)],
    )
    cases += [
        SrCase(fmt, "design example, exact at r 0xffff", Fraction(1), [Fraction(1)], 0xFFFF, False, False),
        SrCase(fmt, "design example, D 0x0200 at r 0xfe00", 1 + two**-23, [two**-30], 0xFE00, True, True),
        SrCase(fmt, "design example, D 0x0200 at r 0xfdff", 1 + two**-23, [two**-30], 0xFDFF, False, True),
        SrCase(fmt, "sticky carry gives D 1, r 0xffff", Fraction(1), [], 0xFFFF, True, True, elems=review),
        SrCase(fmt, "sticky carry gives D 1, r 0xfffe", Fraction(1), [], 0xFFFE, False, True, elems=review),
        SrCase(fmt, "round-up to infinity", flt_max, [two**103], 0xFFFF, True, True),
        SrCase(fmt, "largest finite kept at r 0", flt_max, [two**103], 0x0000, False, True),
        SrCase(fmt, "negative round-up to infinity", -flt_max, [-(two**103)], 0x8000, True, True),
        SrCase(fmt, "sum reaches 2^128 at r 0", flt_max, [two**104], 0x0000, False, False),
        SrCase(fmt, "denormal grid, D 0x8000 at r 0x8000", denorm, [two**-150], 0x8000, True, True),
        SrCase(fmt, "denormal grid, D 0x8000 at r 0x7fff", denorm, [two**-150], 0x7FFF, False, True),
        SrCase(fmt, "negative denormal grid at r 0xffff", -denorm, [-(two**-152)], 0xFFFF, True, True),
        SrCase(fmt, "tiny result flushed at r 0xffff", denorm, [two**-150], 0xFFFF, True, False, out_flush=1),
        SrCase(fmt, "largest denormal rounds up to normal", (2**23 - 1) * two**-149, [two**-150], 0xFFFF, True, True, out_flush=1),
        SrCase(fmt, "largest denormal flushed at r 0", (2**23 - 1) * two**-149, [two**-150], 0x0000, False, True, out_flush=1),
    ]
    return cases


def sr_case_item(case, tag, row, stage, lane, r, rng):
    """Instruction of rows 0 to row with the case at (row, stage, lane).

    The case's row has zero A elements outside its stage, so the partial
    reaches the stage as C and leaves it unchanged, and the other lanes
    and rows are random stochastic rows of their own.
    """
    fmt = case.fmt
    per = 32 // fp.ELEM_WIDTH[fmt]
    seed = fp.seed_for(r, row, stage, lane)
    word = model.encode_command(fmt, row + 1, tag, out_flush=case.out_flush, extra=sr_fields(1, seed))
    item = Item(word, f"{case.label}, row {row} stage {stage} lane {lane}")
    a_rows = [[lp_dword(fmt, rng, False) for _ in range(8)] for _ in range(row)]
    a_rows.append([fp.join_dword(fmt, case.a) if s == stage else 0 for s in range(8)])
    b_beats = [[lp_dword(fmt, rng, False) for _ in range(16)] for _ in range(8)]
    b_beats[stage][lane] = fp.join_dword(fmt, case.b)
    c_rows = [[lp_c_value(fmt, rng, False) for _ in range(16)] for _ in range(row + 1)]
    c_rows[row][lane] = case.c
    assert per == len(case.a)
    item.add_packet("a", tag, [pack_words(words, 32) for words in a_rows])
    item.add_packet("b", tag, [pack_words(words, 32) for words in b_beats])
    item.add_packet("c", tag, [pack_words(words, 32) for words in c_rows])
    return item


def lane_result(item, row, lane):
    streams = {port: [beat for packet in item.packets[port] for beat in packet] for port in "abc"}
    outcomes, _, _ = model.run([item.word], streams["a"], streams["b"], streams["c"])
    return model.field(outcomes[0].beats[row].data, lane, 32)


def same_value(x, y):
    return x == y or (x & 0x7FFFFFFF) == 0 == (y & 0x7FFFFFFF)


def sr_directed_items(seed):
    """Every case at a random position, checked at r = 0 and r = 0xFFFF as
    well, so that a case built wrong stops the generator."""
    rng = random.Random(seed)
    tags = TagCounter(0x20)
    items = []
    for fmt in FP_LP_FORMATS:
        for case in sr_cases(fmt):
            row = rng.randint(0, 7) if rng.random() < 0.3 else rng.randint(0, 2)
            stage = rng.randint(0, 7)
            lane = rng.randint(0, 15)
            # A denormal C under output flush would be flushed by the stages before
            if case.out_flush:
                stage = 0
            state = rng.getstate()
            tag = tags.next()
            results = {}
            for r in (0x0000, 0xFFFF, case.r):
                rng.setstate(state)
                item = sr_case_item(case, tag, row, stage, lane, r, rng)
                results[r] = lane_result(item, row, lane)
            wanted = results[0xFFFF] if case.up else results[0x0000]
            if not same_value(results[case.r], wanted) or same_value(results[0], results[0xFFFF]) == case.differs:
                raise SystemExit(
                    f"{fp.FMT_NAMES[fmt]} {case.label}: results {results[0]:08x} at r 0, "
                    f"{results[0xFFFF]:08x} at r 0xffff, {results[case.r]:08x} at r {case.r:04x}"
                )
            items.append(item)
    return items


# Directed cases
def parse_value(fmt, text, is_c):
    """Bits of a value written in a case file."""
    text = text.lower()
    if fmt in fp.DP_FORMATS:
        return parse_float(DP_FORMS[fmt], text)
    width = 32 if is_c else fp.ELEM_WIDTH[fmt]
    if text.lstrip("-").startswith("0x"):
        bits = int(text.lstrip("-"), 16) & ((1 << width) - 1)
        return bits | (1 << (width - 1)) if text.startswith("-") else bits
    if fmt in INT_FORMATS:
        value = int(text, 0)
        return value & (0xFFFFFFFF if is_c else (1 << width) - 1)
    return parse_float(fp.FP32_FORMAT if is_c else fp.ELEM_FORMATS[fmt], text)


def parse_float(form, text):
    if text.lstrip("-").startswith("0x"):
        bits = int(text.lstrip("-"), 16) & form.mask
        return bits | (1 << (form.width - 1)) if text.startswith("-") else bits
    sign = 1 if text.startswith("-") else 0
    name = text.lstrip("+-")
    if form.finite and name in ("inf", "qnan", "snan"):
        raise ValueError(f"{form.name} has no {name}")
    if name == "inf":
        if form.fn_nan:
            raise ValueError(f"{form.name} has no infinity")
        return infinity(form, sign)
    if name == "qnan":
        return qnan(form, random.Random(0), sign)
    if name == "snan":
        if form.fn_nan:
            raise ValueError(f"{form.name} has no signaling NaN")
        return pack(form, sign, (1 << form.exp_bits) - 1, 1)
    if name == "max":
        return largest(form, sign)
    if name == "min":
        return pack(form, sign, 1, 0)
    if name == "denorm":
        return pack(form, sign, 0, 1)
    if name == "maxdenorm":
        return pack(form, sign, 0, (1 << form.frac_bits) - 1)
    if "p" in name:
        mantissa, power = name.split("p")
        value = Fraction(mantissa) * Fraction(2) ** int(power)
    else:
        value = Fraction(name)
    return float_bits(form, sign, value, text)


def float_bits(form, sign, value, text=None):
    """Bits of a non-negative value that the format holds exactly."""
    if value == 0:
        return pack(form, sign, 0, 0)
    exp = value.numerator.bit_length() - value.denominator.bit_length()
    while Fraction(2) ** exp > value:
        exp -= 1
    while Fraction(2) ** (exp + 1) <= value:
        exp += 1
    biased = exp + form.bias
    if biased >= 1:
        frac = value / Fraction(2) ** exp - 1
        scaled = frac * (1 << form.frac_bits)
        field = biased
    else:
        scaled = value / Fraction(2) ** (1 - form.bias) * (1 << form.frac_bits)
        field = 0
    if scaled.denominator != 1 or field > exp_max(form) or scaled.numerator > frac_max(form, field):
        raise ValueError(f"{text or value} is not exact in {form.name}")
    return pack(form, sign, field, int(scaled))


def exact_bits(form, value):
    """Bits of a signed rational value, or None when the format lacks it."""
    try:
        return float_bits(form, int(value < 0), abs(Fraction(value)))
    except ValueError:
        return None


def index_range(text, limit):
    if text == "*":
        return range(limit)
    if "-" in text:
        low, high = text.split("-")
        return range(int(low), int(high) + 1)
    return [int(text)]


class CaseInstr:
    def __init__(self, label, fmt, rows, modes, rng, high=0, seed=0):
        self.label = label
        self.fmt = fmt
        self.rows = rows
        self.modes = modes
        self.seed = seed
        self.dp = fmt in fp.DP_FORMATS
        self.lanes = 4 if self.dp else 16
        self.per = 1 if self.dp else 32 // fp.ELEM_WIDTH[fmt]
        self.high = high
        self.a = [[[0] * self.per for _ in range(8)] for _ in range(rows)]
        self.b = [[[0] * self.per for _ in range(self.lanes)] for _ in range(8)]
        self.c = [[0] * self.lanes for _ in range(rows)]
        self.rng = rng
        self.xa = [[fp.SCALE_BIAS] * 2 for _ in range(rows)]
        self.xb = [[fp.SCALE_BIAS] * 2 for _ in range(self.lanes)]
        self.scaled = "mx" in modes

    def fill(self, target, text):
        if target in ("xa", "xb"):
            self.set(target, {}, text)
            return
        for elems, is_c in self.cells(target, {}):
            for index in range(len(elems)):
                elems[index] = self.value(text, is_c)

    def value(self, text, is_c):
        if text == "random" and self.dp:
            return dp_value(self.fmt, self.rng, 0, 4, False)
        if text == "random":
            if is_c:
                return lp_c_value(self.fmt, self.rng, False)
            return lp_element(self.fmt, self.rng, False)
        return parse_value(self.fmt, text, is_c)

    def cells(self, target, where):
        """Element lists selected by row, stage and lane."""
        rows = index_range(where.get("row", "*"), self.rows)
        stages = index_range(where.get("stage", "*"), 8)
        lanes = index_range(where.get("lane", "*"), self.lanes)
        if target == "a":
            return [(self.a[r][s], False) for r in rows for s in stages]
        if target == "b":
            return [(self.b[s][l], False) for s in stages for l in lanes]
        return [(self.c[r], True) for r in rows]

    def set(self, target, where, text):
        if target in ("xa", "xb"):
            self.set_scale(target, where, text)
            return
        elems = index_range(where.get("elem", "*"), self.per)
        lanes = index_range(where.get("lane", "*"), self.lanes)
        for cell, is_c in self.cells(target, where):
            for index in lanes if is_c else elems:
                cell[index] = self.value(text, is_c)

    def set_scale(self, target, where, text):
        """E8M0 scales of rows (xa) or lanes (xb), per block of four stages."""
        places = self.xa if target == "xa" else self.xb
        picked = index_range(where.get("row" if target == "xa" else "lane", "*"), len(places))
        for index in picked:
            for block in index_range(where.get("block", "*"), 2):
                value = self.rng.randrange(256) if text == "random" else int(text, 0)
                if not 0 <= value <= 255:
                    raise ValueError(f"scale {text} is not a byte")
                places[index][block] = value
        self.scaled = True

    def add_scales(self, item):
        """Scales on the TUSER of the A and B beats, once a case gives any."""
        if not self.scaled:
            return
        for beat, pair in zip(item.packets["a"][0], self.xa):
            beat.user = model.a_user_word(pair)
        for beat, user in zip(item.packets["b"][0], model.b_user_words(self.xb)):
            beat.user = user

    def join(self, elems):
        return fp.join_dword(self.fmt, elems)

    def dp_item(self, item, tag, c_zero):
        def word(value):
            return (self.high << 32) | value if self.fmt == fp.FMT_FP32 else value

        item.add_packet("a", tag, [pack_words([word(e[0]) for e in row], 64) for row in self.a])
        beats = []
        for beat in range(4):
            values = [word(e[0]) for e in self.b[2 * beat] + self.b[2 * beat + 1]]
            beats.append(pack_words(values, 64))
        if "bt" in self.modes:
            beats = lane_major(model.Geometry(model.VARIANT_DP), beats)
        item.add_packet("b", tag, beats)
        if not c_zero:
            item.add_packet("c", tag, [pack_words([word(v) for v in row], 64) for row in self.c])
        return item

    def item(self, tag):
        modes = {name: 1 for name in self.modes}
        extra = sr_fields(modes.pop("sr", 0), self.seed)
        word = model.encode_command(self.fmt, self.rows, tag, extra=extra, **modes)
        item = Item(word, self.label)
        if self.dp:
            return self.dp_item(item, tag, modes.get("c_zero"))
        join = self.join
        item.add_packet("a", tag, [pack_words([join(e) for e in row], 32) for row in self.a])
        beats = [pack_words([join(e) for e in beat], 32) for beat in self.b]
        if "bt" in self.modes:
            beats = lane_major(model.Geometry(), beats)
        item.add_packet("b", tag, beats)
        if not modes.get("c_zero"):
            item.add_packet("c", tag, [pack_words(row, 32) for row in self.c])
        self.add_scales(item)
        return item


MODE_NAMES = ("in_flush", "out_flush", "a_signed", "b_signed", "c_zero", "sr", "bt", "mx")


def parse_cases(path, seed):
    """Instructions of a directed case file."""
    rng = random.Random(seed)
    instrs = []
    current = None
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            try:
                keyword = line[0]
                if keyword == "instr":
                    opts = dict(word.split("=", 1) for word in line[2:] if "=" in word)
                    modes = [word for word in line[2:] if "=" not in word]
                    for mode in modes:
                        if mode not in MODE_NAMES:
                            raise ValueError(f"unknown mode {mode}")
                    fmt = fp.FMT_CODES[opts.get("fmt", "bf16")]
                    high = int(opts.get("high", "0"), 16)
                    seed = int(opts.get("seed", "0"), 16)
                    current = CaseInstr(line[1], fmt, int(opts.get("rows", "1")), modes, rng, high, seed)
                    instrs.append(current)
                elif keyword == "fill":
                    current.fill(line[1], line[2])
                elif keyword == "set":
                    where = dict(word.split("=", 1) for word in line[2:-1])
                    current.set(line[1], where, line[-1])
                else:
                    raise ValueError(f"unknown keyword {keyword}")
            except (ValueError, KeyError, IndexError, AttributeError) as error:
                raise SystemExit(f"{path}:{number}: {error}") from error
    return instrs


def directed_items(path, seed):
    tags = TagCounter(0x10)
    return [instr.item(tags.next()) for instr in parse_cases(path, seed)]


# Block-scaled sets. The TUSER and bt layouts are packed here from the
# interface document, apart from the model's own unpacking.
def mx_word(fmt, rows, tag, mx=0, bt=0, c_zero=0, modes=None, extra=0):
    modes = modes or {}
    return model.encode_command(fmt, rows, tag, c_zero=c_zero, extra=extra, bt=bt, mx=mx, **modes)


def mx_lane_major(b_beats):
    """LP B packet in the lane-major layout: beat j holds lanes 2j and 2j+1."""
    return [
        pack_words([(b_beats[s] >> (32 * (2 * j + h))) & 0xFFFFFFFF for h in (0, 1) for s in range(8)], 32)
        for j in range(8)
    ]


def mx_a_user(scales):
    """A TUSER of one row from the scales of blocks 0 and 1."""
    return scales[0] | (scales[1] << 8)


def mx_b_users(lane_scales):
    """B TUSER of each beat from the scales of every lane, blocks 0 and 1."""
    users = []
    for beat in range(8):
        word = 0
        for half in (0, 1):
            lane = 2 * beat + half
            for block in (0, 1):
                word |= lane_scales[lane][block] << (16 * half + 8 * block)
        users.append(word)
    return users


def mx_item(word, comment, a_rows, a_scales, b_beats, b_scales, c_rows):
    """Instruction block with its scales on the A and B TUSER. B data is given
    stage-major and sent in the layout that the command's bt names."""
    tag = (word >> model.CMD_TAG_LSB) & 0xFF
    item = Item(word, comment)
    item.add_packet("a", tag, a_rows, [mx_a_user(s) for s in a_scales])
    bt = (word >> model.CMD_BT_BIT) & 1
    item.add_packet("b", tag, mx_lane_major(b_beats) if bt else b_beats, mx_b_users(b_scales))
    if not (word >> model.CMD_CZERO_BIT) & 1:
        item.add_packet("c", tag, c_rows)
    return item


def mx_random_scale(rng):
    """An E8M0 scale near 2^0, with the ends and the NaN code now and then."""
    pick = rng.random()
    if pick < 0.03:
        return rng.choice((0, 1, 253, 254, 255))
    if pick < 0.3:
        return fp.SCALE_BIAS
    return fp.SCALE_BIAS + rng.randint(-8, 8)


def mx_code(fmt, rng):
    """Random element code. E2M3 and E3M2 codes get random ignored bits 7:6."""
    if fmt == fp.FMT_E2M1:
        return rng.getrandbits(4)
    if fmt in fp.MXFP_FORMATS:
        return rng.getrandbits(8)
    return lp_element(fmt, rng, rng.random() < 0.25)


def mx_c_value(fmt, mx, rng):
    """C is FP32 for every format with mx and for the floating formats."""
    if fmt in INT_FORMATS and not mx:
        return random_int32(rng)
    return lp_c_value(fp.FMT_BF16, rng, rng.random() < 0.25)


def mx_random_item(rng, fmt, rows, tag, mx, bt, c_zero=0, sr=0, comment=""):
    """Random instruction of any LP format. Scales are sent with every command
    and must be ignored without mx."""
    modes = {name: rng.getrandbits(1) for name in ("in_flush", "out_flush", "a_signed", "b_signed")}
    extra = sr_fields(sr, rng.getrandbits(16))
    word = mx_word(fmt, rows, tag, mx, bt, c_zero, modes, extra)
    # An unknown format gets BF16 data
    data_fmt = fmt if fmt in fp.ELEM_WIDTH else fp.FMT_BF16
    count = 32 // fp.ELEM_WIDTH[data_fmt]
    a_rows = [pack_words([fp.join_dword(data_fmt, [mx_code(data_fmt, rng) for _ in range(count)]) for _ in range(8)], 32)
              for _ in range(rows)]
    b_beats = [pack_words([fp.join_dword(data_fmt, [mx_code(data_fmt, rng) for _ in range(count)]) for _ in range(16)],
                          32) for _ in range(8)]
    c_rows = [pack_words([mx_c_value(fmt, mx, rng) for _ in range(16)], 32) for _ in range(rows)]
    a_scales = [(mx_random_scale(rng), mx_random_scale(rng)) for _ in range(rows)]
    b_scales = [(mx_random_scale(rng), mx_random_scale(rng)) for _ in range(16)]
    return mx_item(word, comment, a_rows, a_scales, b_beats, b_scales, c_rows)


def mx_stream(seed, count, plan, rows=None, c_zero_rate=0.2):
    """Random instructions, each drawn from plan: (format, mx, sr, bt) rates."""
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    items = []
    for _ in range(count):
        fmt, mx_rate, sr_rate, bt_rate = rng.choice(plan)
        mx = int(rng.random() < mx_rate)
        sr = int(rng.random() < sr_rate)
        bt = int(rng.random() < bt_rate)
        m = rows or rng.randint(1, 8)
        label = f"{fp.FMT_NAMES.get(fmt, fmt)}{' mx' if mx else ''}{' sr' if sr else ''}{' bt' if bt else ''}"
        items.append(mx_random_item(rng, fmt, m, tags.next(), mx, bt, int(rng.random() < c_zero_rate), sr,
                                    comment=label))
    return items


# Every LP format, with and without mx, sr and bt where the format takes them
MX_TRAFFIC = (
    (fp.FMT_BF16, 0.0, 0.5, 0.5),
    (fp.FMT_FP16, 0.0, 0.5, 0.5),
    (fp.FMT_E4M3, 0.6, 0.5, 0.5),
    (fp.FMT_E5M2, 0.6, 0.5, 0.5),
    (fp.FMT_INT8, 0.6, 0.3, 0.5),
    (fp.FMT_INT4, 0.0, 0.3, 0.5),
    (fp.FMT_E2M1, 0.7, 0.5, 0.5),
    (fp.FMT_E2M3, 0.7, 0.5, 0.5),
    (fp.FMT_E3M2, 0.7, 0.5, 0.5),
)


def mx_rate_items(seed):
    """MXFP4 at full rate: repeat-8 E2M1 instructions with mx, bt in runs."""
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    items = []
    bt = 0
    for _ in range(1000):
        if rng.random() < 0.3:
            bt ^= 1
        items.append(mx_random_item(rng, fp.FMT_E2M1, 8, tags.next(), 1, bt, comment="e2m1 mx"))
    return items


def mx_bt_vote_items(seed, dp):
    """Short instructions, about half of them with bt, for flips of the voted
    B write address. The LP set keeps to the formats that were there before
    block scaling and leaves mx out, so that it checks the vote alone."""
    rng = random.Random(seed)
    tags = TagCounter(0x70)
    items = []
    for index in range(40):
        tag = tags.next()
        rows = rng.randint(1, 4)
        bt = (index // 2) % 2
        if dp:
            fmt = rng.choice(fp.DP_FORMATS)
            items.append(mx_dp_item(rng, fmt, rows, tag, mx_word(fmt, rows, tag, 0, bt, int(rng.random() < 0.2)),
                                    "bt" if bt else ""))
        else:
            fmt = rng.choice(RELEASE_LP_FORMATS + (fp.FMT_INT4,))
            items.append(mx_random_item(rng, fmt, rows, tag, 0, bt, int(rng.random() < 0.2), comment="bt" if bt else ""))
    return items


# Illegal block-scaled commands, each followed by legal ones of the build,
# then the whole protocol error stream of the build
MX_ILLEGAL_LP = (
    (fp.FMT_BF16, 1, 0, "illegal, mx with BF16"),
    (fp.FMT_FP16, 1, 0, "illegal, mx with FP16"),
    (fp.FMT_INT4, 1, 0, "illegal, mx with INT4"),
    (fp.FMT_BF16, 1, 1, "illegal, mx and bt with BF16"),
    (fp.FMT_INT4, 1, 1, "illegal, mx and bt with INT4"),
    (11, 1, 0, "illegal, format 11 with mx"),
)
MX_ILLEGAL_DP = (
    (fp.FMT_FP64, 1, 0, "illegal, mx in the DP build"),
    (fp.FMT_FP32, 1, 1, "illegal, mx and bt in the DP build"),
    (fp.FMT_E2M1, 0, 0, "illegal, format 6 in the DP build"),
    (fp.FMT_E2M3, 0, 1, "illegal, format 7 in the DP build"),
    (fp.FMT_E3M2, 0, 0, "illegal, format 10 in the DP build"),
    (fp.FMT_E2M1, 1, 0, "illegal, format 6 with mx in the DP build"),
)


def mx_dp_item(rng, fmt, rows, tag, word, comment):
    """DP instruction block with random scales on the TUSER, which the DP
    build ignores."""
    item = Item(word, comment)
    a_rows, b_beats, c_rows = dp_operands(fp.FMT_FP64 if fmt not in fp.DP_FORMATS else fmt, rows, rng, False)
    if (word >> model.CMD_BT_BIT) & 1:
        b_beats = [pack_words([(b_beats[s // 2] >> (64 * (j + 4 * (s % 2)))) & ((1 << 64) - 1) for s in range(8)], 64)
                   for j in range(4)]
    item.add_packet("a", tag, a_rows, [rng.getrandbits(16) for _ in a_rows])
    item.add_packet("b", tag, b_beats, [rng.getrandbits(32) for _ in b_beats])
    if not (word >> model.CMD_CZERO_BIT) & 1:
        item.add_packet("c", tag, c_rows)
    return item


def mx_illegal_items(seed, dp):
    rng = random.Random(seed)
    tags = TagCounter(0xC0)
    items = []
    for fmt, mx, bt, comment in MX_ILLEGAL_DP if dp else MX_ILLEGAL_LP:
        for c_zero in (0, 1):
            rows = rng.randint(1, 8)
            tag = tags.next()
            word = mx_word(fmt, rows, tag, mx, bt, c_zero)
            if dp:
                items.append(mx_dp_item(rng, fmt, rows, tag, word, comment))
            else:
                items.append(mx_random_item(rng, fmt, rows, tag, mx, bt, c_zero, comment=comment))

            # Legal neighbours, mx ones in the LP build
            for _ in range(2):
                tag = tags.next()
                rows = rng.randint(1, 8)
                if dp:
                    fmt_ok = rng.choice(fp.DP_FORMATS)
                    bt_ok = rng.getrandbits(1)
                    word = mx_word(fmt_ok, rows, tag, 0, bt_ok, int(rng.random() < 0.2))
                    items.append(mx_dp_item(rng, fmt_ok, rows, tag, word, "legal, after an illegal command"))
                else:
                    fmt_ok = rng.choice(fp.MX_FORMATS)
                    items.append(mx_random_item(rng, fmt_ok, rows, tag, 1, rng.getrandbits(1),
                                                int(rng.random() < 0.2), comment="legal mx, after an illegal command"))
    # The proto mode wants every kind of packet error, so the build's own
    # protocol stream follows
    geometry = model.Geometry(model.VARIANT_DP if dp else model.VARIANT_LP)
    return items + proto_items(seed + 1, geometry)


# Directed cases with scales and layouts
class MxCaseInstr(CaseInstr):
    """A directed instruction with block scales (127 unless set) and bt."""

    def __init__(self, label, fmt, rows, modes, rng, seed=0):
        super().__init__(label, fmt, rows, [m for m in modes if m not in ("mx", "bt")], rng, 0, seed)
        self.mx = int("mx" in modes)
        self.bt = int("bt" in modes)
        self.a_scales = [[fp.SCALE_BIAS, fp.SCALE_BIAS] for _ in range(rows)]
        self.b_scales = [[fp.SCALE_BIAS, fp.SCALE_BIAS] for _ in range(16)]

    def value(self, text, is_c):
        # MXINT8 takes an FP32 partial like the new formats
        fp32_c = self.fmt in fp.MXFP_FORMATS or (self.mx and self.fmt == fp.FMT_INT8)
        if is_c and fp32_c:
            return mx_c_value(self.fmt, 1, self.rng) if text == "random" else parse_float(fp.FP32_FORMAT, text.lower())
        if self.fmt in fp.MXFP_FORMATS:
            return mx_elem_value(self.fmt, text, self.rng)
        return super().value(text, is_c)

    def word(self, target, where, text):
        """A whole dword of A or B as raw bits."""
        bits = int(text, 16) & 0xFFFFFFFF
        elems = fp.split_dword(self.fmt, bits)
        for cell, _ in self.cells(target, where):
            cell[:] = elems

    def scale(self, target, where, text):
        value = int(text, 0)
        if not 0 <= value <= 255:
            raise ValueError(f"scale {text} is no E8M0 byte")
        blocks = index_range(where.get("blk", "*"), 2)
        if target == "a":
            rows = index_range(where.get("row", "*"), self.rows)
            for r in rows:
                for g in blocks:
                    self.a_scales[r][g] = value
        elif target == "b":
            for lane in index_range(where.get("lane", "*"), 16):
                for g in blocks:
                    self.b_scales[lane][g] = value
        else:
            raise ValueError(f"no scales on {target}")

    def item(self, tag):
        modes = {name: 1 for name in self.modes}
        extra = sr_fields(modes.pop("sr", 0), self.seed)
        c_zero = modes.pop("c_zero", 0)
        word = mx_word(self.fmt, self.rows, tag, self.mx, self.bt, c_zero, modes, extra)
        a_rows = [pack_words([self.join(e) for e in row], 32) for row in self.a]
        b_beats = [pack_words([self.join(e) for e in beat], 32) for beat in self.b]
        c_rows = [pack_words(row, 32) for row in self.c]
        return mx_item(word, self.label, a_rows, self.a_scales, b_beats, self.b_scales, c_rows)


def mx_elem_value(fmt, text, rng):
    """Code of an element of a format without infinity or NaN: raw bits, or a
    value that the format holds exactly, found by decoding every code."""
    text = text.lower()
    width = fp.ELEM_WIDTH[fmt]
    if text == "random":
        return mx_code(fmt, rng)
    if text.lstrip("-").startswith("0x"):
        bits = int(text.lstrip("-"), 16)
        sign_bit = fp.ELEM_FORMATS[fmt].width - 1
        return bits | (1 << sign_bit) if text.startswith("-") else bits & ((1 << width) - 1)
    sign = int(text.startswith("-"))
    name = text.lstrip("+-")
    if "p" in name:
        mantissa, power = name.split("p")
        wanted = Fraction(mantissa) * Fraction(2) ** int(power)
    else:
        wanted = Fraction(name)
    form = fp.ELEM_FORMATS[fmt]
    for code in range(1 << form.width):
        kind, code_sign, sig, exp = fp.decode_elem(fmt, code, False)
        if code_sign != sign:
            continue
        value = Fraction(0) if kind == fp.ZERO else Fraction(sig) * Fraction(2) ** (exp - form.bias - form.frac_bits)
        if value == wanted:
            return code
    raise ValueError(f"{text} is not exact in {form.name}")


MX_MODE_NAMES = MODE_NAMES + ("mx", "bt")


def parse_mx_cases(path, seed):
    """Instructions of a directed case file with two more modes, mx and bt,
    and two more keywords: word (a raw dword of A or B) and scale."""
    rng = random.Random(seed)
    instrs = []
    current = None
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            try:
                keyword = line[0]
                if keyword == "instr":
                    opts = dict(word.split("=", 1) for word in line[2:] if "=" in word)
                    modes = [word for word in line[2:] if "=" not in word]
                    for mode in modes:
                        if mode not in MX_MODE_NAMES:
                            raise ValueError(f"unknown mode {mode}")
                    fmt = MX_FMT_CODES[opts.get("fmt", "e4m3")]
                    seed_word = int(opts.get("seed", "0"), 16)
                    current = MxCaseInstr(line[1], fmt, int(opts.get("rows", "1")), modes, rng, seed_word)
                    instrs.append(current)
                elif keyword in ("fill", "set", "word", "scale"):
                    if keyword == "fill":
                        current.fill(line[1], line[2])
                        continue
                    where = dict(word.split("=", 1) for word in line[2:-1])
                    getattr(current, keyword)(line[1], where, line[-1])
                else:
                    raise ValueError(f"unknown keyword {keyword}")
            except (ValueError, KeyError, IndexError, AttributeError) as error:
                raise SystemExit(f"{path}:{number}: {error}") from error
    return instrs


MX_FMT_CODES = {name: code for code, name in fp.FMT_NAMES.items() if code not in fp.DP_FORMATS}


def mx_directed_items(path, seed):
    tags = TagCounter(0x30)
    return [instr.item(tags.next()) for instr in parse_mx_cases(path, seed)]


# Fault sets: mx rows beside rows of the same formats without mx, so that
# scale flips land on both
MX_FAULT = (
    (fp.FMT_E4M3, 0.7, 0.3, 0.5),
    (fp.FMT_E5M2, 0.7, 0.3, 0.5),
    (fp.FMT_INT8, 0.7, 0.0, 0.5),
    (fp.FMT_E2M1, 0.7, 0.3, 0.5),
    (fp.FMT_E2M3, 0.7, 0.3, 0.5),
    (fp.FMT_E3M2, 0.7, 0.3, 0.5),
)

MX_LP_TESTS = ("mx_directed", "mx_illegal", "mx_stall", "rate_mx", "fault_mx", "bt_vote")
MX_DP_TESTS = ("dp_mx_illegal", "dp_bt_vote")


def mx_top_items(test, seed):
    if test == "mx_directed":
        return mx_directed_items(os.path.join(repo_root(), "dv", "tests", "cases", "mx_directed.txt"), seed)
    if test == "mx_illegal":
        return mx_illegal_items(seed + 21000, False)
    if test == "dp_mx_illegal":
        return mx_illegal_items(seed + 21500, True)
    if test == "mx_stall":
        return mx_stream(seed + 22000, 150, MX_TRAFFIC)
    if test == "rate_mx":
        return mx_rate_items(seed + 23000)
    if test == "bt_vote":
        return mx_bt_vote_items(seed + 24000, False)
    if test == "dp_bt_vote":
        return mx_bt_vote_items(seed + 24500, True)
    return mx_stream(seed + 25000, 48, MX_FAULT)


# Vector files
def vec_lines(name, items, geometry=None, scales=None, row_flags=False):
    """Lines of a vector file. A and B lines carry their TUSER as a trailing
    field when it is non-zero, or on every line when scales is set, which by
    default it is for a set with a legal mx command. With row_flags every R
    line ends with the row's own flags."""
    geometry = geometry or model.Geometry()
    if scales is None:
        commands = [model.Command(item.word, geometry) for item in items]
        scales = any(command.mx and not command.illegal for command in commands)
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    outcomes, proto, leftovers = model.run([item.word for item in items], streams["a"], streams["b"], streams["c"], geometry)
    for port, count in leftovers.items():
        if count:
            raise SystemExit(f"{name}: {count} packet(s) left unconsumed on port {port}")
    digits = {"a": geometry.a_w // 4, "b": 128, "c": geometry.c_w // 4}
    user_digits = {"a": model.A_USER_W // 4, "b": model.B_USER_W // 4}
    lines = [f"T {name}", f"# PROTO_STATUS {proto:03x}"]
    for item, outcome in zip(items, outcomes):
        lines.append(f"I {item.word:016x}")
        notes = [item.comment] if item.comment else []
        notes += [note for note in outcome.notes if note not in notes]
        for note in notes:
            lines.append(f"# {note}")
        for port in "abc":
            for packet in item.packets[port]:
                for beat in packet:
                    line = f"{port.upper()} {beat.tlast} {beat.tid:02x} {beat.data:0{digits[port]}x}"
                    if port in user_digits and (beat.user or scales):
                        line += f" {beat.user:0{user_digits[port]}x}"
                    lines.append(line)
        for beat in outcome.beats:
            lines.append(f"R {beat.tlast} {beat.tuser:04x} {beat.data:0128x}" + (f" {beat.flags:x}" if row_flags else ""))
    return lines


def read_vec(lines):
    """Name, instructions and expected beats of a vector file's lines.

    Each instruction is (word, beats, results) with beats[port] the port's
    model.Beat list in file order and results the R lines as ResultBeat. An
    A or B line without its trailing TUSER field has TUSER zero, and an R line
    without its row flags has flags zero.
    """
    name = None
    instrs = []
    user_ports = {"A": model.A_USER_W, "B": model.B_USER_W}
    for number, raw in enumerate(lines, 1):
        fields = raw.split()
        if not fields or fields[0].startswith("#"):
            continue
        try:
            key = fields[0]
            if key == "T" and name is None and len(fields) == 2:
                name = fields[1]
                continue
            values = [int(text, 16) for text in fields[1:]]
            if key == "I" and len(values) == 1:
                instrs.append((values[0], {"a": [], "b": [], "c": []}, []))
            elif key in "ABC" and len(key) == 1 and len(values) in ((3, 4) if key in user_ports else (3,)):
                user = values[3] if len(values) == 4 else 0
                if user >> user_ports.get(key, 0):
                    raise ValueError(f"TUSER {fields[4]} too wide")
                instrs[-1][1][key.lower()].append(model.Beat(values[0], values[1], values[2], user))
            elif key == "R" and len(values) in (3, 4):
                if len(values) == 4 and values[3] >> 4:
                    raise ValueError(f"row flags {fields[4]} too wide")
                instrs[-1][2].append(model.ResultBeat(*values))
            else:
                raise ValueError(f"unparsed line {raw.strip()!r}")
        except (ValueError, IndexError) as error:
            raise ValueError(f"vector line {number}: {error}") from error
    if name is None:
        raise ValueError("vector file without a T line")
    return name, instrs


def repo_root():
    return os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def fault_mix_items(seed):
    """Six instructions for the fault campaign, shaped like the first six of
    fmt_random (rows and C), so that a trial takes as long as before."""
    rng = random.Random(seed + 15000)
    tags = TagCounter(0x20)
    plan = (
        (fp.FMT_BF16, 1),
        (fp.FMT_INT4, 0),
        (fp.FMT_E4M3, 1),
        (fp.FMT_INT8, 0),
        (fp.FMT_FP16, 0),
        (fp.FMT_E5M2, 1),
    )
    shape = random_stream(seed + 2000, len(plan), RELEASE_LP_FORMATS)
    items = []
    for (fmt, sr), old in zip(plan, shape):
        command = model.Command(old.word, model.Geometry())
        items.append(good_item(rng, fmt, command.rows, tags.next(), command.c_zero, extra=sr_fields(sr, rng.getrandbits(16))))
    return items


MIX_FORMATS = FP_LP_FORMATS + INT_FORMATS


# Fault campaign sets with bt and mx rows: format, mx, sr, bt, rows, C zero.
# The row total matches the sets they replace, so that a trial takes about
# as long as before.
FAULT_KINDS_LP = (
    (fp.FMT_BF16, 0, 1, 0, 3, 0),
    (fp.FMT_INT4, 0, 0, 1, 2, 0),
    (fp.FMT_E4M3, 1, 0, 1, 3, 0),
    (fp.FMT_INT8, 1, 0, 0, 3, 0),
    (fp.FMT_E2M1, 1, 0, 1, 2, 1),
    (fp.FMT_E5M2, 1, 1, 0, 2, 0),
    (fp.FMT_E3M2, 1, 0, 1, 2, 0),
    (fp.FMT_E2M3, 1, 0, 0, 3, 0),
)
FAULT_KINDS_DP = (
    (fp.FMT_FP64, 0, 0, 1, 1, 0),
    (fp.FMT_FP64, 0, 0, 0, 1, 0),
    (fp.FMT_FP64, 0, 0, 1, 8, 0),
    (fp.FMT_FP64, 0, 0, 0, 2, 0),
    (fp.FMT_FP32, 0, 0, 1, 2, 0),
    (fp.FMT_FP32, 0, 0, 0, 3, 0),
)
FAULT_KIND_TESTS = ("fault_kinds_lp", "fault_kinds_dp")


def fault_kind_items(seed, geometry):
    rng = random.Random(seed + 26000 + (500 if is_dp(geometry) else 0))
    tags = TagCounter(0x50)
    items = []
    for fmt, mx, sr, bt, rows, c_zero in FAULT_KINDS_DP if is_dp(geometry) else FAULT_KINDS_LP:
        label = f"{fp.FMT_NAMES.get(fmt, fmt)}{' mx' if mx else ''}{' sr' if sr else ''}{' bt' if bt else ''}"
        if is_dp(geometry):
            item, _, _ = bt_item(rng, fmt, rows, tags.next(), geometry, bt, c_zero, comment=label)
        else:
            item = mx_random_item(rng, fmt, rows, tags.next(), mx, bt, c_zero, sr, comment=label)
        if model.Command(item.word, geometry).illegal:
            raise SystemExit(f"fault set: the model takes {label} ({item.word:016x}) as illegal")
        items.append(item)
    return items


# Fault set for the flags of each beat: format, bt, C zero and the kind of
# each row. Every instruction has rows whose own flags differ, so a row's
# flags lost or added on the way out change a beat. A nx row has random
# operands near 1, a nv row infinity times the zero B of stage 0, an of row
# the largest value times the 2^10 B of stage 1, and a none row zero A.
FAULT_FLAGS_DP = (
    (fp.FMT_FP64, 1, 0, ("nx", "nv", "none", "nx", "of", "nx", "nx", "nx")),
    (fp.FMT_FP64, 0, 0, ("none", "nx", "nv", "nx")),
    (fp.FMT_FP32, 0, 0, ("nx", "of", "none")),
    (fp.FMT_FP64, 1, 0, ("nv", "nx")),
)
ROW_KIND_FLAGS = {"nx": fp.FLAG_NX, "nv": fp.FLAG_NV, "of": fp.FLAG_OF | fp.FLAG_NX, "none": 0}
FAULT_FLAG_TESTS = ("fault_flags_dp",)


def flag_row_operands(rng, fmt, kinds, c_zero):
    form = DP_FORMS[fmt]

    def near_one(spread=4):
        return dp_word(fmt, rng, finite(form, rng, rng.getrandbits(1), form.bias + rng.randint(-spread, spread)))

    # B stage 0 is zero where a row needs infinity times zero, stage 1 is
    # 2^10 where a row needs an overflow
    stages = [[near_one() for _ in range(4)] for _ in range(8)]
    if "nv" in kinds:
        stages[0] = [dp_word(fmt, rng, pack(form, rng.getrandbits(1), 0, 0)) for _ in range(4)]
    if "of" in kinds:
        stages[1] = [dp_word(fmt, rng, pack(form, 0, form.bias + 10, 0)) for _ in range(4)]
    b_beats = [pack_words(stages[2 * beat] + stages[2 * beat + 1], 64) for beat in range(4)]

    a_rows = []
    for kind in kinds:
        values = [near_one() for _ in range(8)]
        if kind == "none":
            values = [dp_word(fmt, rng, 0) for _ in range(8)]
        elif kind == "nv":
            values[0] = dp_word(fmt, rng, infinity(form, rng.getrandbits(1)))
        elif kind == "of":
            values[1] = dp_word(fmt, rng, largest(form, 0))
        a_rows.append(pack_words(values, 64))
    c_rows = [pack_words([near_one() for _ in range(4)], 64) for _ in kinds]
    return a_rows, b_beats, None if c_zero else c_rows


def fault_flag_items(seed):
    """Instructions of FAULT_FLAGS_DP, drawn again until every row raises the
    flags of its kind in the model."""
    rng = random.Random(seed + 27000)
    geometry = model.Geometry(model.VARIANT_DP)
    tags = TagCounter(0x70)
    modes = {"in_flush": 0, "out_flush": 0, "a_signed": 0, "b_signed": 0}
    items = []
    for fmt, bt, c_zero, kinds in FAULT_FLAGS_DP:
        tag = tags.next()
        label = f"{fmt_label(fmt)}{' bt' if bt else ''}{' C 0' if c_zero else ''}, rows {' '.join(kinds)}"
        for _ in range(100):
            operands = flag_row_operands(rng, fmt, kinds, c_zero)
            item, _, _ = bt_item(rng, fmt, len(kinds), tag, geometry, bt, c_zero, operands=operands, modes=modes,
                                 comment=label)
            streams = {port: [beat for packet in item.packets[port] for beat in packet] for port in "abc"}
            outcomes, _, _ = model.run([item.word], streams["a"], streams["b"], streams["c"], geometry)
            if [beat.flags for beat in outcomes[0].beats] == [ROW_KIND_FLAGS[kind] for kind in kinds]:
                break
        else:
            raise SystemExit(f"fault_flags_dp: no operands give the row flags of {label}")
        items.append(item)
    return items


# Transposed B load sets
TUSER_TAG_MASK = 0xFF00


def is_dp(geometry):
    return geometry.variant == model.VARIANT_DP


def transpose_b(b_beats, geometry):
    """The bt packet of a stage-major B packet, written from the layout tables
    and kept apart from the model's own, so that the model is checked too."""
    def word(value, index, width):
        return (value >> (index * width)) & ((1 << width) - 1)

    if is_dp(geometry):
        # Stage s, lane j sits in beat s / 2 at lane j + 4 (s % 2) stage-major
        return [pack_words([word(b_beats[s // 2], j + 4 * (s % 2), 64) for s in range(8)], 64) for j in range(4)]
    return [pack_words([word(b_beats[s], 2 * j + h, 32) for h in (0, 1) for s in range(8)], 32) for j in range(8)]


def build_formats(geometry):
    return tuple(geometry.formats)


def bt_item(rng, fmt, rows, tag, geometry, bt, c_zero=0, extra=0, operands=None, modes=None, comment=""):
    """A legal instruction whose B packet is lane-major when bt is set. The
    operands and modes of another item can be passed in to send the same
    instruction in the other layout."""
    if modes is None:
        modes = {name: rng.getrandbits(1) for name in ("in_flush", "out_flush", "a_signed", "b_signed")}
    if operands is None:
        operands = random_operands(fmt, rows, rng, rng.random() < 0.25)
    word = model.encode_command(fmt, rows, tag, c_zero=c_zero, extra=extra | (bt << model.CMD_BT_BIT), **modes)
    item = Item(word, comment)
    a_rows, b_beats, c_rows = operands
    item.add_packet("a", tag, a_rows)
    item.add_packet("b", tag, transpose_b(b_beats, geometry) if bt else b_beats)
    if not c_zero:
        item.add_packet("c", tag, c_rows)
    return item, operands, modes


def sr_extra(rng, fmt, geometry, rate):
    if is_dp(geometry) or fmt not in FP_LP_FORMATS:
        return 0
    return sr_fields(int(rng.random() < rate), rng.getrandbits(16))


def check_pairs(name, items, pairs, geometry):
    """Fail the generation unless each pair of items has the same result beats
    (data, TUSER but for the tag, TLAST) and neither is poisoned."""
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    outcomes, proto, _ = model.run([item.word for item in items], streams["a"], streams["b"], streams["c"], geometry)
    if proto:
        raise SystemExit(f"{name}: model reports PROTO_STATUS {proto:03x}")
    for first, second in pairs:
        one, two = outcomes[first], outcomes[second]
        if one.poisoned or two.poisoned:
            raise SystemExit(f"{name}: instruction {first} or {second} poisoned")
        for row, (x, y) in enumerate(zip(one.beats, two.beats)):
            if (x.data, x.tuser & ~TUSER_TAG_MASK, x.tlast) != (y.data, y.tuser & ~TUSER_TAG_MASK, y.tlast):
                raise SystemExit(
                    f"{name}: instructions {first} and {second} differ in row {row}: "
                    f"{x.tuser:04x} {x.data:0128x} and {y.tuser:04x} {y.data:0128x}"
                )
        if len(one.beats) != len(two.beats):
            raise SystemExit(f"{name}: instructions {first} and {second} differ in length")


def bt_equiv_items(seed, geometry, name, per_case=2):
    """Every format of the build with M = 1 and 8, with and without C, each
    sent stage-major and lane-major with the same operands and modes."""
    rng = random.Random(seed)
    tags = TagCounter(0x60)
    items = []
    pairs = []
    for fmt in build_formats(geometry):
        for rows in (1, 8):
            for c_zero in (0, 1):
                for _ in range(per_case):
                    extra = sr_extra(rng, fmt, geometry, 0.5)
                    order = rng.getrandbits(1)
                    label = f"{fmt_label(fmt)} M {rows}{' C 0' if c_zero else ''}"
                    first, operands, modes = bt_item(rng, fmt, rows, tags.next(), geometry, order, c_zero, extra,
                                                     comment=f"{label}, {'lane' if order else 'stage'}-major")
                    second, _, _ = bt_item(rng, fmt, rows, tags.next(), geometry, 1 - order, c_zero, extra,
                                           operands, modes, f"{label}, {'stage' if order else 'lane'}-major")
                    pairs.append((len(items), len(items) + 1))
                    items += [first, second]
    check_pairs(name, items, pairs, geometry)
    return items


def fmt_label(fmt):
    return fp.FMT_NAMES.get(fmt, f"format {fmt}")


def bt_b2b_items(seed, geometry, count=160):
    """Short instructions whose B packets arrive back to back, lane-major and
    stage-major in every order of two neighbours."""
    rng = random.Random(seed)
    tags = TagCounter(0x90)
    formats = build_formats(geometry)
    layouts = [0, 0, 1, 1, 0, 1]
    while len(layouts) < count:
        layouts.append(rng.getrandbits(1))
    items = []
    for bt in layouts:
        fmt = rng.choice(formats)
        item, _, _ = bt_item(rng, fmt, rng.randint(1, 2), tags.next(), geometry, bt, int(rng.random() < 0.3),
                             sr_extra(rng, fmt, geometry, 0.3))
        items.append(item)
    return items


def bt_rate_items(seed, geometry, count=1000):
    """Back-to-back repeat-8 instructions of the rate format, bt alternating
    in runs of random length."""
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    fmt = fp.FMT_FP64 if is_dp(geometry) else fp.FMT_BF16
    items = []
    bt = 0
    for _ in range(count):
        if rng.random() < 0.5:
            bt ^= 1
        item, _, _ = bt_item(rng, fmt, 8, tags.next(), geometry, bt)
        items.append(item)
    return items


def bt_stream_items(seed, geometry, count, formats, sr_rate=None, bt_rate=0.5, user_rate=0.3):
    """Random instructions of the given formats, bt on a share of them and
    operand TUSER bits, which no instruction without mx may use, on another."""
    rng = random.Random(seed)
    tags = TagCounter(rng.randrange(256))
    items = []
    for _ in range(count):
        fmt = rng.choice(formats)
        extra = 0
        if sr_rate is not None and not is_dp(geometry):
            extra = sr_fields(int(fmt in FP_LP_FORMATS and rng.random() < sr_rate), rng.getrandbits(16))
        item, _, _ = bt_item(rng, fmt, rng.randint(1, 8), tags.next(), geometry, int(rng.random() < bt_rate),
                             int(rng.random() < 0.2), extra)
        if rng.random() < user_rate:
            for port, width in (("a", model.A_USER_W), ("b", model.B_USER_W)):
                for beat in item.packets[port][0]:
                    beat.user = rng.getrandbits(width)
        items.append(item)
    return items


def bt_proto_items(seed, geometry):
    """The protocol error stream with bt set on most commands, so that the
    short, long and stray B packets are lane-major. A complete B packet of a
    command that gets bt is laid out again lane-major, and a malformed one is
    sent as it is, because its data is never used."""
    rng = random.Random(seed)
    items = proto_items(seed, geometry)
    bt_count = {"short": 0, "long": 0, "stray": 0}
    for item in items:
        if rng.random() < 0.25 and not item.comment.startswith("b "):
            continue
        tag = (item.word >> model.CMD_TAG_LSB) & 0xFF
        item.word |= 1 << model.CMD_BT_BIT
        packets = []
        for packet in item.packets["b"]:
            if len(packet) == geometry.b_beats and packet[0].tid == tag:
                data = transpose_b([beat.data for beat in packet], geometry)
                packet = [model.Beat(beat.tlast, beat.tid, value, beat.user) for beat, value in zip(packet, data)]
            packets.append(packet)
        item.packets["b"] = packets
        for kind in bt_count:
            if item.comment.startswith(f"b {kind}"):
                bt_count[kind] += 1
    if not all(bt_count.values()):
        raise SystemExit(f"bt_proto: bt B packets short, long, stray {bt_count}")
    return items


def top_items(test, seed):
    if test in MX_LP_TESTS or test in MX_DP_TESTS:
        return mx_top_items(test, seed)
    formats_lp = list(RELEASE_LP_FORMATS)
    if test == "bf16_directed":
        return directed_items(os.path.join(repo_root(), "dv", "tests", "cases", "bf16_directed.txt"), seed)
    if test == "bf16_random":
        return random_stream(seed, 200, [fp.FMT_BF16])
    if test == "bf16_stall":
        return random_stream(seed + 1000, 150, [fp.FMT_BF16])
    if test == "fmt_random":
        return random_stream(seed + 2000, 200, formats_lp)
    if test == "proto_errors":
        return proto_items(seed + 3000)
    if test == "reset_traffic":
        return random_stream(seed + 4000, 100, [fp.FMT_BF16])
    if test == "rate":
        return random_stream(seed + 5000, 1000, [fp.FMT_BF16], c_zero_rate=0.0, rows=8)
    if test == "reset_short":
        return random_stream(seed + 30000, 150, formats_lp, c_zero_rate=0.5)
    if test == "sr_directed":
        return sr_directed_items(seed + 13000)
    if test == "int4_directed":
        return directed_items(os.path.join(repo_root(), "dv", "tests", "cases", "int4_directed.txt"), seed)
    if test == "mix_stall":
        return random_stream(seed + 11000, 150, MIX_FORMATS, sr_rate=0.5)
    if test == "rate_sr_int4":
        return random_stream(seed + 12000, 1000, MIX_FORMATS + (fp.FMT_INT4,), c_zero_rate=0.0, rows=8, sr_rate=0.6)
    if test == "fault_sr_int4":
        return random_stream(seed + 14000, 48, FP_LP_FORMATS + (fp.FMT_INT4,) * 4, sr_rate=1.0)
    if test == "fault_mix_lp":
        return fault_mix_items(seed)
    if test in BT_LP_TESTS or test in BT_DP_TESTS:
        return bt_top_items(test, seed)
    if test in FAULT_KIND_TESTS:
        return fault_kind_items(seed, geometry_of(test))
    if test in FAULT_FLAG_TESTS:
        return fault_flag_items(seed)
    dp_formats = list(fp.DP_FORMATS)
    if test == "dp_directed":
        return directed_items(os.path.join(repo_root(), "dv", "tests", "cases", "dp_directed.txt"), seed)
    if test == "dp_random":
        return random_stream(seed + 6000, 200, dp_formats)
    if test == "dp_stall":
        return random_stream(seed + 7000, 150, dp_formats)
    if test == "dp_proto_errors":
        return proto_items(seed + 8000, model.Geometry(model.VARIANT_DP))
    if test == "dp_reset_traffic":
        return random_stream(seed + 9000, 100, dp_formats)
    if test == "dp_rate":
        return random_stream(seed + 10000, 1000, [fp.FMT_FP64], c_zero_rate=0.0, rows=8)
    if test == "dp_reset_short":
        return random_stream(seed + 30500, 150, dp_formats, c_zero_rate=0.5)
    raise SystemExit(f"unknown test {test}")


TOP_TESTS = ("bf16_directed", "bf16_random", "bf16_stall", "fmt_random", "proto_errors", "reset_traffic", "rate")
SR_INT4_TESTS = ("sr_directed", "int4_directed", "mix_stall", "rate_sr_int4", "fault_sr_int4", "fault_mix_lp")
DP_TESTS = ("dp_directed", "dp_random", "dp_stall", "dp_proto_errors", "dp_reset_traffic", "dp_rate")
BT_LP_TESTS = ("bt_equiv", "bt_b2b", "rate_bt", "bt_proto", "bt_reset_traffic", "bt_mix_stall")
BT_DP_TESTS = tuple("dp_" + test for test in BT_LP_TESTS)
# Half the commands with c_zero, for the short reset tests
RESET_SHORT_TESTS = ("reset_short", "dp_reset_short")
# Sets of the fault campaigns, whose R lines end with each row's own flags
ROW_FLAG_TESTS = FAULT_KIND_TESTS + FAULT_FLAG_TESTS + ("fault_mix_lp",)


def bt_top_items(test, seed):
    items = bt_top_set(test, seed)
    geometry = geometry_of(test)
    if not test.endswith("bt_proto"):
        for index, item in enumerate(items):
            if model.Command(item.word, geometry).illegal:
                raise SystemExit(f"{test}: the model takes instruction {index} ({item.word:016x}) as illegal")
    return items


def bt_top_set(test, seed):
    geometry = geometry_of(test)
    base = test[3:] if test.startswith("dp_") else test
    offset = 16000 + 1000 * BT_LP_TESTS.index(base) + (500 if is_dp(geometry) else 0)
    formats = build_formats(geometry)
    if base == "bt_equiv":
        return bt_equiv_items(seed + offset, geometry, test, per_case=2 if is_dp(geometry) else 1)
    if base == "bt_b2b":
        return bt_b2b_items(seed + offset, geometry)
    if base == "rate_bt":
        return bt_rate_items(seed + offset, geometry)
    if base == "bt_proto":
        return bt_proto_items(seed + offset, geometry)
    if base == "bt_reset_traffic":
        return bt_stream_items(seed + offset, geometry, 100, formats, bt_rate=0.75)
    items = bt_stream_items(seed + offset, geometry, 150, formats, sr_rate=0.5)
    check_mix(test, items, geometry)
    return items


def check_mix(name, items, geometry):
    """Fail the generation unless every format of the build comes with and
    without bt, and in the LP build stochastic rounding comes with bt."""
    seen = set()
    for item in items:
        cmd = model.Command(item.word, geometry)
        seen.add((cmd.fmt, cmd.bt))
        seen.add(("sr", cmd.bt and cmd.sr))
    missing = [f"{fmt_label(fmt)} {'with' if bt else 'without'} bt" for fmt in geometry.formats for bt in (0, 1)
               if (fmt, bt) not in seen]
    if geometry.has_sr and ("sr", 1) not in seen:
        missing.append("sr with bt")
    if missing:
        raise SystemExit(f"{name}: no instruction of {', '.join(missing)}")


def geometry_of(test):
    dp = (test in DP_TESTS or test in BT_DP_TESTS or test in MX_DP_TESTS or test in FAULT_FLAG_TESTS
          or test in ("fault_kinds_dp", "dp_reset_short"))
    return model.Geometry(model.VARIANT_DP if dp else model.VARIANT_LP)


def write_lines(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    cell = sub.add_parser("cell", help="single-stage vectors for the LP cell")
    cell.add_argument("--seed", type=int, default=1)
    cell.add_argument("--count", type=int, default=20000)
    cell.add_argument("--fmt", choices=["bf16", "fp16", "e4m3", "e5m2", "int8", "int4", "mixed"] + list(MX_CELL_NAMES) + ["mx"], default="mixed")
    cell.add_argument("--out", required=True)
    top = sub.add_parser("top", help="top-level vector file")
    top.add_argument("--test", choices=TOP_TESTS + SR_INT4_TESTS + DP_TESTS + BT_LP_TESTS + BT_DP_TESTS + MX_LP_TESTS + MX_DP_TESTS
                     + FAULT_KIND_TESTS + FAULT_FLAG_TESTS + RESET_SHORT_TESTS, required=True)
    top.add_argument("--seed", type=int, default=1)
    top.add_argument("--out", required=True)
    review = sub.add_parser("review", help="block scaling review cases as a top-level vector file")
    review.add_argument("--cases", nargs="+", choices=list(model.REVIEW_CASES), default=list(model.REVIEW_CASES))
    review.add_argument("--name", default="mx_review")
    review.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    if args.command == "cell":
        write_lines(args.out, cell_vectors(args.fmt, args.seed, args.count))
    elif args.command == "review":
        write_lines(args.out, vec_lines(args.name, review_items(args.cases)))
    else:
        write_lines(args.out, vec_lines(args.test, top_items(args.test, args.seed), geometry_of(args.test),
                                        row_flags=args.test in ROW_FLAG_TESTS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
