"""Bit-exact reference arithmetic of one Ermine-DPAS stage (LP and DP)."""

from functools import lru_cache

import softfloatpy as sf

# Format codes of the command word
FMT_BF16 = 0
FMT_FP16 = 1
FMT_E4M3 = 2
FMT_E5M2 = 3
FMT_INT8 = 4
FMT_INT4 = 5
FMT_E2M1 = 6
FMT_E2M3 = 7
FMT_FP64 = 8
FMT_FP32 = 9
FMT_E3M2 = 10

LP_FORMATS = (FMT_BF16, FMT_FP16, FMT_E4M3, FMT_E5M2, FMT_INT8)
DP_FORMATS = (FMT_FP64, FMT_FP32)

# Legal formats per build. LP_FORMATS keeps the release 1.0 set, because the
# generators draw from it and have no INT4 operands yet.
MXFP_FORMATS = (FMT_E2M1, FMT_E2M3, FMT_E3M2)
LP_BUILD_FORMATS = LP_FORMATS + (FMT_INT4,) + MXFP_FORMATS
DP_BUILD_FORMATS = DP_FORMATS
FLOAT_FORMATS = (FMT_BF16, FMT_FP16, FMT_E4M3, FMT_E5M2)
INT_FORMATS = (FMT_INT8, FMT_INT4)

# Formats that take block scales, and every format with an FP32 result
MX_FORMATS = (FMT_E4M3, FMT_E5M2, FMT_INT8) + MXFP_FORMATS
ROUNDED_FORMATS = FLOAT_FORMATS + MXFP_FORMATS
FMT_NAMES = {
    FMT_BF16: "bf16",
    FMT_FP16: "fp16",
    FMT_E4M3: "e4m3",
    FMT_E5M2: "e5m2",
    FMT_INT8: "int8",
    FMT_INT4: "int4",
    FMT_E2M1: "e2m1",
    FMT_E2M3: "e2m3",
    FMT_E3M2: "e3m2",
    FMT_FP64: "fp64",
    FMT_FP32: "fp32",
}
FMT_CODES = {name: code for code, name in FMT_NAMES.items()}

# Flag bits, as in the TUSER flags field shifted down by one
FLAG_NV = 1
FLAG_OF = 2
FLAG_UF = 4
FLAG_NX = 8

LP_WIN = 48
LP_SUM_W = 52
FP32_QNAN = 0x7FC00000
FP32_INF = 0x7F800000
MASK32 = 0xFFFFFFFF

# Stochastic rounding
SR_W = 16
SR_MASK = (1 << SR_W) - 1
SR_ROT_A = 3
SR_ROT_B = 10
SR_K = (0x9E37, 0x79B9, 0x7F4A, 0x7C15)

# Block scales
SCALE_BIAS = 127
SCALE_NAN = 255

# Field tops of the exact product sum of E2M1 and MXINT8, and the significand
# widths that give it the values P * 2^-2 and P * 2^-12
MX_TOP_E2M1 = 9
MX_TOP_INT8 = 5
MX_WIDTH_E2M1 = MX_TOP_E2M1 + 2
MX_WIDTH_INT8 = MX_TOP_INT8 + 12

# Element kinds
ZERO = 0
FINITE = 1
INF = 2
QNAN = 3
SNAN = 4


class ElemFormat:
    def __init__(self, name, width, exp_bits, frac_bits, fn_nan, finite=False):
        self.name = name
        self.width = width
        self.exp_bits = exp_bits
        self.frac_bits = frac_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        # Finite-only format with one quiet NaN per sign (E4M3)
        self.fn_nan = fn_nan
        # No infinity and no NaN at all (E2M1, E2M3, E3M2)
        self.finite = finite
        self.mask = (1 << width) - 1


ELEM_FORMATS = {
    FMT_BF16: ElemFormat("bf16", 16, 8, 7, False),
    FMT_FP16: ElemFormat("fp16", 16, 5, 10, False),
    FMT_E4M3: ElemFormat("e4m3", 8, 4, 3, True),
    FMT_E5M2: ElemFormat("e5m2", 8, 5, 2, False),
    FMT_E2M1: ElemFormat("e2m1", 4, 2, 1, False, True),
    FMT_E2M3: ElemFormat("e2m3", 6, 2, 3, False, True),
    FMT_E3M2: ElemFormat("e3m2", 6, 3, 2, False, True),
}
FP32_FORMAT = ElemFormat("fp32", 32, 8, 23, False)

# Products per stage and the width of an element's field in the dword. E2M3
# and E3M2 codes sit in the low six bits of a byte.
DOT_TERMS = {FMT_BF16: 2, FMT_FP16: 2, FMT_E4M3: 4, FMT_E5M2: 4, FMT_INT8: 4, FMT_INT4: 8,
             FMT_E2M1: 8, FMT_E2M3: 4, FMT_E3M2: 4}
ELEM_WIDTH = {FMT_BF16: 16, FMT_FP16: 16, FMT_E4M3: 8, FMT_E5M2: 8, FMT_INT8: 8, FMT_INT4: 4,
              FMT_E2M1: 4, FMT_E2M3: 8, FMT_E3M2: 8}


def split_dword(fmt, dword):
    """Elements of a 32-bit dword, element 0 in the low bits."""
    width = ELEM_WIDTH[fmt]
    mask = (1 << width) - 1
    return [(dword >> (width * i)) & mask for i in range(32 // width)]


def join_dword(fmt, elems):
    width = ELEM_WIDTH[fmt]
    word = 0
    for i, elem in enumerate(elems):
        word |= (elem & ((1 << width) - 1)) << (width * i)
    return word


def _decode(form, bits, in_flush):
    sign = (bits >> (form.width - 1)) & 1
    exp = (bits >> form.frac_bits) & ((1 << form.exp_bits) - 1)
    frac = bits & ((1 << form.frac_bits) - 1)
    exp_max = (1 << form.exp_bits) - 1

    # Specials
    if form.finite:
        pass
    elif form.fn_nan:
        if exp == exp_max and frac == (1 << form.frac_bits) - 1:
            return (QNAN, sign, 0, 0)
    elif exp == exp_max:
        if frac == 0:
            return (INF, sign, 0, 0)
        if frac >> (form.frac_bits - 1):
            return (QNAN, sign, 0, 0)
        return (SNAN, sign, 0, 0)

    # Finite and zero
    if exp == 0:
        if frac == 0 or in_flush:
            return (ZERO, sign, 0, 1)
        return (FINITE, sign, frac, 1)
    return (FINITE, sign, (1 << form.frac_bits) | frac, exp)


@lru_cache(maxsize=None)
def _decode_table(fmt, in_flush):
    form = ELEM_FORMATS[fmt]
    return tuple(_decode(form, bits, in_flush) for bits in range(1 << form.width))


def decode_elem(fmt, bits, in_flush):
    """Element as (kind, sign, significand, exponent field used for scaling)."""
    return _decode_table(fmt, bool(in_flush))[bits & ELEM_FORMATS[fmt].mask]


def decode_fp32(bits, in_flush):
    return _decode(FP32_FORMAT, bits, in_flush)


def product_addend(fmt, da, db):
    """Exact product of two decoded finite or zero elements as an addend.

    An addend is (sign, significand, field top, significand width), with the
    value sign * significand * 2^(top - width).
    """
    form = ELEM_FORMATS[fmt]
    return (da[1] ^ db[1], da[2] * db[2], da[3] + db[3] + 2 - 2 * form.bias, 2 * form.frac_bits + 2)


def c_addend(dc):
    return (dc[1], dc[2], dc[3] - 126, 24)


def _inexact_flags(inexact, tiny):
    if not inexact:
        return 0
    return FLAG_NX | FLAG_UF if tiny else FLAG_NX


def _pack_fp32(sign, sig, keep_lsb, flags, out_flush):
    """FP32 of sign * sig * 2^keep_lsb after rounding, sig at most 2^24."""
    if sig >> 24:
        sig >>= 1
        keep_lsb += 1
    if sig >> 23:
        biased = keep_lsb + 150
        if biased >= 255:
            return ((sign << 31) | FP32_INF, FLAG_OF | FLAG_NX)
        return ((sign << 31) | (biased << 23) | (sig & 0x7FFFFF), flags)
    if sig and out_flush:
        return (sign << 31, flags | FLAG_UF | FLAG_NX)
    return ((sign << 31) | sig, flags)


def round_fp32(sign, mag, lsb_exp, sticky, out_flush, r=None):
    """Round sign * mag * 2^lsb_exp to FP32, returning (bits, flags).

    Rounds to nearest even, or stochastically with the 16-bit random value r
    when one is given. Tininess is detected before rounding. A set sticky bit
    makes the result inexact even when the rounding itself is exact.
    """
    if mag == 0:
        return (sign << 31, FLAG_NX if sticky else 0)
    if r is not None:
        d, down, up = sr_split(sign, mag, lsb_exp, sticky, out_flush)
        return up if d + r > SR_MASK else down

    # Unbounded exponent first
    msb_exp = mag.bit_length() - 1 + lsb_exp
    tiny = msb_exp < -126
    keep_lsb = max(msb_exp - 23, -149)
    shift = keep_lsb - lsb_exp
    if shift <= 0:
        sig = mag << -shift
        dropped = False
    else:
        sig = mag >> shift
        rem = mag & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        dropped = rem != 0
        if rem > half or (rem == half and (sig & 1)):
            sig += 1
    return _pack_fp32(sign, sig, keep_lsb, _inexact_flags(dropped or sticky, tiny), out_flush)


def sr_split(sign, mag, lsb_exp, sticky, out_flush):
    """D and both stochastic candidates of a non-zero sign * mag * 2^lsb_exp.

    Returns (D, truncated, rounded up), each result as (bits, flags). The
    rounded-up candidate is only ever taken with D > 0.
    """
    msb_exp = mag.bit_length() - 1 + lsb_exp
    keep_lsb = max(msb_exp - 23, -149)
    shift = keep_lsb - lsb_exp
    if shift <= 0:
        sig = mag << -shift
        d = 0
        dropped = False
    else:
        sig = mag >> shift
        d = ((mag << SR_W) >> shift) & SR_MASK
        dropped = mag & ((1 << shift) - 1) != 0
    flags = _inexact_flags(dropped or sticky, msb_exp < -126)
    down = _pack_fp32(sign, sig, keep_lsb, flags, out_flush)
    up = _pack_fp32(sign, sig + 1, keep_lsb, flags, out_flush)
    return d, down, up


class StageTrace:
    """Internal values of one LP stage evaluation, kept for the self-checks."""

    __slots__ = ("special", "addends", "top", "sum", "sticky")

    def __init__(self):
        self.special = False
        self.addends = []
        self.top = None
        self.sum = 0
        self.sticky = False


def e2m1_double(code, in_flush):
    """E2M1 element as the integer 2v (-12 to 12) that the dot unit takes."""
    kind, sign, sig, exp = decode_elem(FMT_E2M1, code, in_flush)
    value = sig << (exp - 1) if kind == FINITE else 0
    return -value if sign else value


def int8_signed(code):
    return code - 256 if code & 0x80 else code


def _exact_sum_addend(fmt, in_flush, a_dword, b_dword, scale):
    """Product-sum addend of an E2M1 or MXINT8 stage.

    The products share one exponent, so they are summed exactly as integers.
    Only E2M1 can give a negative zero, when every product is one.
    """
    if fmt == FMT_E2M1:
        table = _decode_table(FMT_E2M1, bool(in_flush))
        da = [table[(a_dword >> shift) & 0xF] for shift in range(0, 32, 4)]
        db = [table[(b_dword >> shift) & 0xF] for shift in range(0, 32, 4)]
        total = 0
        negative_zeros = True
        for x, y in zip(da, db):
            if x[0] == FINITE and y[0] == FINITE:
                total += (-1) ** (x[1] ^ y[1]) * (x[2] << (x[3] - 1)) * (y[2] << (y[3] - 1))
                negative_zeros = False
            elif not x[1] ^ y[1]:
                negative_zeros = False
        sign = int(total < 0 or (total == 0 and negative_zeros))
        return (sign, abs(total), MX_TOP_E2M1 + scale, MX_WIDTH_E2M1)
    total = sum(int8_signed((a_dword >> shift) & 0xFF) * int8_signed((b_dword >> shift) & 0xFF) for shift in range(0, 32, 8))
    return (int(total < 0), abs(total), MX_TOP_INT8 + scale, MX_WIDTH_INT8)


def lp_stage_fp(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, trace=None, r=None, scale=0, nan_scale=False):
    """Fused DPn.5 of one lane for a floating format, returning (bits, flags).

    A random value r selects stochastic rounding in place of nearest even.
    scale is XA + XB - 254 of a block-scaled stage, added to every product's
    field top, and nan_scale marks a scale of 255. INT8 here is MXINT8.
    """
    dc = decode_fp32(c_bits, in_flush)
    if fmt in (FMT_E2M1, FMT_INT8):
        da = db = ()
        products = [_exact_sum_addend(fmt, in_flush, a_dword, b_dword, scale)]
    else:
        form = ELEM_FORMATS[fmt]
        width = ELEM_WIDTH[fmt]
        table = _decode_table(fmt, bool(in_flush))
        da = [table[(a_dword >> shift) & form.mask] for shift in range(0, 32, width)]
        db = [table[(b_dword >> shift) & form.mask] for shift in range(0, 32, width)]
        products = None

    # Specials
    if nan_scale or dc[0] >= INF or (da and max(d[0] for d in da) >= INF) or (db and max(d[0] for d in db) >= INF):
        if trace is not None:
            trace.special = True
        return _lp_special(da, db, dc, nan_scale)

    # Addends, as (sign, significand, field top, significand width)
    if products is None:
        top_base = 2 - 2 * form.bias + scale
        prod_w = 2 * form.frac_bits + 2
        products = [(x[1] ^ y[1], x[2] * y[2], x[3] + y[3] + top_base, prod_w) for x, y in zip(da, db)]
    addends = products + [c_addend(dc)]
    if trace is not None:
        trace.addends = addends
    live = [t for t in addends if t[1]]
    if not live:
        sign = 1 if all(t[0] for t in addends) else 0
        return (sign << 31, 0)

    # Window and exact signed sum
    top = max(t[2] for t in live)
    base = top - LP_WIN
    total = 0
    sticky = False
    for sign, sig, term_top, term_w in live:
        shift = term_top - term_w - base
        if shift >= 0:
            j = sig << shift
        else:
            j = sig >> -shift
            if sig & ((1 << -shift) - 1):
                j |= 1
                sticky = True
        total += -j if sign else j
    if trace is not None:
        trace.top = top
        trace.sum = total
        trace.sticky = sticky
        assert abs(total) < 1 << (LP_SUM_W - 1)

    # Round
    if total == 0:
        return (0, FLAG_NX if sticky else 0)
    if total < 0:
        return round_fp32(1, -total, base, sticky, out_flush, r)
    return round_fp32(0, total, base, sticky, out_flush, r)


def _lp_special(da, db, dc, nan_scale=False):
    # A NaN scale is a quiet NaN operand of every product
    nan = nan_scale
    invalid = False
    inf_signs = set()
    for ea, eb in zip(da, db):
        if ea[0] >= QNAN or eb[0] >= QNAN:
            nan = True
            invalid |= ea[0] == SNAN or eb[0] == SNAN
        elif ea[0] == INF or eb[0] == INF:
            if ea[0] == ZERO or eb[0] == ZERO:
                nan = True
                invalid = True
            else:
                inf_signs.add(ea[1] ^ eb[1])
    if dc[0] >= QNAN:
        nan = True
        invalid |= dc[0] == SNAN
    elif dc[0] == INF:
        inf_signs.add(dc[1])
    if not nan and len(inf_signs) == 2:
        nan = True
        invalid = True
    if nan:
        return (FP32_QNAN, FLAG_NV if invalid else 0)
    return ((inf_signs.pop() << 31) | FP32_INF, 0)


def int_elems(fmt, dword, signed):
    """INT8 or INT4 elements of a dword as integers, element 0 first."""
    sign_bit = 1 << (ELEM_WIDTH[fmt] - 1)
    elems = split_dword(fmt, dword)
    if signed:
        return [x - 2 * sign_bit if x & sign_bit else x for x in elems]
    return elems


def lp_stage_int(fmt, a_signed, b_signed, a_dword, b_dword, c_bits):
    a_vals = int_elems(fmt, a_dword, a_signed)
    b_vals = int_elems(fmt, b_dword, b_signed)
    total = c_bits + sum(x * y for x, y in zip(a_vals, b_vals))
    return (total & MASK32, 0)


def lp_stage_int8(a_signed, b_signed, a_dword, b_dword, c_bits):
    return lp_stage_int(FMT_INT8, a_signed, b_signed, a_dword, b_dword, c_bits)


def lp_stage_int4(a_signed, b_signed, a_dword, b_dword, c_bits):
    return lp_stage_int(FMT_INT4, a_signed, b_signed, a_dword, b_dword, c_bits)


# Called with the arguments and the result of every LP stage evaluation
stage_observer = None


def mx_scale(mx, xa, xb):
    """Scale exponent XA + XB - 254 and the NaN-scale bit of a stage."""
    if not mx:
        return 0, False
    return xa + xb - 2 * SCALE_BIAS, xa == SCALE_NAN or xb == SCALE_NAN


def lp_stage(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, trace=None, sr=0, r=0, mx=0, xa=127, xb=127):
    """One LP stage for one lane: p = round(sum of n products + c).

    With sr set, a floating format rounds stochastically with the 16-bit
    random value r. The integer formats ignore both. With mx set, a format
    that takes block scales multiplies every product by 2^(xa + xb - 254),
    and INT8 becomes MXINT8 with an FP32 result. Without mx the scales are
    ignored.
    """
    mx = int(bool(mx) and fmt in MX_FORMATS)

    # MXINT8 takes sr and both denormal modes, and input flush reaches only
    # its FP32 partial because the elements are integers.
    if fmt in INT_FORMATS and not mx:
        result = lp_stage_int(fmt, a_signed, b_signed, a_dword, b_dword, c_bits)
    else:
        scale, nan_scale = mx_scale(mx, xa, xb)
        result = lp_stage_fp(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, trace, r if sr else None, scale, nan_scale)

    # Observers from before stochastic rounding take nine arguments, so sr
    # and r are passed only when sr is set, and the scales only with mx.
    if stage_observer is not None:
        if mx:
            stage_observer(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result, sr=sr, r=r, mx=1, xa=xa, xb=xb)
        elif sr:
            stage_observer(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result, sr=1, r=r)
        else:
            stage_observer(fmt, in_flush, out_flush, a_signed, b_signed, a_dword, b_dword, c_bits, result)
    return result


class SrCandidates:
    """Stochastic rounding decision of one stage, for test generators."""

    __slots__ = ("fixed", "d", "down", "up", "sticky")

    def __init__(self, fixed, d, down, up, sticky):
        # fixed: a special value or an exact zero, which no r changes
        self.fixed = fixed
        self.d = d
        self.down = down
        self.up = up
        self.sticky = sticky

    def result(self, r):
        return self.up if self.d + r > SR_MASK else self.down

    def threshold(self):
        """Smallest r that rounds up, or None when none does."""
        return SR_MASK + 1 - self.d if self.d else None


def sr_candidates(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, mx=0, xa=127, xb=127):
    """D and the truncated and rounded-up results of a floating LP stage."""
    mx = int(bool(mx) and fmt in MX_FORMATS)
    if fmt not in ROUNDED_FORMATS and not (mx and fmt == FMT_INT8):
        raise ValueError(f"format {fmt} has no stochastic rounding")
    trace = StageTrace()
    scale, nan_scale = mx_scale(mx, xa, xb)
    result = lp_stage_fp(fmt, in_flush, out_flush, a_dword, b_dword, c_bits, trace, None, scale, nan_scale)
    if trace.special or trace.sum == 0:
        return SrCandidates(True, 0, result, result, trace.sticky)
    sign = int(trace.sum < 0)
    d, down, up = sr_split(sign, abs(trace.sum), trace.top - LP_WIN, trace.sticky, out_flush)
    return SrCandidates(False, d, down, up, trace.sticky)


# Random value of stochastic rounding
def sr_position(row, stage, lane):
    return 64 * lane + 8 * stage + row


def _rotl16(x, count):
    return ((x << count) | (x >> (SR_W - count))) & SR_MASK


def _sr_spread(x):
    return x ^ _rotl16(x, SR_ROT_A) ^ _rotl16(x, SR_ROT_B)


def _sr_unspread(x):
    # As a polynomial over GF(2), (1 + z^3 + z^10)^16 = 1 + z^48 + z^160,
    # which is 1 modulo z^16 - 1. Sixteen spreads are the identity, so
    # fifteen invert one.
    for _ in range(15):
        x = _sr_spread(x)
    return x


def sr_mix(x0):
    """The four rounds of H on a 16-bit word."""
    x = x0 & SR_MASK
    for constant in SR_K:
        x = _sr_spread((x + constant) & SR_MASK)
    return x


def sr_unmix(value):
    """Inverse of sr_mix."""
    x = value & SR_MASK
    for constant in reversed(SR_K):
        x = (_sr_unspread(x) - constant) & SR_MASK
    return x


def sr_random(seed, row, stage, lane):
    """Random value r of one (row, stage, lane) for a command seed."""
    return sr_mix((seed ^ sr_position(row, stage, lane)) & SR_MASK)


def seed_for(r, row, stage, lane):
    """The seed that gives random value r at one (row, stage, lane)."""
    return sr_unmix(r) ^ sr_position(row, stage, lane)


def _softfloat_flags():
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


def _dp_flush(bits, exp_bits, frac_bits):
    """Zero of the same sign for a denormal, else the value unchanged."""
    exp = (bits >> frac_bits) & ((1 << exp_bits) - 1)
    frac = bits & ((1 << frac_bits) - 1)
    if exp == 0 and frac != 0:
        return bits & (1 << (exp_bits + frac_bits))
    return bits


def dp_stage(fmt, a_bits, b_bits, c_bits, in_flush=False, out_flush=False):
    """One DP stage, fma(a, b, c) in binary64 or binary32 (low half).

    The denormal modes act around the fused operation: input flush reads
    denormal operands as zero of the same sign, and output flush writes a
    result that is denormal after rounding as zero with underflow and inexact.
    """
    if fmt == FMT_FP64:
        exp_bits, frac_bits, mask = 11, 52, (1 << 64) - 1
    else:
        exp_bits, frac_bits, mask = 8, 23, MASK32
    a_bits, b_bits, c_bits = a_bits & mask, b_bits & mask, c_bits & mask
    if in_flush:
        a_bits = _dp_flush(a_bits, exp_bits, frac_bits)
        b_bits = _dp_flush(b_bits, exp_bits, frac_bits)
        c_bits = _dp_flush(c_bits, exp_bits, frac_bits)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    if fmt == FMT_FP64:
        result = sf.f64_mul_add(
            sf.Float64.from_bytes(a_bits.to_bytes(8, "big")),
            sf.Float64.from_bytes(b_bits.to_bytes(8, "big")),
            sf.Float64.from_bytes(c_bits.to_bytes(8, "big")),
        )
    else:
        result = sf.f32_mul_add(
            sf.Float32.from_bytes(a_bits.to_bytes(4, "big")),
            sf.Float32.from_bytes(b_bits.to_bytes(4, "big")),
            sf.Float32.from_bytes(c_bits.to_bytes(4, "big")),
        )
    bits = int.from_bytes(result.to_bytes(), "big")
    flags = _softfloat_flags()
    if out_flush and _dp_flush(bits, exp_bits, frac_bits) != bits:
        bits = _dp_flush(bits, exp_bits, frac_bits)
        flags |= FLAG_UF | FLAG_NX
    return (bits, flags)
