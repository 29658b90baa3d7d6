#!/usr/bin/env python3
"""Self-checks of the Ermine-DPAS reference model against independent arithmetic."""

import functools
import math
import multiprocessing
import os
import random
import re
import struct
import sys
import time
from fractions import Fraction

import ml_dtypes
import numpy as np
import softfloatpy as sf

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import erm_fp as fp  # noqa: E402
import erm_gen as gen  # noqa: E402
import erm_model as model  # noqa: E402

SEED = 7
MAX_REPORTED = 5
FP32_MIN_NORMAL = 2.0**-126
FP32_OVERFLOW = Fraction(2) ** 128 - Fraction(2) ** 103


def require_dtype(name):
    """An ml_dtypes type, or a failed run when the pinned version lacks it."""
    dtype = getattr(ml_dtypes, name, None)
    if dtype is None:
        sys.exit(f"FAIL ml_dtypes {ml_dtypes.__version__} has no {name}, raise its version in requirements.txt")
    return dtype


# Top fraction bit of the formats with a signaling NaN, None for the others
FRAC_MSB = {fp.FMT_BF16: 6, fp.FMT_FP16: 9, fp.FMT_E4M3: None, fp.FMT_E5M2: 1,
            fp.FMT_E2M1: None, fp.FMT_E2M3: None, fp.FMT_E3M2: None}


# Independent element decoding, from ml_dtypes and struct only
class ElemOracle:
    def __init__(self, fmt, dtype, width):
        self.fmt = fmt
        self.width = width
        self.mask = (1 << width) - 1
        info = ml_dtypes.finfo(dtype)
        self.min_normal = float(info.smallest_normal)
        self.emin = int(info.minexp)
        codes = np.arange(1 << width, dtype=np.uint16 if width == 16 else np.uint8)
        with np.errstate(invalid="ignore"):
            self.values = [float(x) for x in codes.view(dtype).astype(np.float64)]
        self.flushed = [math.copysign(0.0, x) if 0 < abs(x) < self.min_normal else x for x in self.values]
        frac_msb = FRAC_MSB[fmt]
        self.signaling = [
            math.isnan(x) and frac_msb is not None and not (code >> frac_msb) & 1 for code, x in enumerate(self.values)
        ]
        self.tops = [self.top(x) for x in self.values]

    def top(self, value):
        """Exponent just above the leading bit, floored at the normal range."""
        if value == 0 or math.isnan(value) or math.isinf(value):
            return None
        return max(math.frexp(value)[1], self.emin + 1)


ORACLES = {
    fp.FMT_BF16: ElemOracle(fp.FMT_BF16, ml_dtypes.bfloat16, 16),
    fp.FMT_FP16: ElemOracle(fp.FMT_FP16, np.float16, 16),
    fp.FMT_E4M3: ElemOracle(fp.FMT_E4M3, ml_dtypes.float8_e4m3fn, 8),
    fp.FMT_E5M2: ElemOracle(fp.FMT_E5M2, ml_dtypes.float8_e5m2, 8),
    fp.FMT_E2M1: ElemOracle(fp.FMT_E2M1, require_dtype("float4_e2m1fn"), 4),
    fp.FMT_E2M3: ElemOracle(fp.FMT_E2M3, require_dtype("float6_e2m3fn"), 6),
    fp.FMT_E3M2: ElemOracle(fp.FMT_E3M2, require_dtype("float6_e3m2fn"), 6),
}
E8M0 = require_dtype("float8_e8m0fnu")
TERMS = {fp.FMT_BF16: 2, fp.FMT_FP16: 2, fp.FMT_E4M3: 4, fp.FMT_E5M2: 4, fp.FMT_INT8: 4}


def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def f32_signaling(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0 and not (bits >> 22) & 1


def f32_top(value):
    return max(math.frexp(value)[1], -125)


def f32_ulp(bits):
    biased = (bits >> 23) & 0xFF
    return Fraction(math.ldexp(1.0, max(biased, 1) - 150))


SF_INVALID = int(sf.ExceptionFlag.INVALID)
SF_OVERFLOW = int(sf.ExceptionFlag.OVERFLOW)
SF_UNDERFLOW = int(sf.ExceptionFlag.UNDERFLOW)
SF_INEXACT = int(sf.ExceptionFlag.INEXACT)


def softfloat_flags():
    raw = int(sf.get_exception_flags())
    flags = 0
    if raw & SF_INVALID:
        flags |= fp.FLAG_NV
    if raw & SF_OVERFLOW:
        flags |= fp.FLAG_OF
    if raw & SF_UNDERFLOW:
        flags |= fp.FLAG_UF
    if raw & SF_INEXACT:
        flags |= fp.FLAG_NX
    return flags


def round_to_f32(value, out_flush):
    """Correctly rounded FP32 of a binary64 value, tininess before rounding."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
    sf.set_exception_flags(0)
    result = sf.f64_to_f32(sf.Float64.from_float(value))
    bits = int.from_bytes(result.to_bytes(), "big")
    flags = softfloat_flags()
    if out_flush and (bits & 0x7F800000) == 0 and (bits & 0x7FFFFF):
        bits &= 0x80000000
        flags |= fp.FLAG_UF | fp.FLAG_NX
    return bits, flags


# Independent check of one LP stage result
def check_lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result, sr=0, r=0):
    """None when the result obeys the specification, else a description."""
    r_bits, r_flags = result
    if fmt == fp.FMT_INT8:
        a_vals = [int.from_bytes(bytes([(a_dword >> (8 * i)) & 0xFF]), "little", signed=bool(a_signed)) for i in range(4)]
        b_vals = [int.from_bytes(bytes([(b_dword >> (8 * i)) & 0xFF]), "little", signed=bool(b_signed)) for i in range(4)]
        expect = (c_bits + sum(x * y for x, y in zip(a_vals, b_vals))) % (1 << 32)
        if (r_bits, r_flags) != (expect, 0):
            return f"int8 expected {expect:08x} 0"
        return None
    if fmt == fp.FMT_INT4:
        a_vals = [int4_value((a_dword >> (4 * i)) & 0xF, a_signed) for i in range(8)]
        b_vals = [int4_value((b_dword >> (4 * i)) & 0xF, b_signed) for i in range(8)]
        expect = (c_bits + sum(x * y for x, y in zip(a_vals, b_vals))) % (1 << 32)
        if (r_bits, r_flags) != (expect, 0):
            return f"int4 expected {expect:08x} 0"
        return None
    if sr:
        return check_sr_stage(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, r, result)

    oracle = ORACLES[fmt]
    terms = TERMS[fmt]
    table = oracle.flushed if in_flush else oracle.values
    a_codes = [(a_dword >> (oracle.width * i)) & oracle.mask for i in range(terms)]
    b_codes = [(b_dword >> (oracle.width * i)) & oracle.mask for i in range(terms)]
    a_vals = [table[x] for x in a_codes]
    b_vals = [table[x] for x in b_codes]
    c_val = f32_value(c_bits)
    if in_flush and 0 < abs(c_val) < FP32_MIN_NORMAL:
        c_val = math.copysign(0.0, c_val)
    inputs = a_vals + b_vals + [c_val]

    # Specials, from binary64 arithmetic
    if any(math.isnan(x) or math.isinf(x) for x in inputs):
        products = [x * y for x, y in zip(a_vals, b_vals)]
        reference = sum(products) + c_val
        nan_input = any(math.isnan(x) for x in inputs)
        invalid = any(oracle.signaling[x] for x in a_codes + b_codes) or f32_signaling(c_bits)
        invalid |= any(math.isnan(p) and not math.isnan(x) and not math.isnan(y) for p, x, y in zip(products, a_vals, b_vals))
        if math.isnan(reference):
            if not nan_input and not any(math.isnan(p) for p in products):
                invalid = True
            expect = (fp.FP32_QNAN, fp.FLAG_NV if invalid else 0)
        else:
            expect = ((0x80000000 if reference < 0 else 0) | fp.FP32_INF, 0)
        if (r_bits, r_flags) != expect:
            return f"special expected {expect[0]:08x} {expect[1]:x}"
        return None

    # Exact terms, each product is exact in binary64
    terms_f = [x * y for x, y in zip(a_vals, b_vals)]
    terms_f.append(c_val)
    tops = [oracle.tops[x] + oracle.tops[y] for x, y, p in zip(a_codes, b_codes, terms_f) if p]
    if c_val != 0:
        tops.append(f32_top(c_val))
    if not tops:
        negative = all(math.copysign(1.0, x) * math.copysign(1.0, y) < 0 for x, y in zip(a_vals, b_vals))
        negative = negative and math.copysign(1.0, c_val) < 0
        expect = (0x80000000 if negative else 0, 0)
        if (r_bits, r_flags) != expect:
            return f"zero expected {expect[0]:08x} 0"
        return None
    top = max(tops)
    in_window = all(lowest_bit(term) >= top - fp.LP_WIN for term in terms_f if term)

    # Correctly rounded when no addend reaches below the window. The sum then
    # spans at most 51 bits, so fsum returns it exactly.
    if in_window:
        total = math.fsum(terms_f)
        expect = round_to_f32(total, out_flush)
        if (r_bits, r_flags) != expect:
            return f"rounding expected {expect[0]:08x} {expect[1]:x}"
        if (r_bits & 0x7F800000) != 0x7F800000 and not (out_flush and r_flags & fp.FLAG_UF):
            if abs(Fraction(f32_value(r_bits)) - Fraction(total)) > f32_ulp(r_bits) / 2:
                return "correctly rounded result outside half an ulp"
        return None

    total = sum(Fraction(term) for term in terms_f)
    unit = Fraction(math.ldexp(1.0, top - fp.LP_WIN))
    slack = (terms + 1) * unit

    # Window rule restated with rational arithmetic
    window_sum = 0
    for term in terms_f:
        if term:
            scaled = abs(Fraction(term)) / unit
            truncated = math.floor(scaled)
            if scaled.denominator != 1:
                truncated |= 1
            window_sum += -truncated if term < 0 else truncated
    if window_sum == 0:
        expect = (0, fp.FLAG_NX)
    else:
        windowed = float(window_sum * unit)
        bits, flags = round_to_f32(windowed, out_flush)
        flags |= fp.FLAG_NX
        if abs(windowed) < FP32_MIN_NORMAL and not flags & fp.FLAG_OF:
            flags |= fp.FLAG_UF
        expect = (bits, flags)
    if (r_bits, r_flags) != expect:
        return f"window rule expected {expect[0]:08x} {expect[1]:x}"

    # Error bound, sticky set
    if not r_flags & fp.FLAG_NX:
        return "sticky addend without inexact"
    if (r_bits & 0x7F800000) == 0x7F800000:
        if r_bits & 0x7FFFFF:
            return "NaN from finite addends"
        if r_flags != fp.FLAG_OF | fp.FLAG_NX or abs(total) < FP32_OVERFLOW - slack:
            return "unexpected overflow"
        if (r_bits >> 31) != (total < 0):
            return "overflow sign"
        return None
    if r_flags & fp.FLAG_OF:
        return "overflow flag on a finite result"
    r_val = Fraction(f32_value(r_bits))
    if out_flush and r_val == 0 and total != 0 and abs(total) < Fraction(FP32_MIN_NORMAL) + slack:
        if not r_flags & fp.FLAG_UF and abs(total) > slack:
            return "flushed result without underflow"
        return None
    if abs(r_val - total) > f32_ulp(r_bits) / 2 + slack:
        return f"error bound exceeded by {float(abs(r_val - total)):g}"
    if r_val != 0 and abs(r_val) < Fraction(FP32_MIN_NORMAL) and not r_flags & fp.FLAG_UF:
        return "denormal inexact result without underflow"
    if abs(r_val) > Fraction(FP32_MIN_NORMAL) and r_flags & fp.FLAG_UF:
        return "underflow on a normal result"
    if out_flush and r_val != 0 and abs(r_val) < Fraction(FP32_MIN_NORMAL):
        return "denormal result under output flush"
    return None


# Stochastic rounding restated with rational arithmetic
class SrExpect:
    def __init__(self, bits, flags, d, exact, slack):
        self.bits = bits
        self.flags = flags
        self.d = d
        self.exact = exact
        self.slack = slack


def sr_expect(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, r):
    """Expected stochastic result, or None where the rounding mode plays no part."""
    oracle = ORACLES[fmt]
    terms = TERMS[fmt]
    table = oracle.flushed if in_flush else oracle.values
    a_codes = [(a_dword >> (oracle.width * i)) & oracle.mask for i in range(terms)]
    b_codes = [(b_dword >> (oracle.width * i)) & oracle.mask for i in range(terms)]
    a_vals = [table[x] for x in a_codes]
    b_vals = [table[x] for x in b_codes]
    c_val = f32_value(c_bits)
    if in_flush and 0 < abs(c_val) < FP32_MIN_NORMAL:
        c_val = math.copysign(0.0, c_val)
    if any(math.isnan(x) or math.isinf(x) for x in a_vals + b_vals + [c_val]):
        return None
    terms_f = [Fraction(x) * Fraction(y) for x, y in zip(a_vals, b_vals)] + [Fraction(c_val)]
    tops = [oracle.tops[x] + oracle.tops[y] for x, y, p in zip(a_codes, b_codes, terms_f) if p]
    if c_val != 0:
        tops.append(f32_top(c_val))
    if not tops:
        return None

    # Window sum, each addend truncated with its sticky bit in bit 0
    unit = Fraction(2) ** (max(tops) - fp.LP_WIN)
    window_sum = 0
    sticky = False
    for term in terms_f:
        scaled = abs(term) / unit
        truncated = math.floor(scaled)
        if scaled.denominator != 1:
            truncated |= 1
            sticky = True
        window_sum += -truncated if term < 0 else truncated
    if window_sum == 0:
        return None
    bits, flags, d = sr_round(window_sum, unit, sticky, r, out_flush)
    exact = sum(terms_f)
    return SrExpect(bits, flags, d, exact, (terms + 1) * unit)


def sr_round(window_sum, unit, sticky, r, out_flush):
    """FP32 bits, flags and D of a non-zero window sum rounded stochastically."""
    value = abs(window_sum) * unit
    sign = int(window_sum < 0)

    # Kept part at the FP32 rounding position 2^q, and the 16 bits below it
    lead = math.floor(math.log2(value))
    while Fraction(2) ** lead > value:
        lead -= 1
    while Fraction(2) ** (lead + 1) <= value:
        lead += 1
    q = max(lead - 23, -149)
    ulp = Fraction(2) ** q
    kept = math.floor(value / ulp)
    rest = value - kept * ulp
    d = math.floor(rest * 2**16 / ulp)
    magnitude = (kept + (d + r >= 1 << 16)) * ulp

    flags = fp.FLAG_NX if rest or sticky else 0
    if flags and value < Fraction(FP32_MIN_NORMAL):
        flags |= fp.FLAG_UF
    if magnitude >= Fraction(2) ** 128:
        bits, flags = fp.FP32_INF, fp.FLAG_OF | fp.FLAG_NX
    elif magnitude < Fraction(FP32_MIN_NORMAL):
        bits = int(magnitude / Fraction(2) ** -149)
        if out_flush and bits:
            bits, flags = 0, flags | fp.FLAG_UF | fp.FLAG_NX
    else:
        bits = f32_bits_of(float(magnitude))
    return (sign << 31) | bits, flags, d


def check_sr_stage(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, r, result):
    expect = sr_expect(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, r)
    if expect is None:
        # Special values and exact zeros come out as with round to nearest
        return check_lp_stage(fmt, in_flush, out_flush, 0, 0, a_dword, b_dword, c_bits, result)
    if result != (expect.bits, expect.flags):
        return f"stochastic rule (D={expect.d:04x} r={r:04x}) expected {expect.bits:08x} {expect.flags:x}"

    # Error bound of stochastic rounding
    r_bits = result[0]
    if (r_bits & 0x7F800000) == 0x7F800000 or (out_flush and r_bits & 0x7FFFFFFF == 0):
        return None
    error = abs(Fraction(f32_value(r_bits)) - expect.exact)
    if error >= f32_ulp(r_bits) + expect.slack:
        return f"stochastic error bound exceeded by {float(error):g}"
    return None


def int4_value(nibble, signed):
    return nibble - 16 if signed and nibble >= 8 else nibble


def lowest_bit(value):
    """Exponent of the lowest set bit of a non-zero binary64 value."""
    num, den = value.as_integer_ratio()
    num = abs(num)
    return (num & -num).bit_length() - den.bit_length()


class StageChecker:
    """Stage observer that checks every LP stage the model evaluates."""

    def __init__(self):
        self.count = 0
        self.failures = []

    def __call__(self, fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result, sr=0, r=0, mx=0, xa=127, xb=127):
        self.count += 1
        if mx or fmt in fp.MXFP_FORMATS:
            error = check_mx_stage(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, result, sr, r, mx, xa, xb)
        else:
            error = check_lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result, sr, r)
        if error and len(self.failures) < MAX_REPORTED:
            args = f"fmt={fmt} modes={in_flush}{out_flush}{a_signed}{b_signed} a={a_dword:08x} b={b_dword:08x} c={c_bits:08x}"
            if sr:
                args += f" r={r:04x}"
            if mx:
                args += f" xa={xa:02x} xb={xb:02x}"
            self.failures.append(f"{args} got {result[0]:08x} {result[1]:x}: {error}")
        elif error:
            self.failures.append(None)


def with_checker(func, *args):
    checker = StageChecker()
    fp.stage_observer = checker
    try:
        detail = func(*args)
    finally:
        fp.stage_observer = None
    return checker, detail


class Group:
    def __init__(self, name):
        self.name = name
        self.checks = 0
        self.failures = []
        self.cpu = 0.0

    def fail(self, text):
        self.failures.append(text)


# Products of every E4M3 and E5M2 pair
def product_pair_failures(fmt, pairs):
    oracle = ORACLES[fmt]
    failures = []
    count = 0
    for in_flush in (0, 1):
        table = oracle.flushed if in_flush else oracle.values
        for code_a, code_b in pairs:
            x = table[code_a]
            y = table[code_b]
            if math.isnan(x) or math.isnan(y) or math.isinf(x) or math.isinf(y):
                continue
            count += 1
            sign, sig, top, width = fp.product_addend(
                fmt, fp.decode_elem(fmt, code_a, in_flush), fp.decode_elem(fmt, code_b, in_flush)
            )
            # Products of these formats are exact in binary64
            exact = x * y
            value = math.ldexp(sig, top - width)
            problem = None
            if (-value if sign else value) != exact:
                problem = f"value {value!r} expected {exact!r}"
            elif sign != (math.copysign(1.0, x) * math.copysign(1.0, y) < 0):
                problem = "sign"
            elif sig >> width or sig < 0:
                problem = "significand wider than the field"
            elif sig and top != oracle.tops[code_a] + oracle.tops[code_b]:
                problem = f"field top {top}"
            elif abs(exact) >= math.ldexp(1.0, top):
                problem = "value not below 2^top"
            if problem:
                failures.append(f"{fmt} {code_a:04x}*{code_b:04x} flush={in_flush}: {problem}")
                if len(failures) >= MAX_REPORTED:
                    return count, failures
    return count, failures


def all_pairs(width):
    codes = range(1 << width)
    return [(a, b) for a in codes for b in codes]


def edge_codes16(fmt):
    form = fp.ELEM_FORMATS[fmt]
    top = (1 << form.exp_bits) - 1
    fracs = (0, 1, 2, (1 << form.frac_bits) - 1, 1 << (form.frac_bits - 1))
    codes = []
    for sign in (0, 1):
        for exp in (0, 1, 2, form.bias - 1, form.bias, form.bias + 1, top - 2, top - 1, top):
            for frac in fracs:
                codes.append((sign << 15) | (exp << form.frac_bits) | frac)
    return codes


def sampled_pairs(fmt, seed, count):
    rng = random.Random(seed)
    pairs = [(rng.getrandbits(16), rng.getrandbits(16)) for _ in range(count)]
    edges = edge_codes16(fmt)
    pairs += [(a, b) for a in edges for b in edges]
    denormals = [(s << 15) | f for s in (0, 1) for f in range(1, 1 << fp.ELEM_FORMATS[fmt].frac_bits)]
    pairs += [(a, rng.getrandbits(16)) for a in denormals for _ in range(4)]
    pairs += [(a, b) for a in denormals for b in edges]
    return pairs


# INT8 chains against NumPy int32
def int8_chain_failures(seed, rows):
    rng = np.random.default_rng(seed)
    failures = []
    count = 0
    geometry = model.Geometry()
    for a_signed in (0, 1):
        for b_signed in (0, 1):
            a_bytes = rng.integers(0, 256, size=(rows, 8, 4), dtype=np.uint8)
            b_bytes = rng.integers(0, 256, size=(8, 16, 4), dtype=np.uint8)
            a_bytes[: rows // 8] = rng.choice(np.array([0x00, 0x7F, 0x80, 0xFF], dtype=np.uint8), size=(rows // 8, 8, 4))
            b_bytes[:2] = rng.choice(np.array([0x00, 0x7F, 0x80, 0xFF], dtype=np.uint8), size=(2, 16, 4))
            c_words = rng.integers(0, 1 << 32, size=(rows, 16), dtype=np.uint32)
            c_words[0, :4] = np.array([0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0], dtype=np.uint32)

            a_int = (a_bytes.view(np.int8) if a_signed else a_bytes).astype(np.int32)
            b_int = (b_bytes.view(np.int8) if b_signed else b_bytes).astype(np.int32)
            expect = c_words.view(np.int32).copy()
            with np.errstate(over="ignore"):
                for stage in range(8):
                    expect = expect + np.einsum("re,le->rl", a_int[:, stage, :], b_int[stage, :, :]).astype(np.int32)
            expect = expect.view(np.uint32)

            word = model.encode_command(fp.FMT_INT8, 1, 0, a_signed=a_signed, b_signed=b_signed, in_flush=1, out_flush=1)
            cmd = model.Command(word, geometry)
            b_beats = [gen.pack_words([int.from_bytes(b_bytes[s, l].tobytes(), "little") for l in range(16)], 32) for s in range(8)]
            for row in range(rows):
                a_row = gen.pack_words([int.from_bytes(a_bytes[row, s].tobytes(), "little") for s in range(8)], 32)
                c_row = gen.pack_words([int(x) for x in c_words[row]], 32)
                lanes, flags = model.lp_row(cmd, geometry, a_row, b_beats, c_row)
                count += 1
                if lanes != [int(x) for x in expect[row]] or flags:
                    failures.append(f"int8 signed={a_signed}{b_signed} row {row}")
    return count, failures[:MAX_REPORTED]


# Single addends and sums that fit exactly, against SoftFloat
def f32_bits_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def softfloat_fma32(a_bits, b_bits, c_bits):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
    sf.set_exception_flags(0)
    result = sf.f32_mul_add(
        sf.Float32.from_bytes(a_bits.to_bytes(4, "big")),
        sf.Float32.from_bytes(b_bits.to_bytes(4, "big")),
        sf.Float32.from_bytes(c_bits.to_bytes(4, "big")),
    )
    return int.from_bytes(result.to_bytes(), "big"), softfloat_flags()


def softfloat_add32(a_bits, b_bits):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
    sf.set_exception_flags(0)
    result = sf.f32_add(sf.Float32.from_bytes(a_bits.to_bytes(4, "big")), sf.Float32.from_bytes(b_bits.to_bytes(4, "big")))
    return int.from_bytes(result.to_bytes(), "big"), softfloat_flags()


def single_addend_failures(seed, count):
    """One live addend (a product or c) against one SoftFloat operation."""
    rng = random.Random(seed)
    failures = []
    checks = 0
    for index in range(count):
        fmt = rng.choice((fp.FMT_BF16, fp.FMT_FP16, fp.FMT_E4M3, fp.FMT_E5M2))
        form = fp.ELEM_FORMATS[fmt]
        oracle = ORACLES[fmt]
        terms = TERMS[fmt]
        width = oracle.width
        zero_sign = rng.getrandbits(1)
        zero_elem = zero_sign << (width - 1)
        slot = rng.randrange(terms)
        x = gen.random_value(form, rng, 0.0)
        y = gen.random_value(form, rng, 0.0)
        a_elems = [zero_elem] * terms
        b_elems = [gen.random_value(form, rng, 0.0) for _ in range(terms)]
        use_product = index % 2 == 0
        if use_product:
            a_elems[slot], b_elems[slot] = x, y
            c_bits = rng.getrandbits(1) << 31
        else:
            c_bits = gen.random_value(fp.FP32_FORMAT, rng, 0.0)
        a_dword = fp.join_dword(fmt, a_elems)
        b_dword = fp.join_dword(fmt, b_elems)
        got = fp.lp_stage(fmt, 0, 0, 0, 0, a_dword, b_dword, c_bits)
        checks += 1

        if use_product:
            # Widening to FP32 is exact, so the fused result is one FMA
            xa = f32_bits_of(oracle.values[x])
            xb = f32_bits_of(oracle.values[y])
            expect = softfloat_fma32(xa, xb, c_bits)
            others_negative = all(
                math.copysign(1.0, oracle.values[p]) * math.copysign(1.0, oracle.values[q]) < 0
                for k, (p, q) in enumerate(zip(a_elems, b_elems))
                if k != slot
            )
            if expect[0] in (0, 0x80000000) and oracle.values[x] * oracle.values[y] == 0:
                sign = (expect[0] >> 31) and others_negative
                expect = (0x80000000 if sign else 0, expect[1])
        else:
            expect = softfloat_add32(c_bits, 0)
            negative_zeros = all(math.copysign(1.0, oracle.values[p]) * math.copysign(1.0, oracle.values[q]) < 0 for p, q in zip(a_elems, b_elems))
            if c_bits == 0x80000000 and negative_zeros:
                expect = (0x80000000, 0)
        if got != expect:
            failures.append(f"fmt={fmt} a={a_dword:08x} b={b_dword:08x} c={c_bits:08x} got {got[0]:08x} {got[1]:x} expected {expect[0]:08x} {expect[1]:x}")
            if len(failures) >= MAX_REPORTED:
                break
    return checks, failures


def exact_sum_failures(seed, count):
    """Sums of clustered addends that fit the window, against SoftFloat rounding."""
    rng = random.Random(seed)
    failures = []
    checks = 0
    for _ in range(count):
        fmt = rng.choice((fp.FMT_BF16, fp.FMT_FP16, fp.FMT_E4M3, fp.FMT_E5M2))
        form = fp.ELEM_FORMATS[fmt]
        terms = TERMS[fmt]
        a, b, c = gen.scenario_cluster(fmt, form, rng, terms)
        if rng.random() < 0.3:
            a, b, c = gen.scenario_cancel(fmt, form, rng, terms)
        out_flush = rng.getrandbits(1)
        a_dword = fp.join_dword(fmt, a)
        b_dword = fp.join_dword(fmt, b)
        got = fp.lp_stage(fmt, 0, out_flush, 0, 0, a_dword, b_dword, c)
        oracle = ORACLES[fmt]
        total = sum(Fraction(oracle.values[x]) * Fraction(oracle.values[y]) for x, y in zip(a, b)) + Fraction(f32_value(c))
        as_double = float(total)
        if Fraction(as_double) != total:
            continue
        checks += 1
        expect = round_to_f32(as_double, out_flush)
        if got != expect:
            failures.append(f"fmt={fmt} a={a_dword:08x} b={b_dword:08x} c={c:08x} got {got[0]:08x} {got[1]:x} expected {expect[0]:08x} {expect[1]:x}")
            if len(failures) >= MAX_REPORTED:
                break
    return checks, failures


# DP chains against SoftFloat
def random_f64(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice((0, 1 << 63, 0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000001, 0x0000000000000001))
    exp = rng.choice((rng.randint(1, 2046), 1023 + rng.randint(-20, 20)))
    return (rng.getrandbits(1) << 63) | (exp << 52) | rng.getrandbits(52)


def random_f32_short(rng):
    exp = 127 + rng.randint(-10, 10)
    return (rng.getrandbits(1) << 31) | (exp << 23) | (rng.getrandbits(11) << 12)


def f64_fraction(bits):
    return Fraction(struct.unpack("<d", struct.pack("<Q", bits))[0])


def dp_failures(seed, rows):
    rng = random.Random(seed)
    failures = []
    checks = 0
    geometry = model.Geometry(model.VARIANT_DP)
    for fmt in (fp.FMT_FP64, fp.FMT_FP32):
        for _ in range(rows):
            if fmt == fp.FMT_FP64:
                values = [random_f64(rng) for _ in range(8 + 32 + 4)]
            else:
                values = [random_f32_short(rng) for _ in range(8 + 32 + 4)]
            a_vals, b_vals, c_vals = values[:8], values[8:40], values[40:]
            a_row = gen.pack_words(a_vals, 64)
            b_beats = [gen.pack_words(b_vals[8 * b : 8 * b + 8], 64) for b in range(4)]
            c_row = gen.pack_words(c_vals, 64)
            cmd = model.Command(model.encode_command(fmt, 1, 0), geometry)
            lanes, flags = model.dp_row(cmd, geometry, a_row, b_beats, c_row)
            expect_flags = 0
            for lane in range(4):
                partial = c_vals[lane]
                for stage in range(8):
                    b_val = b_vals[8 * (stage // 2) + lane + 4 * (stage % 2)]
                    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
                    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
                    sf.set_exception_flags(0)
                    if fmt == fp.FMT_FP64:
                        result = sf.f64_mul_add(
                            sf.Float64.from_bytes(a_vals[stage].to_bytes(8, "big")),
                            sf.Float64.from_bytes(b_val.to_bytes(8, "big")),
                            sf.Float64.from_bytes(partial.to_bytes(8, "big")),
                        )
                    else:
                        result = sf.f32_mul_add(
                            sf.Float32.from_bytes(a_vals[stage].to_bytes(4, "big")),
                            sf.Float32.from_bytes(b_val.to_bytes(4, "big")),
                            sf.Float32.from_bytes(partial.to_bytes(4, "big")),
                        )
                    partial = int.from_bytes(result.to_bytes(), "big")
                    expect_flags |= softfloat_flags()
                checks += 1
                if lanes[lane] != partial:
                    failures.append(f"dp fmt={fmt} lane {lane}: {lanes[lane]:x} expected {partial:x}")
            if flags != expect_flags:
                failures.append(f"dp fmt={fmt} flags {flags:x} expected {expect_flags:x}")

    # Call wiring against rational arithmetic
    for _ in range(rows):
        a, b, c = (1023 + rng.randint(-30, 30) for _ in range(3))
        a_bits = (rng.getrandbits(1) << 63) | (a << 52) | rng.getrandbits(52)
        b_bits = (rng.getrandbits(1) << 63) | (b << 52) | rng.getrandbits(52)
        c_bits = (rng.getrandbits(1) << 63) | (c << 52) | rng.getrandbits(52)
        exact = f64_fraction(a_bits) * f64_fraction(b_bits) + f64_fraction(c_bits)
        expect = struct.unpack("<Q", struct.pack("<d", float(exact)))[0]
        got, _ = fp.dp_stage(fp.FMT_FP64, a_bits, b_bits, c_bits)
        checks += 1
        if got != expect:
            failures.append(f"fp64 wiring a={a_bits:x} b={b_bits:x} c={c_bits:x}")
        a32, b32, c32 = (random_f32_short(rng) for _ in range(3))
        exact = Fraction(f32_value(a32)) * Fraction(f32_value(b32)) + Fraction(f32_value(c32))
        # The exact value fits binary64, so one conversion rounds once
        expect = f32_bits_of(float(exact))
        got, _ = fp.dp_stage(fp.FMT_FP32, a32, b32, c32)
        checks += 1
        if got != expect:
            failures.append(f"fp32 wiring a={a32:x} b={b32:x} c={c32:x}")
    return checks, failures[:MAX_REPORTED]


# DP vector sets, every row recomputed with SoftFloat and our own flush rule
DP_WIDTH = {fp.FMT_FP64: (64, 11, 52), fp.FMT_FP32: (32, 8, 23)}


def dp_flush_ref(bits, fmt):
    width, exp_bits, frac_bits = DP_WIDTH[fmt]
    if (bits >> frac_bits) & ((1 << exp_bits) - 1) == 0:
        return bits & (1 << (width - 1))
    return bits


def dp_fma_ref(fmt, in_flush, out_flush, a_bits, b_bits, c_bits):
    width = DP_WIDTH[fmt][0]
    mask = (1 << width) - 1
    a_bits, b_bits, c_bits = a_bits & mask, b_bits & mask, c_bits & mask
    if in_flush:
        a_bits, b_bits, c_bits = (dp_flush_ref(x, fmt) for x in (a_bits, b_bits, c_bits))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if fmt == fp.FMT_FP64:
        args = (sf.Float64.from_bytes(x.to_bytes(8, "big")) for x in (a_bits, b_bits, c_bits))
        result = int.from_bytes(sf.f64_mul_add(*args).to_bytes(), "big")
    else:
        args = (sf.Float32.from_bytes(x.to_bytes(4, "big")) for x in (a_bits, b_bits, c_bits))
        result = int.from_bytes(sf.f32_mul_add(*args).to_bytes(), "big")
    flags = softfloat_flags()
    if out_flush and dp_flush_ref(result, fmt) != result:
        result = dp_flush_ref(result, fmt)
        flags |= fp.FLAG_UF | fp.FLAG_NX
    return result, flags


def dp_top_failures(test, part, parts):
    """Rows of a DP vector set against a chain computed here from the packets."""
    failures = []
    checks = 0
    items = cached_items(test)
    outcomes = cached_outcomes(test)
    size = (len(items) + parts - 1) // parts
    lane_mask = (1 << 64) - 1
    for index in range(part * size, min(len(items), (part + 1) * size)):
        item, outcome = items[index], outcomes[index]
        cmd = outcome.cmd
        packets = item.packets
        well_formed = (
            len(packets["a"]) == 1
            and len(packets["a"][0]) == cmd.rows
            and len(packets["b"]) == 1
            and len(packets["b"][0]) == 4
            and len(packets["c"]) == (0 if cmd.c_zero else 1)
            and all(len(p) == cmd.rows for p in packets["c"])
            and all(beat.tid == cmd.tag for port in "abc" for p in packets[port] for beat in p)
        )
        if cmd.illegal:
            checks += 1
            if not all(beat.tuser & 1 and beat.data == 0 for beat in outcome.beats):
                failures.append(f"{test} instruction {index}: illegal command not poisoned")
            continue
        # Framing errors are checked by the framing group
        if not well_formed:
            continue
        flags = 0
        b_data = [beat.data for beat in packets["b"][0]]
        for row in range(cmd.rows):
            a_data = packets["a"][0][row].data
            row_data = 0
            for lane in range(4):
                partial = 0 if cmd.c_zero else (packets["c"][0][row].data >> (64 * lane)) & lane_mask
                for stage in range(8):
                    a_bits = (a_data >> (64 * stage)) & lane_mask
                    b_bits = (b_data[stage // 2] >> (64 * (lane + 4 * (stage % 2)))) & lane_mask
                    partial, stage_flags = dp_fma_ref(cmd.fmt, cmd.in_flush, cmd.out_flush, a_bits, b_bits, partial)
                    flags |= stage_flags
                row_data |= partial << (64 * lane)
            tuser = (flags << 1) | (row << 5) | (cmd.tag << 8)
            beat = outcome.beats[row]
            checks += 1
            if (beat.data, beat.tuser, beat.tlast) != (row_data, tuser, int(row == cmd.rows - 1)):
                failures.append(
                    f"{test} instruction {index} row {row}: model {beat.tuser:04x} {beat.data:x}, expected {tuser:04x} {row_data:x}"
                )
    return checks, failures[:MAX_REPORTED]


# Hand-worked DP corner results: (row, lane) -> (lane bits, row flags)
DP_DIRECTED_EXPECT = {
    "dp_inf_times_zero": {(0, 0): (0x7FF8000000000000, 0x1), (0, 2): (0x7FF0000000000000, 0x1), (1, 3): (0x7FF8000000000000, 0x1)},
    "dp_inf_times_zero_qnan_addend": {(0, 0): (0x7FF8000000000000, 0x1), (0, 3): (0x7FF8000000000000, 0x1)},
    "dp_cancel_exact": {(0, 0): (0x0000000000000000, 0x0), (2, 3): (0x3FE0000000000000, 0x0)},
    "dp_cancel_across_stages": {(0, 0): (0x0000000000000000, 0x0), (1, 1): (0x0000000000000000, 0x0)},
    "dp_zero_negative": {(0, 0): (0x8000000000000000, 0x0), (0, 1): (0x0000000000000000, 0x0), (1, 2): (0x0000000000000000, 0x0)},
    "dp_zero_czero": {(0, 0): (0x0000000000000000, 0x0)},
    "dp_denormal_out_flush": {(0, 0): (0x0000000000000000, 0xC), (2, 0): (0x8010000000000000, 0xC)},
    "dp_denormal_honored": {(0, 0): (0x0000000000020000, 0x0), (1, 0): (0x0000000000000002, 0xC)},
    "dp_underflow_threshold": {(0, 0): (0x0010000000000000, 0x8), (1, 0): (0x0010000000000000, 0xC)},
    "dp_overflow_threshold": {(0, 0): (0x7FEFFFFFFFFFFFFF, 0x8), (1, 0): (0x7FEFFFFFFFFFFFFF, 0x8), (3, 0): (0x7FF0000000000000, 0xA)},
    "dp_fp32_flags": {
        (0, 0): (0x40000000, 0x0),
        (1, 0): (0x3F800000, 0x8),
        (2, 0): (0x00000001, 0xC),
        (2, 1): (0x00000018, 0xC),
        (3, 2): (0x7FC00000, 0xF),
    },
    "dp_fp32_thresholds": {
        (0, 0): (0x7F7FFFFF, 0x8),
        (1, 0): (0x00800000, 0x8),
        (2, 0): (0x00800000, 0xC),
        (3, 0): (0x7F800000, 0xE),
    },
    "dp_fp32_denormal_modes": {(0, 0): (0x00000000, 0xC)},
}


def dp_directed_failures():
    failures = []
    checks = 0
    by_label = {item.comment: outcome for item, outcome in zip(cached_items("dp_directed"), cached_outcomes("dp_directed"))}
    for label, expects in DP_DIRECTED_EXPECT.items():
        if label not in by_label:
            failures.append(f"{label}: missing from the case file")
            continue
        for (row, lane), (data, flags) in expects.items():
            checks += 1
            beat = by_label[label].beats[row]
            got = (beat.data >> (64 * lane)) & ((1 << 64) - 1)
            got_flags = (beat.tuser >> 1) & 0xF
            if got != data or got_flags != flags:
                failures.append(f"{label} row {row} lane {lane}: {got:016x} {got_flags:x}, expected {data:016x} {flags:x}")
    return checks, failures


# Transaction model behaviour on hand-built streams
def framing_failures():
    failures = []
    checks = 0
    geometry = model.Geometry()
    rng = random.Random(5)

    def stream(specs):
        """Commands and beats from (word, {port: [(tid, beats)]}) pairs."""
        words = []
        beats = {"a": [], "b": [], "c": []}
        for word, packets in specs:
            words.append(word)
            for port, plist in packets.items():
                for tid, count in plist:
                    for i in range(count):
                        beats[port].append(model.Beat(int(i == count - 1), tid, rng.getrandbits(256)))
        return words, beats

    def cmd(tag, rows=2, **kw):
        return model.encode_command(fp.FMT_BF16, rows, tag, **kw)

    def full(tag, rows=2, c=True):
        packets = {"a": [(tag, rows)], "b": [(tag, 8)]}
        if c:
            packets["c"] = [(tag, rows)]
        return packets

    cases = []
    cases.append(("clean", [(cmd(1), full(1)), (cmd(2, 3), full(2, 3))], [False, False], 0))
    cases.append(("a short", [(cmd(1, 3), {"a": [(1, 2)], "b": [(1, 8)], "c": [(1, 3)]}), (cmd(2), full(2))], [True, False], 1 << 1))
    cases.append(("b long", [(cmd(1), {"a": [(1, 2)], "b": [(1, 9)], "c": [(1, 2)]}), (cmd(2), full(2))], [True, False], 1 << 5))
    cases.append(("c stray", [(cmd(1), {"a": [(1, 2)], "b": [(1, 8)], "c": [(7, 3), (1, 2)]}), (cmd(2), full(2))], [False, False], 1 << 9))
    cases.append(("illegal", [(cmd(1, extra=1 << 7), full(1)), (cmd(2), full(2))], [True, False], 1))
    cases.append(
        ("c for c_zero", [(cmd(1, c_zero=1), {"a": [(1, 2)], "b": [(1, 8)], "c": [(1, 2)]}), (cmd(2), full(2))], [False, False], 1 << 9)
    )
    cases.append(("illegal c_zero", [(cmd(1, c_zero=1, extra=1 << 15), full(1, c=False)), (cmd(2), full(2))], [True, False], 1))
    for name, specs, poisoned, proto in cases:
        words, beats = stream(specs)
        outcomes, got_proto, leftovers = model.run(words, beats["a"], beats["b"], beats["c"], geometry)
        checks += 1
        got_poison = [o.poisoned for o in outcomes]
        if got_poison != poisoned or got_proto != proto or any(leftovers.values()):
            failures.append(f"{name}: poison {got_poison} proto {got_proto:x} leftovers {leftovers}")
        for outcome in outcomes:
            for row, beat in enumerate(outcome.beats):
                checks += 1
                expect_tuser = (outcome.cmd.tag << 8) | (row << 5) | int(outcome.poisoned)
                if outcome.poisoned and (beat.data or beat.tuser != expect_tuser):
                    failures.append(f"{name}: poisoned beat {row}")
                if (beat.tuser & 0xFFE1) != (expect_tuser & 0xFFE1) or beat.tlast != int(row == outcome.cmd.rows - 1):
                    failures.append(f"{name}: tuser or tlast of beat {row}")
    return checks, failures


# Hand-computed results of directed cases
DIRECTED_EXPECT = {
    # label: {(row, lane): (data, cumulative tuser flags)}
    "inf_times_zero": {(0, 0): (0x7FC00000, fp.FLAG_NV), (0, 5): (0x7F800000, None), (2, 3): (0x41000000, None), (2, 12): (0x41040000, None)},
    "cancel_products": {(0, 0): (0x00000000, 0), (1, 0): (0x40500000, 0)},
    "cancel_with_c": {(0, 0): (0x40000000, 0), (1, 3): (0x00000000, 0)},
    "denormal_no_flush": {(0, 0): (0x00002000, fp.FLAG_NX), (0, 4): (0x1C800000, fp.FLAG_NX)},
    "denormal_out_flush": {(0, 0): (0x00000000, fp.FLAG_UF | fp.FLAG_NX)},
    "denormal_in_flush": {(0, 0): (0x00000000, 0)},
    "overflow_products": {(0, 0): (0x7F800000, fp.FLAG_OF | fp.FLAG_NX), (1, 0): (0xFF800000, None)},
    "no_overflow_below_half_ulp": {(0, 0): (0x7F7FFFFF, fp.FLAG_NX)},
    "nan_with_inf_times_zero": {(0, 0): (0x7FC00000, fp.FLAG_NV)},
    "zero_negative": {(0, 0): (0x80000000, 0), (1, 0): (0x00000000, 0), (1, 8): (0x80000000, 0)},
    "zero_czero": {(0, 0): (0x00000000, 0)},
    "zero_positive_products": {(0, 0): (0x00000000, 0)},
    "zero_flushed_inputs": {(0, 0): (0x80000000, 0), (1, 0): (0x00000000, 0)},
}


def directed_failures():
    failures = []
    checks = 0
    items = gen.top_items("bf16_directed", 1)
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    outcomes, _, _ = model.run([item.word for item in items], streams["a"], streams["b"], streams["c"])
    by_label = {item.comment: outcome for item, outcome in zip(items, outcomes)}
    for label, expects in DIRECTED_EXPECT.items():
        if label not in by_label:
            failures.append(f"{label}: missing from the case file")
            continue
        outcome = by_label[label]
        for (row, lane), (data, flags) in expects.items():
            checks += 1
            beat = outcome.beats[row]
            got = (beat.data >> (32 * lane)) & 0xFFFFFFFF
            got_flags = (beat.tuser >> 1) & 0xF
            if got != data or (flags is not None and got_flags != flags):
                failures.append(f"{label} row {row} lane {lane}: {got:08x} {got_flags:x}, expected {data:08x} {flags}")
    return checks, failures


# Cell cases worked by hand
def hand_case_failures():
    failures = []
    checks = 0
    cases_dir = os.path.join(gen.repo_root(), "dv", "tests", "cases")
    for name in sorted(os.listdir(cases_dir)):
        if not name.startswith("cell_") or not name.endswith(".txt"):
            continue
        with open(os.path.join(cases_dir, name), encoding="ascii") as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                values = [int(x, 16) for x in fields]
                checks += 1
                got = fp.lp_stage(*values[:8])
                if got != (values[8], values[9]):
                    failures.append(f"{name}:{number}: model {got[0]:08x} {got[1]:x}, file {values[8]:08x} {values[9]:x}")
    return checks, failures


# Generated vector sets, every stage checked
def run_items(items):
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    model.run([item.word for item in items], streams["a"], streams["b"], streams["c"])


@functools.lru_cache(maxsize=None)
def cached_items(test):
    return gen.top_items(test, 1)


@functools.lru_cache(maxsize=None)
def cached_outcomes(test):
    items = cached_items(test)
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    outcomes, _, _ = model.run([item.word for item in items], streams["a"], streams["b"], streams["c"], gen.geometry_of(test))
    return outcomes


def top_chunk(task):
    test, part, parts = task
    items = cached_items(test)
    if parts > 1:
        size = (len(items) + parts - 1) // parts
        items = items[part * size : (part + 1) * size]
    checker, _ = with_checker(run_items, items)
    return checker.count, checker.failures


def cell_chunk(task):
    fmt_name, seed, count = task
    lines = gen.cell_vectors(fmt_name, seed, count)
    checker = StageChecker()
    for line in lines:
        fields = [int(x, 16) for x in line.split()]
        checker(*fields[:8], (fields[8], fields[9]))
    return checker.count, checker.failures


# Corners that every cell vector set must reach
FP_BINS = (
    "zero input",
    "denormal input kept",
    "denormal input flushed",
    "infinity input",
    "quiet NaN input",
    "signaling NaN input",
    "infinity times zero",
    "exact cancellation",
    "overflow",
    "denormal result",
    "flushed result",
    "gap beyond the window",
    "sticky-only addend",
    "negative zero result",
    "correct rounding",
)
INT_BINS = ("int8 extremes", "int32 wrap")

# Products of these formats stay far below the FP32 overflow threshold, and
# E4M3 has no infinity.
UNREACHABLE_BINS = {
    (fp.FMT_FP16, "overflow"),
    (fp.FMT_E4M3, "overflow"),
    (fp.FMT_E5M2, "overflow"),
    (fp.FMT_E4M3, "infinity times zero"),
}


def cell_bins(fields):
    fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, r_bits, r_flags = fields
    hits = set()
    if fmt == fp.FMT_INT8:
        elems = fp.split_dword(fmt, a_dword) + fp.split_dword(fmt, b_dword)
        if set(elems) & {0x7F, 0x80, 0xFF}:
            hits.add("int8 extremes")
        a_vals = [x - 256 if a_signed and x & 0x80 else x for x in fp.split_dword(fmt, a_dword)]
        b_vals = [x - 256 if b_signed and x & 0x80 else x for x in fp.split_dword(fmt, b_dword)]
        signed_c = c_bits - (1 << 32) if c_bits >> 31 else c_bits
        total = signed_c + sum(x * y for x, y in zip(a_vals, b_vals))
        if not -(1 << 31) <= total < (1 << 31):
            hits.add("int32 wrap")
        return hits
    oracle = ORACLES[fmt]
    codes = fp.split_dword(fmt, a_dword) + fp.split_dword(fmt, b_dword)
    values = [oracle.values[x] for x in codes] + [f32_value(c_bits)]
    for x in values:
        if x == 0:
            hits.add("zero input")
        elif math.isinf(x):
            hits.add("infinity input")
        elif 0 < abs(x) < oracle.min_normal:
            hits.add("denormal input flushed" if in_flush else "denormal input kept")
    if any(math.isnan(oracle.values[x]) and not oracle.signaling[x] for x in codes):
        hits.add("quiet NaN input")
    if any(oracle.signaling[x] for x in codes) or f32_signaling(c_bits):
        hits.add("signaling NaN input")
    table = oracle.flushed if in_flush else oracle.values
    pairs = zip([table[x] for x in fp.split_dword(fmt, a_dword)], [table[x] for x in fp.split_dword(fmt, b_dword)])
    if any((math.isinf(x) and y == 0) or (math.isinf(y) and x == 0) for x, y in pairs):
        hits.add("infinity times zero")
    if r_flags & fp.FLAG_OF:
        hits.add("overflow")
    if r_bits & 0x7F800000 == 0 and r_bits & 0x7FFFFF:
        hits.add("denormal result")
    if out_flush and r_bits & 0x7FFFFFFF == 0 and r_flags & fp.FLAG_UF:
        hits.add("flushed result")
    if r_bits == 0x80000000:
        hits.add("negative zero result")
    trace = fp.StageTrace()
    fp.lp_stage_fp(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, trace)
    live = [t for t in trace.addends if t[1]]
    if not trace.special and live:
        if trace.sum == 0:
            hits.add("exact cancellation")
        if max(t[2] for t in live) - min(t[2] for t in live) > fp.LP_WIN:
            hits.add("gap beyond the window")
        if any(t[2] <= trace.top - fp.LP_WIN for t in live):
            hits.add("sticky-only addend")
        if not trace.sticky and r_flags & fp.FLAG_NX:
            hits.add("correct rounding")
    return hits


def coverage_failures(fmt_name, seed, count):
    counts = {}
    formats = set()
    for line in gen.cell_vectors(fmt_name, seed, count):
        fields = [int(x, 16) for x in line.split()]
        formats.add(fields[0])
        for name in cell_bins(fields):
            key = (fields[0], name)
            counts[key] = counts.get(key, 0) + 1
    failures = []
    checks = 0
    for fmt in sorted(formats):
        bins = INT_BINS if fmt == fp.FMT_INT8 else FP_BINS
        for name in bins:
            if (fmt, name) in UNREACHABLE_BINS:
                continue
            checks += 1
            if counts.get((fmt, name), 0) < 5:
                failures.append(f"{fp.FMT_NAMES[fmt]}: {name} hit {counts.get((fmt, name), 0)} times")
    return checks, failures


# Corners that every block-scaled cell set must reach
MX_BINS = (
    "NaN scale",
    "NaN scale beside invalid",
    "scale 255 without mx",
    "overflow from the scales",
    "underflow from the scales",
    "sticky-only addend",
    "exact cancellation",
    "negative zero result",
    "zero products beside -0",
    "denormal result",
    "stochastic result off nearest",
    "ignored bits 7:6",
)

# INT8 without mx is the integer path, which these sets leave out. An MXINT8
# zero product sum is +0, so -0 comes only from a negative result rounded or
# flushed to zero.
MX_UNREACHABLE = {
    (fp.FMT_INT8, "scale 255 without mx"),
    (fp.FMT_INT8, "negative zero result"),
}


def mx_cell_bins(fields):
    fmt, in_flush, out_flush, _, _, sr, seed, row, stage, lane, mx, xa, xb, a_dword, b_dword, c_bits, r_bits, r_flags = fields
    hits = set()
    nan_scale = fp.SCALE_NAN in (xa, xb)
    if mx and nan_scale:
        hits.add("NaN scale")
        if r_flags & fp.FLAG_NV:
            hits.add("NaN scale beside invalid")
    if not mx and nan_scale:
        hits.add("scale 255 without mx")
    if fmt in (fp.FMT_E2M3, fp.FMT_E3M2) and (a_dword | b_dword) & 0xC0C0C0C0:
        hits.add("ignored bits 7:6")
    if r_bits == 0x80000000:
        hits.add("negative zero result")
    if r_bits & 0x7F800000 == 0 and r_bits & 0x7FFFFF:
        hits.add("denormal result")
    if nan_scale and mx:
        return hits
    shift = xa + xb - 2 * fp.SCALE_BIAS if mx else 0
    if r_flags & fp.FLAG_OF and shift > 0:
        hits.add("overflow from the scales")
    if r_flags & fp.FLAG_UF and shift < -100:
        hits.add("underflow from the scales")
    trace = fp.StageTrace()
    result = fp.lp_stage_fp(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, trace, scale=shift)
    live = [t for t in trace.addends if t[1]]
    if not trace.special and live:
        if trace.sum == 0:
            hits.add("exact cancellation")
        if any(t[2] <= trace.top - fp.LP_WIN for t in live):
            hits.add("sticky-only addend")
    if not trace.special and c_bits == 0x80000000 and not any(t[1] for t in trace.addends[:-1]):
        hits.add("zero products beside -0")
    if not trace.special and live:
        if sr and (r_bits, r_flags) != result:
            hits.add("stochastic result off nearest")
    return hits


def mx_coverage_failures(fmt_name, seed, count):
    counts = {}
    formats = set()
    for line in gen.cell_vectors(fmt_name, seed, count):
        fields = [int(x, 16) for x in line.split()]
        formats.add(fields[0])
        for name in mx_cell_bins(fields):
            counts[(fields[0], name)] = counts.get((fields[0], name), 0) + 1
    failures = []
    checks = 0
    for fmt in sorted(formats & set(fp.MX_FORMATS)):
        for name in MX_BINS:
            if (fmt, name) in MX_UNREACHABLE or (name == "ignored bits 7:6" and fmt not in (fp.FMT_E2M3, fp.FMT_E3M2)):
                continue
            checks += 1
            if counts.get((fmt, name), 0) < 5:
                failures.append(f"{fp.FMT_NAMES[fmt]}: {name} hit {counts.get((fmt, name), 0)} times")
    return checks, failures


# Random value of stochastic rounding, restated with NumPy
def defs_constants():
    """Localparams of the shared definitions file, by name."""
    path = os.path.join(gen.repo_root(), "rtl", "erm_dpas_defs.vh")
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+(?:integer|\[\d+:0\])\s+(\w+)\s*=\s*([^;]+);", line)
            if not match:
                continue
            text = match.group(2).strip().replace("_", "")
            sized = re.fullmatch(r"\d+'([hd])([0-9a-fA-F]+)", text)
            if sized:
                values[match.group(1)] = int(sized.group(2), 16 if sized.group(1) == "h" else 10)
            elif re.fullmatch(r"-?\d+", text):
                values[match.group(1)] = int(text)
    return values


def position_of(row, stage, lane):
    return (lane << 6) | (stage << 3) | row


def h_reference(seeds, position):
    x = (np.asarray(seeds, dtype=np.uint32) ^ position) & 0xFFFF
    for constant in (0x9E37, 0x79B9, 0x7F4A, 0x7C15):
        y = (x + constant) & 0xFFFF
        x = y ^ (((y << 3) | (y >> 13)) & 0xFFFF) ^ (((y << 10) | (y >> 6)) & 0xFFFF)
    return x


def sr_hash_failures(seed):
    failures = []
    checks = 0
    rng = random.Random(seed)
    all_seeds = np.arange(1 << 16, dtype=np.uint32)

    # Constants against the shared definitions
    defs = defs_constants()
    expect = {
        "ERM_SR_W": fp.SR_W,
        "ERM_SR_ROT_A": fp.SR_ROT_A,
        "ERM_SR_ROT_B": fp.SR_ROT_B,
        "ERM_SR_K0": fp.SR_K[0],
        "ERM_SR_K1": fp.SR_K[1],
        "ERM_SR_K2": fp.SR_K[2],
        "ERM_SR_K3": fp.SR_K[3],
        "ERM_CMD_SR_BIT": model.CMD_SR_BIT,
        "ERM_CMD_SEED_LSB": model.CMD_SEED_LSB,
        "ERM_CMD_SEED_W": model.CMD_SEED_W,
        "ERM_CMD_RSVD_MASK_LP": model.CMD_RSVD_MASK_LP,
        "ERM_CMD_RSVD_MASK_DP": model.CMD_RSVD_MASK_DP,
        "ERM_FMT_INT4": fp.FMT_INT4,
        "ERM_INT4_ELEMS": fp.DOT_TERMS[fp.FMT_INT4],
        "ERM_CONFIG_SR_BIT": model.CONFIG_SR_BIT,
        "ERM_CONFIG_INT4_BIT": model.CONFIG_INT4_BIT,
    }
    for name, value in expect.items():
        checks += 1
        if defs.get(name) != value:
            failures.append(f"{name} is {defs.get(name)} in the definitions, {value} in the model")

    # Bijection over the seeds, and the model against the NumPy form
    positions = [0, 1, 7, 8, 63, 64, 511, 512, 1023] + [rng.randrange(1024) for _ in range(3)]
    for position in positions:
        values = h_reference(all_seeds, position)
        checks += 1
        if len(np.unique(values)) != 1 << 16:
            failures.append(f"position {position}: H is not a bijection of the seeds")
        row, stage, lane = position % 8, (position // 8) % 8, position // 64
        if fp.sr_position(row, stage, lane) != position or position_of(row, stage, lane) != position:
            failures.append(f"position of row {row} stage {stage} lane {lane}")
        # Every seed at the first positions, a sample at the others
        seeds = range(1 << 16) if position < 8 else rng.sample(range(1 << 16), 4096)
        for value in seeds:
            checks += 1
            if fp.sr_random(value, row, stage, lane) != values[value]:
                failures.append(f"position {position} seed {value:04x}: model {fp.sr_random(value, row, stage, lane):04x}, reference {values[value]:04x}")
                break

    # Every position of one instruction gets its own value
    for value in [0, 0xFFFF] + [rng.getrandbits(16) for _ in range(62)]:
        table = np.array([h_reference([value], p)[0] for p in range(1024)])
        checks += 1
        if len(np.unique(table)) != 1024:
            failures.append(f"seed {value:04x}: two positions share a random value")

    # Inverse
    for _ in range(4000):
        r = rng.getrandbits(16)
        row, stage, lane = rng.randrange(8), rng.randrange(8), rng.randrange(16)
        found = fp.seed_for(r, row, stage, lane)
        checks += 1
        if not 0 <= found <= 0xFFFF or int(h_reference([found], position_of(row, stage, lane))[0]) != r:
            failures.append(f"seed_for({r:04x}, {row}, {stage}, {lane}) gave {found:04x}")
    for r in (0, 0xFFFF):
        for row, stage, lane in ((0, 0, 0), (7, 7, 15)):
            checks += 1
            if fp.sr_random(fp.seed_for(r, row, stage, lane), row, stage, lane) != r:
                failures.append(f"seed_for({r:04x}) at row {row} stage {stage} lane {lane}")
    return checks, failures[:MAX_REPORTED]


# Stochastic stages worked by hand:
# (label, fmt, in_flush, out_flush, a, b, c, D, [(r, bits, flags)])
SR_DIRECTED = (
    ("exact sum never rounds up", fp.FMT_BF16, 0, 0, 0x00003F80, 0x00003F80, 0x3F800000, 0x0000,
     [(0, 0x40000000, 0), (0x8000, 0x40000000, 0), (0xFFFF, 0x40000000, 0)]),
    ("2^-7 ulp above the kept value", fp.FMT_BF16, 0, 0, 0x00003080, 0x00003F80, 0x3F800001, 0x0200,
     [(0, 0x3F800001, 8), (0xFDFF, 0x3F800001, 8), (0xFE00, 0x3F800002, 8), (0xFFFF, 0x3F800002, 8)]),
    ("D all ones", fp.FMT_BF16, 0, 0, 0x2FFF33FF, 0x3F803F80, 0x3F800000, 0xFFFF,
     [(0, 0x3F800000, 8), (1, 0x3F800001, 8), (0xFFFF, 0x3F800001, 8)]),
    ("sticky carry into D", fp.FMT_BF16, 0, 0, 0x21802BFF, 0x2B803F80, 0x3F800000, 0x0001,
     [(0, 0x3F800000, 8), (0xFFFE, 0x3F800000, 8), (0xFFFF, 0x3F800001, 8)]),
    ("same without the sticky addend", fp.FMT_BF16, 0, 0, 0x00002BFF, 0x2B803F80, 0x3F800000, 0x0000,
     [(0, 0x3F800000, 8), (0xFFFF, 0x3F800000, 8)]),
    ("sticky-only addend below D", fp.FMT_BF16, 0, 0, 0x00000D80, 0x3F803F80, 0x3F800000, 0x0000,
     [(0xFFFF, 0x3F800000, 8)]),
    ("window LSB inside D after cancellation", fp.FMT_BF16, 0, 0, 0x0D80BF80, 0x3F803F80, 0x3F800008, 0x2000,
     [(0xDFFF, 0x35800000, 8), (0xE000, 0x35800001, 8)]),
    ("round up into the exponent", fp.FMT_BF16, 0, 0, 0x00003080, 0x00003F80, 0x3FFFFFFF, 0x0200,
     [(0xFDFF, 0x3FFFFFFF, 8), (0xFE00, 0x40000000, 8)]),
    ("round up to infinity", fp.FMT_BF16, 0, 0, 0x00007180, 0x00003F80, 0x7F7FFFFF, 0x1000,
     [(0xEFFF, 0x7F7FFFFF, 8), (0xF000, 0x7F800000, 10)]),
    ("round up to negative infinity", fp.FMT_BF16, 0, 0, 0x00007180, 0x0000BF80, 0xFF7FFFFF, 0x1000,
     [(0, 0xFF7FFFFF, 8), (0xFFFF, 0xFF800000, 10)]),
    ("2^128 before rounding", fp.FMT_BF16, 0, 0, 0x00007F00, 0x00003F80, 0x7F7FFFFF, 0x8000,
     [(0, 0x7F800000, 10), (0xFFFF, 0x7F800000, 10)]),
    ("denormal grid", fp.FMT_BF16, 0, 0, 0x00001A00, 0x00001980, 0x00000001, 0x4000,
     [(0xBFFF, 0x00000001, 12), (0xC000, 0x00000002, 12)]),
    ("denormal up to the smallest normal", fp.FMT_BF16, 0, 0, 0x00001A00, 0x00001980, 0x007FFFFF, 0x4000,
     [(0, 0x007FFFFF, 12), (0xC000, 0x00800000, 12)]),
    ("tiny under output flush", fp.FMT_BF16, 0, 1, 0x00001A00, 0x00001980, 0x00000001, 0x4000,
     [(0, 0x00000000, 12), (0xFFFF, 0x00000000, 12)]),
    ("negative tiny under output flush", fp.FMT_BF16, 0, 1, 0x00001A00, 0x00009980, 0x80000001, 0x4000,
     [(0xFFFF, 0x80000000, 12)]),
    ("output flush kept after rounding up", fp.FMT_BF16, 0, 1, 0x00001A00, 0x00001980, 0x007FFFFF, 0x4000,
     [(0xBFFF, 0x00000000, 12), (0xC000, 0x00800000, 12)]),
    ("exact cancellation", fp.FMT_BF16, 0, 0, 0x00003F80, 0x00003F80, 0xBF800000, 0x0000,
     [(0, 0x00000000, 0), (0xFFFF, 0x00000000, 0)]),
    ("negative zeros", fp.FMT_BF16, 0, 0, 0x80008000, 0x3F803F80, 0x80000000, 0x0000,
     [(0xFFFF, 0x80000000, 0)]),
    ("infinity", fp.FMT_BF16, 0, 0, 0x00003F80, 0x00003F80, 0x7F800000, 0x0000,
     [(0xFFFF, 0x7F800000, 0)]),
    ("signaling NaN", fp.FMT_BF16, 0, 0, 0x00007F81, 0x00003F80, 0x3F800000, 0x0000,
     [(0xFFFF, 0x7FC00000, 1)]),
    ("e5m2 half way", fp.FMT_E5M2, 0, 0, 0x0000000C, 0x0000000C, 0x3F800000, 0x8000,
     [(0x7FFF, 0x3F800000, 8), (0x8000, 0x3F800001, 8)]),
)


def sr_directed_failures():
    failures = []
    checks = 0
    for label, fmt, in_flush, out_flush, a_dword, b_dword, c_bits, d, cases in SR_DIRECTED:
        split = fp.sr_candidates(fmt, in_flush, out_flush, a_dword, b_dword, c_bits)
        checks += 1
        if split.d != d:
            failures.append(f"{label}: D {split.d:04x}, expected {d:04x}")
        for r, bits, flags in cases:
            checks += 1
            got = fp.lp_stage(fmt, in_flush, out_flush, 0, 0, a_dword, b_dword, c_bits, sr=1, r=r)
            if got != (bits, flags):
                failures.append(f"{label} r={r:04x}: {got[0]:08x} {got[1]:x}, expected {bits:08x} {flags:x}")
            checks += 1
            if split.result(r) != got:
                failures.append(f"{label} r={r:04x}: candidates disagree with the stage")
        if d and split.threshold() != (1 << 16) - d:
            failures.append(f"{label}: threshold {split.threshold()}")

    # Rows through the instruction model, with the seed chosen for one position.
    # The stage of the row holds the 2^-7 ulp case in every lane, and every
    # other stage passes the partial through exactly.
    geometry = model.Geometry()
    for row, stage, lane in ((0, 0, 0), (7, 7, 15), (3, 5, 9), (1, 6, 2), (6, 0, 11), (2, 7, 0)):
        for target, up in ((0xFE00, True), (0xFDFF, False), (0xFFFF, True), (0, False)):
            seed = fp.seed_for(target, row, stage, lane)
            rows = row + 1
            word = model.encode_command(fp.FMT_BF16, rows, 0, sr=1, seed=seed)
            a_rows = [0] * rows
            a_rows[row] = 0x00003080 << (32 * stage)
            b_beats = [0] * 8
            b_beats[stage] = gen.pack_words([0x00003F80] * 16, 32)
            c_row = gen.pack_words([0x3F800001] * 16, 32)
            a = [model.Beat(int(i == rows - 1), 0, data) for i, data in enumerate(a_rows)]
            b = [model.Beat(int(i == 7), 0, data) for i, data in enumerate(b_beats)]
            c = [model.Beat(int(i == rows - 1), 0, c_row) for i in range(rows)]
            outcomes, _, _ = model.run([word], a, b, c, geometry)
            beat = outcomes[0].beats[row]
            checks += 1
            got = (beat.data >> (32 * lane)) & fp.MASK32
            if got != (0x3F800002 if up else 0x3F800001):
                failures.append(f"row {row} stage {stage} lane {lane} r={target:04x}: {got:08x}")
            position_r = [int(h_reference([seed], position_of(row, stage, other))[0]) for other in range(16)]
            expect = gen.pack_words([0x3F800002 if x >= 0xFE00 else 0x3F800001 for x in position_r], 32)
            checks += 1
            if beat.data != expect or (beat.tuser >> 1) & 0xF != fp.FLAG_NX:
                failures.append(f"row {row} stage {stage} r={target:04x}: other lanes or flags")
            for other in range(rows - 1):
                checks += 1
                if outcomes[0].beats[other].data != c_row:
                    failures.append(f"row {other} of the row {row} case changed")
    return checks, failures[:MAX_REPORTED]


# Round-up rate over consecutive seeds against D / 2^16
def bf16_bits(value):
    return int(np.array(value, dtype=ml_dtypes.bfloat16).view(np.uint16))


def rate_case(d):
    """Stage operands with c = 1.0 that give a chosen D, and the two results."""
    high, low = d >> 8, d & 0xFF
    a_dword = bf16_bits(math.ldexp(high, -31)) | (bf16_bits(math.ldexp(low, -39)) << 16)
    return a_dword, 0x3F803F80, 0x3F800000


def sr_rate_failures(d, start, count, row, stage, lane):
    failures = []
    a_dword, b_dword, c_bits = rate_case(d)
    ups = 0
    for seed in range(start, start + count):
        r = fp.sr_random(seed & 0xFFFF, row, stage, lane)
        bits, _ = fp.lp_stage_fp(fp.FMT_BF16, 0, 0, a_dword, b_dword, c_bits, r=r)
        if bits == 0x3F800001:
            ups += 1
        elif bits != 0x3F800000:
            failures.append(f"D={d:04x} seed {seed:04x}: {bits:08x} is neither neighbour")
            break
    p = d / (1 << 16)
    mean = count * p
    bound = 5 * math.sqrt(count * p * (1 - p))
    if abs(ups - mean) > bound:
        failures.append(f"D={d:04x}: {ups} round-ups in {count} seeds, expected {mean:.1f} within {bound:.1f}")

    # A bijection over all seeds rounds up for exactly D of them
    if count == 1 << 16 and ups != d:
        failures.append(f"D={d:04x}: {ups} round-ups over every seed")
    return count, failures


# Random stochastic stages, every floating format
SR_BINS = ("round up", "round down with D > 0", "exact", "carry into the exponent", "overflow",
           "denormal result", "flushed result", "sticky addend", "D = 0 inexact")


# Products of these formats are below 2^88, which a partial next to 2^128
# needs for a D above zero.
SR_UNREACHABLE = {(fp.FMT_FP16, "overflow"), (fp.FMT_E4M3, "overflow"), (fp.FMT_E5M2, "overflow")}


def sr_random_failures(fmt, seed, count):
    rng = random.Random(seed)
    bins = dict.fromkeys(SR_BINS, 0)
    failures = []
    for _ in range(count):
        in_flush, out_flush, _, _, a_dword, b_dword, c_bits = gen.cell_operands(fmt, rng)
        # Partials at the top of their binade, so that rounding up carries into the exponent
        pick = rng.random()
        if pick < 0.05:
            form = fp.ELEM_FORMATS[fmt]
            a_elems = [0] * fp.DOT_TERMS[fmt]
            b_elems = [0] * fp.DOT_TERMS[fmt]
            a_elems[0] = gen.pack(form, 0, form.bias - rng.randint(4, 6), rng.getrandbits(form.frac_bits))
            b_elems[0] = gen.pack(form, 0, form.bias, 0)
            a_dword = fp.join_dword(fmt, a_elems)
            b_dword = fp.join_dword(fmt, b_elems)
            c_bits = (rng.getrandbits(1) << 31) | (147 << 23) | 0x7FFFFF
        elif pick < 0.15 and c_bits & fp.FP32_INF != fp.FP32_INF:
            c_bits |= 0x7FFFFF
        split = fp.sr_candidates(fmt, in_flush, out_flush, a_dword, b_dword, c_bits)
        pick = rng.random()
        if split.d and pick < 0.4:
            r = split.threshold() - rng.getrandbits(1)
        elif pick < 0.5:
            r = rng.choice((0, 0xFFFF))
        else:
            r = rng.getrandbits(16)
        result = fp.lp_stage(fmt, in_flush, out_flush, 0, 0, a_dword, b_dword, c_bits, sr=1, r=r)
        if split.result(r) != result and len(failures) < MAX_REPORTED:
            failures.append(f"fmt={fmt} a={a_dword:08x} b={b_dword:08x} c={c_bits:08x} r={r:04x}: candidates disagree")

        # Corners reached
        if split.fixed:
            continue
        went_up = split.d + r >= 1 << 16
        bins["round up"] += went_up
        bins["round down with D > 0"] += bool(split.d) and not went_up
        bins["exact"] += not split.down[1] & fp.FLAG_NX
        bins["carry into the exponent"] += went_up and (split.up[0] >> 23) != (split.down[0] >> 23)
        bins["overflow"] += bool(result[1] & fp.FLAG_OF)
        bins["denormal result"] += result[0] & 0x7F800000 == 0 and result[0] & 0x7FFFFF != 0
        bins["flushed result"] += bool(out_flush and result[0] & 0x7FFFFFFF == 0 and result[1] & fp.FLAG_UF)
        bins["sticky addend"] += split.sticky
        bins["D = 0 inexact"] += split.d == 0 and bool(split.down[1] & fp.FLAG_NX)
    for name, hits in bins.items():
        if hits < 5 and (fmt, name) not in SR_UNREACHABLE:
            failures.append(f"{fp.FMT_NAMES[fmt]}: {name} hit {hits} times")
    return count, failures


# Stochastic and INT4 instruction streams, every stage checked by the observer
SR_STREAM_FORMATS = fp.FLOAT_FORMATS + fp.INT_FORMATS

def sr_stream_items(seed, count):
    rng = random.Random(seed)
    tags = gen.TagCounter(rng.randrange(256))
    items = []
    for _ in range(count):
        fmt = rng.choice(SR_STREAM_FORMATS)
        rows = rng.randint(1, 8)
        c_zero = int(rng.random() < 0.2)
        tag = tags.next()
        if fmt == fp.FMT_INT4:
            item = gen.Item(model.encode_command(fmt, rows, tag, a_signed=rng.getrandbits(1), b_signed=rng.getrandbits(1), c_zero=c_zero))
            a_rows = [rng.getrandbits(256) for _ in range(rows)]
            b_beats = [rng.getrandbits(512) for _ in range(8)]
            c_rows = [rng.getrandbits(512) for _ in range(rows)]
            item.add_packet("a", tag, a_rows)
            item.add_packet("b", tag, b_beats)
            if not c_zero:
                item.add_packet("c", tag, c_rows)
        else:
            item = gen.good_item(rng, fmt, rows, tag, c_zero)
        item.word = model.encode_command(0, 1, 0, sr=1, seed=rng.getrandbits(16)) | item.word
        items.append(item)
    return items


def sr_stream_failures(seed, count):
    checker, _ = with_checker(run_items, sr_stream_items(seed, count))
    return checker.count, checker.failures


# INT4 against NumPy
def int4_numpy(nibbles, signed):
    values = nibbles.astype(np.int32)
    return np.where(values >= 8, values - 16, values) if signed else values


def int4_pack(nibbles):
    """Dwords of nibble arrays whose last axis is the eight elements."""
    shifts = np.arange(8, dtype=np.uint64) * 4
    return (nibbles.astype(np.uint64) << shifts).sum(axis=-1).astype(np.uint64)


def int4_chain_failures(seed, rows):
    rng = np.random.default_rng(seed)
    failures = []
    count = 0
    geometry = model.Geometry()
    for a_signed in (0, 1):
        for b_signed in (0, 1):
            a_nib = rng.integers(0, 16, size=(rows, 8, 8), dtype=np.uint8)
            b_nib = rng.integers(0, 16, size=(8, 16, 8), dtype=np.uint8)
            extremes = np.array([0x0, 0x7, 0x8, 0xF], dtype=np.uint8)
            a_nib[: rows // 8] = rng.choice(extremes, size=(rows // 8, 8, 8))
            b_nib[:2] = rng.choice(extremes, size=(2, 16, 8))
            c_words = rng.integers(0, 1 << 32, size=(rows, 16), dtype=np.uint32)
            c_words[0, :4] = np.array([0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0], dtype=np.uint32)

            a_int = int4_numpy(a_nib, a_signed)
            b_int = int4_numpy(b_nib, b_signed)
            expect = c_words.view(np.int32).copy()
            with np.errstate(over="ignore"):
                for stage in range(8):
                    expect = expect + np.einsum("re,le->rl", a_int[:, stage, :], b_int[stage, :, :]).astype(np.int32)
            expect = expect.view(np.uint32)

            # The modes that INT4 ignores are set to show that they are ignored
            word = model.encode_command(fp.FMT_INT4, 1, 0, a_signed=a_signed, b_signed=b_signed, in_flush=1, out_flush=1, sr=1, seed=0x5A5A)
            cmd = model.Command(word, geometry)
            a_words = int4_pack(a_nib)
            b_words = int4_pack(b_nib)
            b_beats = [gen.pack_words([int(x) for x in b_words[s]], 32) for s in range(8)]
            for row in range(rows):
                a_row = gen.pack_words([int(x) for x in a_words[row]], 32)
                c_row = gen.pack_words([int(x) for x in c_words[row]], 32)
                lanes, flags = model.lp_row(cmd, geometry, a_row, b_beats, c_row, row % 8)
                count += 1
                if lanes != [int(x) for x in expect[row]] or flags:
                    failures.append(f"int4 signed={a_signed}{b_signed} row {row}")
    return count, failures[:MAX_REPORTED]


def int4_product_failures(seed):
    """Every pair of one element position, with random other elements and c."""
    rng = np.random.default_rng(seed)
    failures = []
    count = 0
    pairs = np.array([(x, y) for x in range(16) for y in range(16)], dtype=np.uint8)
    for a_signed in (0, 1):
        for b_signed in (0, 1):
            for position in range(8):
                a_nib = rng.integers(0, 16, size=(256, 8), dtype=np.uint8)
                b_nib = rng.integers(0, 16, size=(256, 8), dtype=np.uint8)
                a_nib[:, position] = pairs[:, 0]
                b_nib[:, position] = pairs[:, 1]
                c_words = rng.integers(0, 1 << 32, size=256, dtype=np.uint32)
                with np.errstate(over="ignore"):
                    dots = (int4_numpy(a_nib, a_signed) * int4_numpy(b_nib, b_signed)).sum(axis=1).astype(np.int32)
                    expect = (c_words.view(np.int32) + dots).view(np.uint32)
                a_words = int4_pack(a_nib)
                b_words = int4_pack(b_nib)
                for i in range(256):
                    count += 1
                    got = fp.lp_stage(fp.FMT_INT4, 0, 0, a_signed, b_signed, int(a_words[i]), int(b_words[i]), int(c_words[i]))
                    if got != (int(expect[i]), 0):
                        failures.append(
                            f"signed={a_signed}{b_signed} a={int(a_words[i]):08x} b={int(b_words[i]):08x} c={int(c_words[i]):08x}: {got[0]:08x}"
                        )
    return count, failures[:MAX_REPORTED]


# Command legality and decoding per build
def command_failures():
    failures = []
    checks = 0
    reserved = {
        model.VARIANT_LP: {7} | set(range(40, 64)),
        model.VARIANT_DP: {7, 13, 15} | set(range(24, 64)),
    }
    formats = {model.VARIANT_LP: {0, 1, 2, 3, 4, 5, 6, 7, 10}, model.VARIANT_DP: {8, 9}}
    mx_formats = {model.VARIANT_LP: {2, 3, 4, 6, 7, 10}, model.VARIANT_DP: set()}
    for variant in (model.VARIANT_LP, model.VARIANT_DP):
        geometry = model.Geometry(variant)
        base_fmt = min(formats[variant])
        for fmt in range(16):
            checks += 1
            if model.Command(model.encode_command(fmt, 1, 0), geometry).illegal != (fmt not in formats[variant]):
                failures.append(f"variant {variant} format {fmt}")
        for bit in range(4, 64):
            fmt = 2 if variant == model.VARIANT_LP and bit == 15 else base_fmt
            word = model.encode_command(fmt, 1, 0) | (1 << bit)
            checks += 1
            if model.Command(word, geometry).illegal != (bit in reserved[variant]):
                failures.append(f"variant {variant} bit {bit}")

        # mx is legal only with the formats that take block scales, and bt with every format
        for fmt in formats[variant]:
            checks += 2
            if model.Command(model.encode_command(fmt, 1, 0, mx=1), geometry).illegal != (fmt not in mx_formats[variant]):
                failures.append(f"variant {variant} mx with format {fmt}")
            cmd = model.Command(model.encode_command(fmt, 1, 0, bt=1), geometry)
            if cmd.illegal or cmd.bt != 1:
                failures.append(f"variant {variant} bt with format {fmt}")
    geometry = model.Geometry()
    cmd = model.Command(model.encode_command(fp.FMT_E5M2, 3, 0xA5, sr=1, seed=0xBEEF), geometry)
    checks += 1
    if (cmd.sr, cmd.seed, cmd.tag, cmd.rows, cmd.illegal) != (1, 0xBEEF, 0xA5, 3, False):
        failures.append("sr and seed fields")
    checks += 1
    if model.encode_command(fp.FMT_BF16, 1, 0, sr=1, seed=0xFFFF) != 0xFFFF002000:
        failures.append("encoded sr and seed")
    checks += 1
    if model.encode_command(fp.FMT_E2M1, 1, 0, bt=1, mx=1) != 0xC006:
        failures.append("encoded bt and mx")
    expect_config = {model.VARIANT_LP: 0xFA081000, model.VARIANT_DP: 0x4A080401}
    for variant, value in expect_config.items():
        checks += 1
        if model.Geometry(variant).config() != value:
            failures.append(f"CONFIG of variant {variant}: {model.Geometry(variant).config():08x}")
    return checks, failures


# Block-scaled stages in exact rational arithmetic
MX_FIELD = {fp.FMT_BF16: 16, fp.FMT_FP16: 16, fp.FMT_E4M3: 8, fp.FMT_E5M2: 8, fp.FMT_E2M1: 4,
            fp.FMT_E2M3: 8, fp.FMT_E3M2: 8, fp.FMT_INT8: 8}
SCALE_VALUES = [float(x) for x in np.arange(256, dtype=np.uint8).view(E8M0).astype(np.float64)]


@functools.lru_cache(maxsize=None)
def mx_tops():
    """Field tops of the E2M1 and MXINT8 product sums, from the shared definitions."""
    defs = defs_constants()
    return {fp.FMT_E2M1: defs["ERM_MX_TOP_E2M1"], fp.FMT_INT8: defs["ERM_MX_TOP_INT8"]}


def power_of_two(value):
    """k for a Fraction equal to 2^k."""
    if value.numerator == 1:
        return 1 - value.denominator.bit_length()
    return value.numerator.bit_length() - 1


def negative(x):
    return math.copysign(1.0, x) < 0


class MxExpect:
    def __init__(self, bits, flags, exact=None, slack=None, sr=False):
        self.bits = bits
        self.flags = flags
        self.exact = exact
        self.slack = slack
        self.sr = sr


def mx_stage_expect(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, sr=0, r=0, mx=0, xa=127, xb=127):
    """Expected bits and flags of a floating or block-scaled LP stage, from
    ml_dtypes values, the E8M0 scales and the window rule over Fractions."""
    mxint8 = fmt == fp.FMT_INT8
    width = MX_FIELD[fmt]
    count = 32 // width
    a_fields = [(a_dword >> (width * i)) & ((1 << width) - 1) for i in range(count)]
    b_fields = [(b_dword >> (width * i)) & ((1 << width) - 1) for i in range(count)]
    if mxint8:
        a_codes, b_codes = a_fields, b_fields
        a_vals = [float(x) / 64 for x in np.array(a_fields, dtype=np.uint8).view(np.int8)]
        b_vals = [float(x) / 64 for x in np.array(b_fields, dtype=np.uint8).view(np.int8)]
        signaling = []
    else:
        oracle = ORACLES[fmt]
        table = oracle.flushed if in_flush else oracle.values
        a_codes = [x & oracle.mask for x in a_fields]
        b_codes = [x & oracle.mask for x in b_fields]
        a_vals = [table[x] for x in a_codes]
        b_vals = [table[x] for x in b_codes]
        signaling = [oracle.signaling[x] for x in a_codes + b_codes]
    c_val = f32_value(c_bits)
    if in_flush and 0 < abs(c_val) < FP32_MIN_NORMAL:
        c_val = math.copysign(0.0, c_val)
    scale_a = SCALE_VALUES[xa] if mx else 1.0
    scale_b = SCALE_VALUES[xb] if mx else 1.0
    nan_scale = math.isnan(scale_a) or math.isnan(scale_b)

    # Specials, the NaN scale as a quiet NaN operand of every product
    pairs = list(zip(a_vals, b_vals))
    if nan_scale or any(math.isnan(x) or math.isinf(x) for x in a_vals + b_vals + [c_val]):
        nan = nan_scale or any(math.isnan(x) for x in a_vals + b_vals + [c_val])
        invalid = any(signaling) or f32_signaling(c_bits)
        signs = set()
        for x, y in pairs:
            if math.isnan(x) or math.isnan(y):
                continue
            if math.isinf(x) or math.isinf(y):
                if x == 0 or y == 0:
                    nan = invalid = True
                else:
                    signs.add(negative(x) != negative(y))
        if math.isinf(c_val):
            signs.add(negative(c_val))
        if not nan and len(signs) == 2:
            nan = invalid = True
        if nan:
            return MxExpect(fp.FP32_QNAN, fp.FLAG_NV if invalid else 0)
        return MxExpect((int(signs.pop()) << 31) | fp.FP32_INF, 0)

    # Addends as (value, field top, negative zero)
    factor = Fraction(scale_a) * Fraction(scale_b)
    shift = power_of_two(factor)
    products = [Fraction(x) * Fraction(y) * factor for x, y in pairs]
    if fmt == fp.FMT_E2M1 or mxint8:
        total = sum(products)
        neg_zero = not mxint8 and all(negative(x) != negative(y) for x, y in pairs)
        addends = [(total, mx_tops()[fmt] + shift, neg_zero)]
        terms = 1
    else:
        addends = [(p, oracle.tops[i] + oracle.tops[j] + shift if p else None, negative(x) != negative(y))
                   for p, i, j, (x, y) in zip(products, a_codes, b_codes, pairs)]
        terms = count
    addends.append((Fraction(c_val), f32_top(c_val) if c_val else None, negative(c_val)))
    live = [(value, top) for value, top, _ in addends if value]
    if not live:
        sign = all(neg for _, _, neg in addends)
        return MxExpect(0x80000000 if sign else 0, 0)

    # Window sum, each addend truncated with its sticky bit in bit 0
    unit = Fraction(2) ** (max(top for _, top in live) - fp.LP_WIN)
    window_sum = 0
    sticky = False
    for value, _ in live:
        scaled = abs(value) / unit
        truncated = math.floor(scaled)
        if scaled.denominator != 1:
            truncated |= 1
            sticky = True
        window_sum += -truncated if value < 0 else truncated
    exact = sum(value for value, _ in live)
    slack = (terms + 1) * unit
    if window_sum == 0:
        return MxExpect(0, fp.FLAG_NX if sticky else 0, exact, slack, sr)
    if sr:
        bits, flags, _ = sr_round(window_sum, unit, sticky, r, out_flush)
        return MxExpect(bits, flags, exact, slack, True)
    windowed = float(window_sum * unit)
    bits, flags = round_to_f32(windowed, out_flush)
    if sticky:
        flags |= fp.FLAG_NX
        if abs(windowed) < FP32_MIN_NORMAL:
            flags |= fp.FLAG_UF
    return MxExpect(bits, flags, exact, slack)


def check_mx_stage(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, result, sr=0, r=0, mx=0, xa=127, xb=127):
    """None when a stage of a new format or with mx obeys the specification."""
    expect = mx_stage_expect(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, sr, r, mx, xa, xb)
    if result != (expect.bits, expect.flags):
        return f"mx rule expected {expect.bits:08x} {expect.flags:x}"
    if expect.exact is None:
        return None

    # Error bound against the exact sum
    r_bits = result[0]
    if (r_bits & 0x7F800000) == 0x7F800000:
        if abs(expect.exact) < FP32_OVERFLOW - expect.slack:
            return "overflow below the threshold"
        return None
    r_val = Fraction(f32_value(r_bits))
    if out_flush and r_val == 0 and abs(expect.exact) < Fraction(FP32_MIN_NORMAL) + expect.slack:
        return None
    error = abs(r_val - expect.exact)
    bound = f32_ulp(r_bits) if expect.sr else f32_ulp(r_bits) / 2
    if error > bound + expect.slack or (expect.sr and error == bound + expect.slack):
        return f"mx error bound exceeded by {float(error):g}"
    return None


def mx_code_failures():
    """Every code of the new element formats and of E8M0 against ml_dtypes."""
    failures = []
    checks = 0
    for fmt in fp.MXFP_FORMATS:
        oracle = ORACLES[fmt]
        form = fp.ELEM_FORMATS[fmt]
        for in_flush in (0, 1):
            table = oracle.flushed if in_flush else oracle.values
            for code in range(1 << oracle.width):
                checks += 1
                kind, sign, sig, exp = fp.decode_elem(fmt, code, in_flush)
                value = math.ldexp(sig, exp - form.bias - form.frac_bits) if kind == fp.FINITE else 0.0
                value = -value if sign else value
                expect = table[code]
                if kind not in (fp.ZERO, fp.FINITE) or value != expect or negative(value) != negative(expect):
                    failures.append(f"{fp.FMT_NAMES[fmt]} code {code:02x} flush={in_flush}: {value!r}, ml_dtypes {expect!r}")
                if fmt == fp.FMT_E2M1:
                    checks += 1
                    if fp.e2m1_double(code, in_flush) != 2 * expect:
                        failures.append(f"e2m1 code {code:x} flush={in_flush}: 2v is {fp.e2m1_double(code, in_flush)}")
    for code in range(256):
        checks += 1
        shift, nan = fp.mx_scale(1, code, fp.SCALE_BIAS)
        expect = SCALE_VALUES[code]
        if nan != math.isnan(expect) or (not nan and math.ldexp(1.0, shift) != expect):
            failures.append(f"e8m0 code {code:02x}: 2^{shift} nan={nan}, ml_dtypes {expect!r}")
    checks += 1
    if fp.mx_scale(0, fp.SCALE_NAN, fp.SCALE_NAN) != (0, False):
        failures.append("scales applied without mx")

    # Constants against the shared definitions
    defs = defs_constants()
    expect = {
        "ERM_CMD_BT_BIT": model.CMD_BT_BIT,
        "ERM_CMD_MX_BIT": model.CMD_MX_BIT,
        "ERM_FMT_E2M1": fp.FMT_E2M1,
        "ERM_FMT_E2M3": fp.FMT_E2M3,
        "ERM_FMT_E3M2": fp.FMT_E3M2,
        "ERM_A_USER_W": model.A_USER_W,
        "ERM_B_USER_W": model.B_USER_W,
        "ERM_CONFIG_BT_BIT": model.CONFIG_BT_BIT,
        "ERM_CONFIG_MX_BIT": model.CONFIG_MX_BIT,
        "ERM_SCALE_W": model.SCALE_W,
        "ERM_SCALE_GROUP_STAGES": model.SCALE_GROUP_STAGES,
        "ERM_SCALE_BIAS": fp.SCALE_BIAS,
        "ERM_SCALE_NAN": fp.SCALE_NAN,
        "ERM_MX_TOP_E2M1": fp.MX_TOP_E2M1,
        "ERM_MX_TOP_INT8": fp.MX_TOP_INT8,
    }
    for name, value in expect.items():
        checks += 1
        if defs.get(name) != value:
            failures.append(f"{name} is {defs.get(name)} in the definitions, {value} in the model")
    return checks, failures


def e2m1_pair_failures():
    """Every E2M1 pair through the integer product of the dot unit."""
    failures = []
    checks = 0
    oracle = ORACLES[fp.FMT_E2M1]
    for in_flush in (0, 1):
        table = oracle.flushed if in_flush else oracle.values
        for x in range(16):
            for y in range(16):
                checks += 1
                product = fp.e2m1_double(x, in_flush) * fp.e2m1_double(y, in_flush)
                if Fraction(product, 4) != Fraction(table[x]) * Fraction(table[y]):
                    failures.append(f"e2m1 {x:x}*{y:x} flush={in_flush}: {product}/4")
    return checks, failures


def exact_sum_failures_mx(seed, count):
    """Product sums of MXINT8 and E2M1 stages against NumPy before scaling,
    with their field tops and the sign of a zero sum."""
    rng = np.random.default_rng(seed)
    failures = []
    checks = 0
    e2m1 = ORACLES[fp.FMT_E2M1]
    for index in range(count):
        fmt = fp.FMT_INT8 if index % 2 else fp.FMT_E2M1
        a_dword, b_dword = (int(x) for x in rng.integers(0, 1 << 32, size=2, dtype=np.uint64))
        if index % 7 == 0:
            b_dword = a_dword ^ (0x80808080 if fmt == fp.FMT_INT8 else 0x88888888)
        in_flush = int(rng.integers(2))
        scale = int(rng.integers(-254, 255))
        if fmt == fp.FMT_INT8:
            a = np.frombuffer(a_dword.to_bytes(4, "little"), dtype=np.int8).astype(np.int32)
            b = np.frombuffer(b_dword.to_bytes(4, "little"), dtype=np.int8).astype(np.int32)
            expect = int(np.dot(a, b))
        else:
            table = np.array(e2m1.flushed if in_flush else e2m1.values)
            a = table[[(a_dword >> (4 * i)) & 0xF for i in range(8)]] * 2
            b = table[[(b_dword >> (4 * i)) & 0xF for i in range(8)]] * 2
            expect = int(np.dot(a.astype(np.int32), b.astype(np.int32)))
        trace = fp.StageTrace()
        fp.lp_stage_fp(fmt, in_flush, 0, a_dword, b_dword, 0x3F800000, trace, scale=scale)
        sign, sig, top, width = trace.addends[0]
        checks += 1
        value = -sig if sign else sig
        if value != expect or top - width != scale - (12 if fmt == fp.FMT_INT8 else 2) or top != mx_tops()[fmt] + scale:
            failures.append(f"{fp.FMT_NAMES[fmt]} a={a_dword:08x} b={b_dword:08x} scale={scale}: sum {value} top {top} width {width}, numpy {expect}")
        elif sig >> width:
            failures.append(f"{fp.FMT_NAMES[fmt]} a={a_dword:08x} b={b_dword:08x}: sum at or above 2^top")
    return checks, failures


def mx_random_dword(fmt, rng):
    if fmt == fp.FMT_INT8:
        return fp.join_dword(fmt, [gen.random_int8_elem(rng) for _ in range(4)])
    form = fp.ELEM_FORMATS[fmt]
    elems = [gen.random_value(form, rng, 0.1) for _ in range(32 // fp.ELEM_WIDTH[fmt])]
    return gen.junk_pad(fmt, rng, fp.join_dword(fmt, elems))


def mx_random_c(rng, products):
    """A partial near the scaled products, or one that cancels them, or any value."""
    pick = rng.random()
    if pick < 0.15 and products is not None:
        bits = gen.fp32_exact_bits(-products)
        if bits is not None:
            return bits
    if pick < 0.6 and products:
        top = power_of_two_floor(abs(products))
        if -126 <= top + 2 < 127:
            return gen.finite(fp.FP32_FORMAT, rng, rng.getrandbits(1), top + 127 + rng.randint(-30, 2))
    return gen.random_value(fp.FP32_FORMAT, rng, 0.05)


def power_of_two_floor(value):
    return value.numerator.bit_length() - value.denominator.bit_length()


def mx_stage_failures(fmt, seed, count):
    """Random stages of one format through the model, each checked by the
    observer, with scales drawn around 2^0 and at both ends."""
    rng = random.Random(seed)
    for _ in range(count):
        mx = int(fmt == fp.FMT_INT8 or rng.random() < 0.85)
        a_dword = mx_random_dword(fmt, rng)
        b_dword = mx_random_dword(fmt, rng)
        xa = gen.random_scale(rng)
        xb = gen.random_scale(rng)
        in_flush, out_flush, sr = (rng.getrandbits(1) for _ in range(3))
        exact = None
        if xa != fp.SCALE_NAN and xb != fp.SCALE_NAN:
            expect = mx_stage_expect(fmt, in_flush, out_flush, a_dword, b_dword, 0, mx=mx, xa=xa, xb=xb)
            exact = expect.exact
        c_bits = mx_random_c(rng, exact)
        fp.lp_stage(fmt, in_flush, out_flush, 1, 1, a_dword, b_dword, c_bits, sr=sr, r=rng.getrandbits(16), mx=mx, xa=xa, xb=xb)
    return count, []


# Rows of bt and mx instructions, rebuilt from the port data
def b_matrix(variant, bt, b_data):
    """B values as [stage][lane] for the full build, with NumPy reshapes of
    the beats. A lane-major packet is the transposed matrix."""
    width = 32 if variant == model.VARIANT_LP else 64
    per_beat = 512 // width
    fields = [[(beat >> (width * i)) & ((1 << width) - 1) for i in range(per_beat)] for beat in b_data]
    flat = np.array(fields, dtype=object).reshape(-1)
    stages, lanes = 8, (16 if variant == model.VARIANT_LP else 4)
    if bt:
        return flat.reshape(lanes, stages).T
    return flat.reshape(stages, lanes)


def b_scale_matrix(b_users):
    """XB as [lane][block] from the B TUSER bytes."""
    users = list(b_users) + [0] * (8 - len(b_users))
    data = b"".join(user.to_bytes(4, "little") for user in users)
    return np.frombuffer(data, dtype=np.uint8).reshape(16, 2)


def int_stage(fmt, a_signed, b_signed, a_dword, b_dword, c_bits):
    width = 8 if fmt == fp.FMT_INT8 else 4
    count = 32 // width

    def value(word, i, signed):
        x = (word >> (width * i)) & ((1 << width) - 1)
        return x - (1 << width) if signed and x >> (width - 1) else x

    total = c_bits + sum(value(a_dword, i, a_signed) * value(b_dword, i, b_signed) for i in range(count))
    return total % (1 << 32), 0


def independent_rows(word, a_beats, b_beats, c_beats, geometry):
    """Expected (lanes, flags) of every row of a legal instruction with
    well-formed packets."""
    fmt = word & 0xF
    rows = ((word >> 4) & 7) + 1
    in_flush, out_flush, a_signed, b_signed, c_zero, sr, bt, mx = ((word >> bit) & 1 for bit in range(8, 16))
    seed = (word >> 24) & 0xFFFF
    lp = geometry.variant == model.VARIANT_LP
    width = geometry.lane_w
    matrix = b_matrix(geometry.variant, bt, [beat.data for beat in b_beats])
    xb = b_scale_matrix([beat.user for beat in b_beats])
    result = []
    for row in range(rows):
        a_data = a_beats[row].data
        xa = a_beats[row].user.to_bytes(2, "little")
        lanes = []
        flags = 0
        for lane in range(geometry.lanes):
            partial = 0 if c_zero else (c_beats[row].data >> (width * lane)) & ((1 << width) - 1)
            for stage in range(geometry.stages):
                a_value = (a_data >> (width * stage)) & ((1 << width) - 1)
                b_value = int(matrix[stage][lane])
                if not lp:
                    partial, stage_flags = dp_fma_ref(fmt, in_flush, out_flush, a_value, b_value, partial)
                    if fmt == fp.FMT_FP32:
                        partial &= 0xFFFFFFFF
                elif fmt in fp.INT_FORMATS and not mx:
                    partial, stage_flags = int_stage(fmt, a_signed, b_signed, a_value, b_value, partial)
                else:
                    r = int(h_reference([seed], position_of(row, stage, lane))[0]) if sr else 0
                    block = stage // 4
                    expect = mx_stage_expect(fmt, in_flush, out_flush, a_value, b_value, partial, sr, r, mx,
                                             xa[block], int(xb[lane][block]))
                    partial, stage_flags = expect.bits, expect.flags
                flags |= stage_flags
            lanes.append(partial)
        result.append((lanes, flags))
    return result


def scaled_stream_failures(variant, seed, count, lanes=None):
    """Random bt and mx instructions, every row against independent_rows and
    every LP stage through the observer. The same instructions sent with a
    stage-major B packet must give the same beats."""
    geometry = model.Geometry(variant, lanes)
    items = gen.scaled_stream(seed, count, geometry)
    streams = {port: [beat for item in items for packet in item.packets[port] for beat in packet] for port in "abc"}
    words = [item.word for item in items]
    outcomes, proto, _ = model.run(words, streams["a"], streams["b"], streams["c"], geometry)
    failures = []
    checks = 1
    if proto:
        failures.append(f"PROTO_STATUS {proto:03x} on legal instructions")
    mask = (1 << geometry.lane_w) - 1
    for item, outcome in zip(items, outcomes):
        if outcome.poisoned:
            failures.append(f"{item.word:016x} poisoned")
            continue
        packets = {port: item.packets[port][0] if item.packets[port] else [] for port in "abc"}
        expect = independent_rows(item.word, packets["a"], packets["b"], packets["c"], geometry)
        flags = 0
        for row, (beat, (lanes, row_flags)) in enumerate(zip(outcome.beats, expect)):
            checks += 1
            flags |= row_flags
            got = [(beat.data >> (geometry.lane_w * lane)) & mask for lane in range(geometry.lanes)]
            got_flags = (beat.tuser >> model.RU_FLAGS_LSB) & 0xF
            if got != lanes or got_flags != flags:
                bad = next(lane for lane in range(geometry.lanes) if got[lane] != lanes[lane]) if got != lanes else None
                failures.append(f"{item.word:016x} row {row} lane {bad}: flags {got_flags:x}, expected {flags:x}")
        if beat.data >> (geometry.lane_w * geometry.lanes):
            failures.append(f"{item.word:016x} data beyond the last lane")

    # The stage-major form of every bt instruction
    flipped = []
    for item in items:
        if not (item.word >> model.CMD_BT_BIT) & 1:
            continue
        full = model.Geometry(variant)
        store = model.b_store(full, 1, [beat.data for beat in item.packets["b"][0]])
        data = model.b_packet(full, 0, store)
        copy = gen.Item(item.word & ~(1 << model.CMD_BT_BIT))
        for port in "ac":
            for packet in item.packets[port]:
                copy.packets[port].append(packet)
        copy.packets["b"].append([model.Beat(beat.tlast, beat.tid, value, beat.user) for beat, value in zip(item.packets["b"][0], data)])
        flipped.append((item, copy))
    if flipped:
        copies = [copy for _, copy in flipped]
        streams = {port: [beat for copy in copies for packet in copy.packets[port] for beat in packet] for port in "abc"}
        again, _, _ = model.run([copy.word for copy in copies], streams["a"], streams["b"], streams["c"], geometry)
        before = {id(item): outcome for item, outcome in zip(items, outcomes)}
        for (item, _), outcome in zip(flipped, again):
            checks += 1
            first = [(beat.tuser, beat.data) for beat in before[id(item)].beats]
            if first != [(beat.tuser, beat.data) for beat in outcome.beats]:
                failures.append(f"{item.word:016x}: bt and stage-major packets differ")
    return checks, failures


def bt_layout_failures(seed):
    """Lane-major packet to store against stage-major packet to store, for
    every lane count and a few stage counts of both builds. Fields of the
    missing lanes and stages carry junk that must be dropped."""
    rng = random.Random(seed)
    failures = []
    checks = 0
    for variant, full_lanes, width in ((model.VARIANT_LP, 16, 32), (model.VARIANT_DP, 4, 64)):
        for lanes in range(1, full_lanes + 1):
            for stages in (1, 2, 4, 8):
                geometry = model.Geometry(variant, lanes, stages)
                matrix = np.array([[rng.getrandbits(width) for _ in range(full_lanes)] for _ in range(8)], dtype=object)
                beats = model.Geometry(variant).b_beats

                def pack(flat):
                    rows = flat.reshape(beats, -1)
                    return [sum(int(value) << (width * i) for i, value in enumerate(row)) for row in rows]

                stage_major = pack(matrix.reshape(-1))
                lane_major = pack(matrix.T.reshape(-1))
                expect = [[int(matrix[s][l]) for l in range(lanes)] for s in range(stages)]
                checks += 3
                if model.b_store(geometry, 0, stage_major) != expect:
                    failures.append(f"variant {variant} lanes {lanes} stages {stages}: stage-major store")
                if model.b_store(geometry, 1, lane_major) != expect:
                    failures.append(f"variant {variant} lanes {lanes} stages {stages}: lane-major store")
                full = model.Geometry(variant)
                whole = [[int(matrix[s][l]) for l in range(full_lanes)] for s in range(8)]
                if model.b_packet(full, 1, whole) != lane_major or model.b_packet(full, 0, whole) != stage_major:
                    failures.append(f"variant {variant}: packets built from the store")

    # The worked example: stage 5, lane 11 at bits 256+32*5 of beat 5 with bt
    checks += 1
    beats = [0] * 8
    beats[5] = 0x12345678 << (256 + 32 * 5)
    if model.b_store(model.Geometry(), 1, beats)[5][11] != 0x12345678:
        failures.append("worked example of the interface document")

    # B scales of lane 2j+h and block g in byte 2h+g of beat j
    users = [int.from_bytes(bytes(range(4 * j, 4 * j + 4)), "little") for j in range(8)]
    for lane in range(16):
        for stage in range(8):
            checks += 1
            expect = 4 * (lane // 2) + 2 * (lane % 2) + stage // 4
            if model.b_scale(users, stage, lane) != expect:
                failures.append(f"XB of lane {lane} stage {stage}")
    for stage in range(8):
        checks += 1
        if model.a_scale(0xBBAA, stage) != (0xAA if stage < 4 else 0xBB):
            failures.append(f"XA of stage {stage}")
    return checks, failures


def vector_user_failures(seed):
    """Trailing TUSER fields written and read back, absent fields as zero."""
    failures = []
    checks = 0
    for variant in (model.VARIANT_LP, model.VARIANT_DP):
        geometry = model.Geometry(variant)
        items = gen.scaled_stream(seed + variant, 12, geometry)
        for scales, row_flags in ((None, False), (False, False), (None, True)):
            lines = gen.vec_lines("vector_user", items, geometry, scales, row_flags)
            name, instrs = gen.read_vec(lines)
            checks += 1
            if name != "vector_user" or len(instrs) != len(items):
                failures.append(f"variant {variant}: read {name} with {len(instrs)} instructions")
                continue
            for item, (word, beats, results) in zip(items, instrs):
                for port in "abc":
                    sent = [(b.tlast, b.tid, b.data, b.user) for packet in item.packets[port] for b in packet]
                    read = [(b.tlast, b.tid, b.data, b.user) for b in beats[port]]
                    checks += 1
                    if port == "c":
                        sent = [beat[:3] + (0,) for beat in sent]
                    if word != item.word or sent != read:
                        failures.append(f"variant {variant} {word:016x} port {port} read back differently")
            words = [word for word, _, _ in instrs]
            streams = {port: [b for _, beats, _ in instrs for b in beats[port]] for port in "abc"}
            outcomes, _, _ = model.run(words, streams["a"], streams["b"], streams["c"], geometry)
            for outcome, (_, _, results) in zip(outcomes, instrs):
                checks += 1
                if [(b.tlast, b.tuser, b.data) for b in outcome.beats] != [(b.tlast, b.tuser, b.data) for b in results]:
                    failures.append(f"variant {variant} {outcome.cmd.word:016x}: R lines differ on replay")
                if [b.flags if row_flags else 0 for b in outcome.beats] != [b.flags for b in results]:
                    failures.append(f"variant {variant} {outcome.cmd.word:016x}: row flags read back differently")

    # A line without the field reads as TUSER zero, and a wide one is refused
    lines = ["T short", "I 0000000000000006", "A 1 00 " + "0" * 64, "A 1 00 " + "0" * 64 + " 7f7f",
             "B 1 00 " + "0" * 128 + " 0102037f"]
    _, instrs = gen.read_vec(lines)
    checks += 1
    users = [beat.user for beat in instrs[0][1]["a"] + instrs[0][1]["b"]]
    if users != [0, 0x7F7F, 0x0102037F]:
        failures.append(f"TUSER read as {users}")
    for bad in ("A 1 00 00 1ffff", "C 1 00 00 1", "B 1 00 00 1 2", "R 1 0000 00 10"):
        checks += 1
        try:
            gen.read_vec(["T bad", "I 0", bad])
            failures.append(f"{bad!r} accepted")
        except ValueError:
            pass
    return checks, failures


def review_case_failures():
    """The review cases of block scaling against their worked results, in
    both B layouts."""
    failures = []
    checks = 0
    words, streams, cases = model.review_stream()
    outcomes, proto, leftovers = model.run(words, streams["a"], streams["b"], streams["c"])
    checks += 1
    if proto or any(leftovers.values()):
        failures.append(f"PROTO_STATUS {proto:03x}, leftovers {leftovers}")
    for (case, bt), outcome in zip(cases, outcomes):
        checks += 1
        beat = outcome.beats[0]
        values = {model.field(beat.data, lane, 32) for lane in range(16)}
        flags = (beat.tuser >> model.RU_FLAGS_LSB) & 0xF
        if values != {case.value} or flags != case.flags or beat.tuser & 1:
            got = " ".join(f"{value:08x}" for value in sorted(values))
            failures.append(f"{case.name} bt={bt}: {got} flags {flags:x}, worked {case.value:08x} {case.flags:x}")
    return checks, failures


CASE_SYNTAX = """
instr e2m1_scaled fmt=e2m1 rows=2 mx bt in_flush
fill a random
fill b random
fill c random
set a row=1 stage=2 elem=3 0.5
set xa row=0 block=1 0x85
set xb lane=3-6 block=0 120
set xb lane=15 block=* 0xff
instr e4m3_plain_bt fmt=e4m3 rows=3 bt
fill a random
fill b random
set b stage=5 lane=11 elem=* -448
instr mxint8 fmt=int8 rows=1 mx c_zero
fill a random
fill b 0x7f
fill xb random
instr dp_bt fmt=fp64 rows=2 bt
fill a random
fill b random
fill c random
"""


def case_syntax_failures(seed):
    """bt, mx and scale lines of the directed case files, rebuilt independently."""
    failures = []
    checks = 0
    path = os.path.join(os.environ.get("TMPDIR", "/tmp"), f"erm_case_syntax_{os.getpid()}.txt")
    with open(path, "w", encoding="ascii") as handle:
        handle.write(CASE_SYNTAX)
    try:
        items = gen.directed_items(path, seed)
    finally:
        os.remove(path)
    for item in items:
        variant = model.VARIANT_DP if (item.word & 0xF) in fp.DP_FORMATS else model.VARIANT_LP
        geometry = model.Geometry(variant)
        packets = {port: item.packets[port][0] if item.packets[port] else [] for port in "abc"}
        streams = {port: list(packets[port]) for port in "abc"}
        outcomes, proto, _ = model.run([item.word], streams["a"], streams["b"], streams["c"], geometry)
        expect = independent_rows(item.word, packets["a"], packets["b"], packets["c"], geometry)
        checks += 1
        if proto or outcomes[0].poisoned:
            failures.append(f"{item.comment}: PROTO_STATUS {proto:03x}")
            continue
        mask = (1 << geometry.lane_w) - 1
        for row, (beat, (lanes, _)) in enumerate(zip(outcomes[0].beats, expect)):
            checks += 1
            if [(beat.data >> (geometry.lane_w * lane)) & mask for lane in range(geometry.lanes)] != lanes:
                failures.append(f"{item.comment} row {row} differs")

    # Where the case lines put their values
    scaled, plain, mxint8, _ = items
    checks += 4
    b_data = [beat.data for beat in plain.packets["b"][0]]
    if model.b_store(model.Geometry(), 1, b_data)[5][11] != 0xFEFEFEFE:
        failures.append("e4m3_plain_bt: stage 5 lane 11 not in the lane-major place")
    if any(beat.user for beat in plain.packets["a"][0] + plain.packets["b"][0]):
        failures.append("e4m3_plain_bt: TUSER set without mx or scales")
    xa = [model.a_scale(beat.user, stage) for beat in scaled.packets["a"][0] for stage in (0, 4)]
    users = [beat.user for beat in scaled.packets["b"][0]]
    xb = [model.b_scale(users, stage, lane) for lane in (2, 3, 6, 7, 15) for stage in (0, 4)]
    if xa != [127, 0x85, 127, 127] or xb != [127, 127, 120, 127, 120, 127, 127, 127, 255, 255]:
        failures.append(f"e2m1_scaled: scales {xa} {xb}")
    if mxint8.word & (1 << model.CMD_MX_BIT) == 0 or (scaled.word >> model.CMD_BT_BIT) & 3 != 3:
        failures.append("bt and mx modes not in the command words")
    return checks, failures


def mx_cell_chunk(task):
    fmt_name, seed, count = task
    checker = StageChecker()
    for line in gen.cell_vectors(fmt_name, seed, count):
        f = [int(x, 16) for x in line.split()]
        fmt, in_flush, out_flush, a_signed, b_signed, sr, seed_word, row, stage, lane, mx, xa, xb, a, b, c, result, flags = f
        r = int(h_reference([seed_word], position_of(row, stage, lane))[0])
        checker(fmt, in_flush, out_flush, a_signed, b_signed, a, b, c, (result, flags), sr=sr, r=r, mx=mx, xa=xa, xb=xb)
    return checker.count, checker.failures


def run_task(task):
    kind, args = task
    if kind == "top":
        return top_chunk(args)
    if kind == "cell":
        return cell_chunk(args)
    if kind == "mx_cell":
        return mx_cell_chunk(args)
    func = globals()[kind]
    checker, detail = with_checker(func, *args)
    count, failures = detail
    return count, failures + checker.failures


def worker(task):
    start = time.process_time()
    try:
        count, failures = run_task(task)
    except Exception as error:  # pylint: disable=broad-except
        # A task that cannot run counts as a failed check
        count, failures = 0, [f"{task[0]} raised {type(error).__name__}: {error}"]
    return count, failures, time.process_time() - start


def pair_tasks(fmt, pairs, parts=4):
    size = (len(pairs) + parts - 1) // parts
    return [("product_pair_failures", (fmt, pairs[i * size : (i + 1) * size])) for i in range(parts)]


SELF_SPLIT = {"rate": 16, "bf16_random": 4, "bf16_stall": 3, "fmt_random": 4, "reset_traffic": 2}


def main():
    start = time.time()
    groups = []
    plan = []

    def add(name, tasks):
        group = Group(name)
        groups.append(group)
        for task in tasks:
            plan.append((group, task))

    add("e4m3 products, all pairs", pair_tasks(fp.FMT_E4M3, all_pairs(8)))
    add("e5m2 products, all pairs", pair_tasks(fp.FMT_E5M2, all_pairs(8)))
    add("bf16 products, sampled", pair_tasks(fp.FMT_BF16, sampled_pairs(fp.FMT_BF16, SEED + 1, 200000)))
    add("fp16 products, sampled", pair_tasks(fp.FMT_FP16, sampled_pairs(fp.FMT_FP16, SEED + 2, 200000)))
    add("int8 chains against numpy", [("int8_chain_failures", (SEED + 3, 64))])
    add("single addends against softfloat", [("single_addend_failures", (SEED + 4, 20000))])
    add("exact sums against softfloat", [("exact_sum_failures", (SEED + 5, 20000))])
    add("dp chains against softfloat", [("dp_failures", (SEED + 6, 40))])
    add("framing and tuser", [("framing_failures", ())])
    add("directed results", [("directed_failures", ())])
    add("hand-worked cell cases", [("hand_case_failures", ())])
    for name in ("bf16", "mixed", "fp16", "e4m3", "e5m2", "int8"):
        add(f"cell vectors {name}", [("cell", (name, 1, 20000))])
    for name in ("bf16", "mixed"):
        add(f"cell vector corners {name}", [("coverage_failures", (name, 1, 20000))])
    for test in gen.TOP_TESTS:
        parts = SELF_SPLIT.get(test, 1)
        add(f"top vectors {test}, every stage", [("top", (test, part, parts)) for part in range(parts)])

    add("sr random value", [("sr_hash_failures", (SEED + 10,))])
    add("sr directed cases", [("sr_directed_failures", ())])
    rate_tasks = [("sr_rate_failures", (d, 0x1234, 8192, 5, 3, 9)) for d in (1, 0x10, 0x200, 0x4000, 0x8000, 0xC000, 0xFFF0, 0xFFFF)]
    rate_tasks += [("sr_rate_failures", (d, 0, 1 << 16, 7, 7, 15)) for d in (1, 0x8000, 0xFFFF)]
    add("sr round-up rate against D", rate_tasks)
    for fmt in fp.FLOAT_FORMATS:
        add(f"sr random stages {fp.FMT_NAMES[fmt]}", [("sr_random_failures", (fmt, SEED + 11 + fmt, 15000))])
    add("sr and int4 instruction streams", [("sr_stream_failures", (SEED + 20 + part, 15)) for part in range(4)])
    add("int4 chains against numpy", [("int4_chain_failures", (SEED + 21, 64))])
    add("int4 products, every pair", [("int4_product_failures", (SEED + 22,))])
    add("command legality per build", [("command_failures", ())])

    add("e2m1, e2m3, e3m2 and e8m0 codes against ml_dtypes", [("mx_code_failures", ())])
    add("e2m1 products, every pair", pair_tasks(fp.FMT_E2M1, all_pairs(4), 1) + [("e2m1_pair_failures", ())])
    add("e2m3 products, every pair", pair_tasks(fp.FMT_E2M3, all_pairs(6), 1))
    add("e3m2 products, every pair", pair_tasks(fp.FMT_E3M2, all_pairs(6), 1))
    add("mxint8 and e2m1 product sums against numpy", [("exact_sum_failures_mx", (SEED + 30, 20000))])
    for fmt in fp.MX_FORMATS:
        add(f"mx random stages {fp.FMT_NAMES[fmt]}", [("mx_stage_failures", (fmt, SEED + 31 + fmt, 15000))])
    for name in ("mx", "e2m1", "e2m3", "e3m2", "mxint8"):
        add(f"cell vectors {name}", [("mx_cell", (name, 1, 20000))])
        add(f"cell vector corners {name}", [("mx_coverage_failures", (name, 1, 20000))])
    add("bt layout round trip, every lane count", [("bt_layout_failures", (SEED + 32,))])
    add("vector TUSER fields", [("vector_user_failures", (SEED + 33,))])
    add("review cases mx1, mx2 and mx4", [("review_case_failures", ())])
    add("case file lines of bt and mx", [("case_syntax_failures", (SEED + 34,))])
    add("bt and mx instruction streams", [("scaled_stream_failures", (model.VARIANT_LP, SEED + 40 + part, 15)) for part in range(4)])
    add("bt instruction streams with 5 lanes", [("scaled_stream_failures", (model.VARIANT_LP, SEED + 44, 15, 5))])
    add("dp bt instruction streams", [("scaled_stream_failures", (model.VARIANT_DP, SEED + 45 + part, 40)) for part in range(2)])

    add("dp directed corners", [("dp_directed_failures", ())])
    for test in gen.DP_TESTS:
        parts = 8 if test == "dp_rate" else 2
        add(f"dp top vectors {test}, every row", [("dp_top_failures", (test, part, parts)) for part in range(parts)])

    # Items are made once here and inherited by the forked workers
    for test in gen.TOP_TESTS:
        cached_items(test)
    for test in gen.DP_TESTS:
        cached_outcomes(test)

    # Heaviest tasks first
    order = sorted(range(len(plan)), key=lambda i: plan[i][1][0] != "top")
    jobs = int(os.environ.get("JOBS", "0")) or os.cpu_count()
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        results = pool.map(worker, [plan[i][1] for i in order], chunksize=1)
    for i, (count, failures, cpu) in zip(order, results):
        group = plan[i][0]
        group.checks += count
        group.failures.extend(failures)
        group.cpu += cpu

    passed = 0
    failed = 0
    for group in groups:
        if group.failures or group.checks == 0:
            failed += 1
            print(f"FAIL {group.name}: {len(group.failures)} failure(s) in {group.checks} checks, {group.cpu:.1f} s")
            for text in group.failures[:MAX_REPORTED]:
                if text:
                    print(f"    {text}")
        else:
            passed += 1
            print(f"PASS {group.name}: {group.checks} checks, {group.cpu:.1f} s")
    print(f"# {time.time() - start:.1f} s elapsed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
