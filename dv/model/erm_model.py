"""Transaction-level reference model of one Ermine-DPAS instruction stream."""

import erm_fp as fp

VARIANT_LP = 0
VARIANT_DP = 1

# Command word fields
CMD_RSVD_MASK_LP = 0xFFFFFF0000000080
CMD_RSVD_MASK_DP = 0xFFFFFFFFFF00A080
CMD_INFLUSH_BIT = 8
CMD_OUTFLUSH_BIT = 9
CMD_ASIGNED_BIT = 10
CMD_BSIGNED_BIT = 11
CMD_CZERO_BIT = 12
CMD_SR_BIT = 13
CMD_BT_BIT = 14
CMD_MX_BIT = 15
CMD_TAG_LSB = 16
CMD_SEED_LSB = 24
CMD_SEED_W = 16

# Result TUSER fields
RU_POISON_BIT = 0
RU_FLAGS_LSB = 1
RU_ROW_LSB = 5
RU_TAG_LSB = 8

# PROTO_STATUS bits
PE_ILLEGAL = 0
PE_SHORT = {"a": 1, "b": 4, "c": 7}
PE_LONG = {"a": 2, "b": 5, "c": 8}
PE_STRAY = {"a": 3, "b": 6, "c": 9}

STAGES = 8
SLOTS = 10

# CONFIG register fields
CONFIG_VARIANT_LSB = 0
CONFIG_LANES_LSB = 8
CONFIG_STAGES_LSB = 16
CONFIG_SLOTS_LSB = 24
CONFIG_SR_BIT = 28
CONFIG_INT4_BIT = 29
CONFIG_BT_BIT = 30
CONFIG_MX_BIT = 31

# Block scales on the operand TUSER
A_USER_W = 16
B_USER_W = 32
SCALE_W = 8
SCALE_GROUP_STAGES = 4


class Geometry:
    """Build parameters that shape the beats."""

    def __init__(self, variant=VARIANT_LP, lanes=None, stages=STAGES):
        self.variant = variant
        self.lanes = lanes if lanes is not None else (16 if variant == VARIANT_LP else 4)
        self.stages = stages
        self.lane_w = 32 if variant == VARIANT_LP else 64
        self.a_w = 256 if variant == VARIANT_LP else 512
        self.c_w = 512 if variant == VARIANT_LP else 256
        self.b_beats = 8 if variant == VARIANT_LP else 4
        self.formats = fp.LP_BUILD_FORMATS if variant == VARIANT_LP else fp.DP_BUILD_FORMATS
        self.rsvd_mask = CMD_RSVD_MASK_LP if variant == VARIANT_LP else CMD_RSVD_MASK_DP
        self.has_sr = variant == VARIANT_LP
        self.has_int4 = variant == VARIANT_LP
        self.has_bt = True
        self.has_mx = variant == VARIANT_LP

    def config(self):
        """Value of the CONFIG register."""
        word = self.variant << CONFIG_VARIANT_LSB
        word |= self.lanes << CONFIG_LANES_LSB
        word |= self.stages << CONFIG_STAGES_LSB
        word |= SLOTS << CONFIG_SLOTS_LSB
        word |= int(self.has_sr) << CONFIG_SR_BIT
        word |= int(self.has_int4) << CONFIG_INT4_BIT
        word |= int(self.has_bt) << CONFIG_BT_BIT
        word |= int(self.has_mx) << CONFIG_MX_BIT
        return word


class Command:
    """Decoded command word."""

    def __init__(self, word, geometry):
        self.word = word
        self.fmt = word & 0xF
        self.rep = (word >> 4) & 0x7
        self.rows = self.rep + 1
        self.in_flush = (word >> CMD_INFLUSH_BIT) & 1
        self.out_flush = (word >> CMD_OUTFLUSH_BIT) & 1
        self.a_signed = (word >> CMD_ASIGNED_BIT) & 1
        self.b_signed = (word >> CMD_BSIGNED_BIT) & 1
        self.c_zero = (word >> CMD_CZERO_BIT) & 1
        self.tag = (word >> CMD_TAG_LSB) & 0xFF
        self.bt = (word >> CMD_BT_BIT) & 1

        # In the DP build these bits are reserved, so a legal command has them clear
        self.sr = (word >> CMD_SR_BIT) & 1
        self.seed = (word >> CMD_SEED_LSB) & ((1 << CMD_SEED_W) - 1)
        self.mx = (word >> CMD_MX_BIT) & 1

        self.illegal = bool(word & geometry.rsvd_mask) or self.fmt not in geometry.formats
        self.illegal |= bool(self.mx) and self.fmt not in fp.MX_FORMATS

    def beats(self, port, geometry):
        """Beat count of one operand packet, or 0 when none is sent."""
        if port == "b":
            return geometry.b_beats
        if port == "c" and self.c_zero:
            return 0
        return self.rows


def encode_command(fmt, rows, tag, in_flush=0, out_flush=0, a_signed=0, b_signed=0, c_zero=0, extra=0, sr=0, seed=0, bt=0, mx=0):
    word = (fmt & 0xF) | ((rows - 1) << 4)
    word |= in_flush << CMD_INFLUSH_BIT
    word |= out_flush << CMD_OUTFLUSH_BIT
    word |= a_signed << CMD_ASIGNED_BIT
    word |= b_signed << CMD_BSIGNED_BIT
    word |= c_zero << CMD_CZERO_BIT
    word |= sr << CMD_SR_BIT
    word |= bt << CMD_BT_BIT
    word |= mx << CMD_MX_BIT
    word |= (tag & 0xFF) << CMD_TAG_LSB
    word |= (seed & ((1 << CMD_SEED_W) - 1)) << CMD_SEED_LSB
    return word | extra


class Beat:
    __slots__ = ("tlast", "tid", "data", "user")

    def __init__(self, tlast, tid, data, user=0):
        self.tlast = tlast
        self.tid = tid
        self.data = data
        self.user = user


def split_packets(beats):
    """Group a port's beats into packets ending on TLAST."""
    packets = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat.tlast:
            packets.append(current)
            current = []
    return packets, current


class PortFramer:
    """Operand port framing: strays, short and long packets."""

    def __init__(self, port, beats):
        self.port = port
        self.packets, self.tail = split_packets(beats)
        self.next = 0
        self.events = 0
        self.log = []

    def take(self, tag, count):
        """Beats of the packet for a slot with this tag, and whether it was bad.
        A short packet is padded with None."""
        while True:
            if self.next >= len(self.packets):
                raise ValueError(f"port {self.port}: no packet left for tag {tag:02x}")
            packet = self.packets[self.next]
            self.next += 1
            if packet[0].tid == tag:
                break
            self.events |= 1 << PE_STRAY[self.port]
            self.log.append(f"{self.port} stray tid {packet[0].tid:02x} for tag {tag:02x}")
        rows = list(packet[:count])
        bad = False
        if len(packet) < count:
            self.events |= 1 << PE_SHORT[self.port]
            self.log.append(f"{self.port} short {len(packet)} of {count} for tag {tag:02x}")
            rows += [None] * (count - len(packet))
            bad = True
        elif len(packet) > count:
            self.events |= 1 << PE_LONG[self.port]
            self.log.append(f"{self.port} long {len(packet)} of {count} for tag {tag:02x}")
            bad = True
        return rows, bad

    def leftover(self):
        return len(self.packets) - self.next + (1 if self.tail else 0)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def b_value(geometry, bt, b_beats, stage, lane):
    """Dword (LP) or value (DP) of one stage and lane in the B packet data,
    stage-major or, with bt, lane-major."""
    width = geometry.lane_w
    if geometry.variant == VARIANT_LP:
        if bt:
            return field(b_beats[lane // 2], 8 * (lane % 2) + stage, width)
        return field(b_beats[stage], lane, width)
    if bt:
        return field(b_beats[lane], stage, width)
    return field(b_beats[stage // 2], lane + 4 * (stage % 2), width)


def b_store(geometry, bt, b_beats):
    """Held B store written by a B packet, as store[stage][lane]. The fields of
    lanes and stages the build lacks are dropped."""
    return [[b_value(geometry, bt, b_beats, stage, lane) for lane in range(geometry.lanes)] for stage in range(geometry.stages)]


def b_packet(geometry, bt, store):
    """Beat data of a B packet that writes store[stage][lane], in either
    layout. Fields of missing lanes and stages are zero."""
    beats = [0] * geometry.b_beats
    width = geometry.lane_w
    per_beat = 512 // width
    for stage, values in enumerate(store):
        for lane, value in enumerate(values):
            if geometry.variant == VARIANT_LP:
                beat, index = (lane // 2, 8 * (lane % 2) + stage) if bt else (stage, lane)
            else:
                beat, index = (lane, stage) if bt else (stage // 2, lane + 4 * (stage % 2))
            assert index < per_beat
            beats[beat] |= (value & ((1 << width) - 1)) << (index * width)
    return beats


def a_scale(a_user, stage):
    return field(a_user, stage // SCALE_GROUP_STAGES, SCALE_W)


def b_scale(b_users, stage, lane):
    """XB of a lane for the stage's block, from the TUSER of beat lane / 2 in
    both layouts."""
    return field(b_users[lane // 2], 2 * (lane % 2) + stage // SCALE_GROUP_STAGES, SCALE_W)


def a_user_word(scales):
    """A TUSER of a row from its scales per block."""
    return sum((scale & 0xFF) << (SCALE_W * group) for group, scale in enumerate(scales))


def b_user_words(scales, beats=8):
    """B TUSER of every beat from scales[lane][block], lanes beyond the list zero."""
    users = [0] * beats
    for lane, pair in enumerate(scales):
        for group, scale in enumerate(pair):
            users[lane // 2] |= (scale & 0xFF) << (SCALE_W * (2 * (lane % 2) + group))
    return users


def lp_row(cmd, geometry, a_row, b_beats, c_row, row=0, a_user=0, b_users=None):
    """One result row of the LP array: lane values and the row's flags.

    The row index within the instruction picks the random values of
    stochastic rounding, and with mx the TUSER words give the scales.
    """
    b_users = b_users or [0] * geometry.b_beats
    store = b_store(geometry, cmd.bt, b_beats)
    lanes = []
    flags = 0
    for lane in range(geometry.lanes):
        partial = 0 if cmd.c_zero else field(c_row, lane, 32)
        for stage in range(geometry.stages):
            r = fp.sr_random(cmd.seed, row, stage, lane) if cmd.sr else 0
            partial, stage_flags = fp.lp_stage(
                cmd.fmt,
                cmd.in_flush,
                cmd.out_flush,
                cmd.a_signed,
                cmd.b_signed,
                field(a_row, stage, 32),
                store[stage][lane],
                partial,
                sr=cmd.sr,
                r=r,
                mx=cmd.mx,
                xa=a_scale(a_user, stage),
                xb=b_scale(b_users, stage, lane),
            )
            flags |= stage_flags
        lanes.append(partial)
    return lanes, flags


def dp_row(cmd, geometry, a_row, b_beats, c_row, row=0, a_user=0, b_users=None):
    """One result row of the DP array (binary32 in the low half of a lane).
    The DP build has no block scales, so the TUSER words are ignored."""
    store = b_store(geometry, cmd.bt, b_beats)
    lanes = []
    flags = 0
    for lane in range(geometry.lanes):
        partial = 0 if cmd.c_zero else field(c_row, lane, 64)
        for stage in range(geometry.stages):
            partial, stage_flags = fp.dp_stage(
                cmd.fmt,
                field(a_row, stage, 64),
                store[stage][lane],
                partial,
                cmd.in_flush,
                cmd.out_flush,
            )
            flags |= stage_flags
        lanes.append(partial)
    return lanes, flags


class ResultBeat:
    """One result beat. flags are the row's own flags, before the OR over the
    rows of the instruction, and zero for a poisoned row."""

    __slots__ = ("tlast", "tuser", "data", "flags")

    def __init__(self, tlast, tuser, data, flags=0):
        self.tlast = tlast
        self.tuser = tuser
        self.data = data
        self.flags = flags


class Outcome:
    """Expected result of one instruction."""

    def __init__(self, cmd):
        self.cmd = cmd
        self.beats = []
        self.poisoned = False
        self.notes = []


def pack_lanes(values, width):
    word = 0
    for lane, value in enumerate(values):
        word |= value << (lane * width)
    return word


def run(words, a_beats, b_beats, c_beats, geometry=None):
    """Expected result beats of a command stream and its operand streams.

    Returns the per-instruction outcomes, the expected PROTO_STATUS bits, and
    the number of packets left unconsumed on each port.
    """
    geometry = geometry or Geometry()
    framers = {
        "a": PortFramer("a", a_beats),
        "b": PortFramer("b", b_beats),
        "c": PortFramer("c", c_beats),
    }
    row_func = lp_row if geometry.variant == VARIANT_LP else dp_row
    lane_w = geometry.lane_w
    outcomes = []
    proto = 0
    for word in words:
        cmd = Command(word, geometry)
        outcome = Outcome(cmd)
        operands = {}
        poison = cmd.illegal
        if cmd.illegal:
            proto |= 1 << PE_ILLEGAL
            outcome.notes.append("illegal command")

        # Operand packets
        for port in ("a", "b", "c"):
            count = cmd.beats(port, geometry)
            if count == 0:
                operands[port] = None
                continue
            before = len(framers[port].log)
            rows, bad = framers[port].take(cmd.tag, count)
            outcome.notes.extend(framers[port].log[before:])
            operands[port] = rows
            poison |= bad

        # Rows
        flags = 0
        for row in range(cmd.rows):
            row_flags = 0
            if poison:
                data = 0
                row_poison = 1
            else:
                c_row = None if cmd.c_zero else operands["c"][row].data
                a_beat = operands["a"][row]
                b_data = [beat.data for beat in operands["b"]]
                b_users = [beat.user for beat in operands["b"]]
                lanes, row_flags = row_func(cmd, geometry, a_beat.data, b_data, c_row, row, a_beat.user, b_users)
                data = pack_lanes(lanes, lane_w)
                flags |= row_flags
                row_poison = 0
            tuser = row_poison << RU_POISON_BIT
            tuser |= flags << RU_FLAGS_LSB
            tuser |= row << RU_ROW_LSB
            tuser |= cmd.tag << RU_TAG_LSB
            outcome.beats.append(ResultBeat(int(row == cmd.rows - 1), tuser, data, row_flags))
        outcome.poisoned = poison
        outcomes.append(outcome)

    for framer in framers.values():
        proto |= framer.events
    leftovers = {port: framer.leftover() for port, framer in framers.items()}
    return outcomes, proto, leftovers


# Design review cases of block scaling
class ReviewCase:
    """One-row instruction whose lanes all see the same stage operands.

    a and b hold the stage dwords, xa the two A scales and xb the two B scales
    of every lane. value and flags are the worked result of every lane and the
    row's flags, kept apart from the model so that the model can be checked.
    """

    def __init__(self, name, fmt, a, b, c, value, flags, xa=(127, 127), xb=(127, 127), in_flush=0, out_flush=0, mx=1):
        self.name = name
        self.fmt = fmt
        self.a = a
        self.b = b
        self.c = c
        self.value = value
        self.flags = flags
        self.xa = xa
        self.xb = xb
        self.in_flush = in_flush
        self.out_flush = out_flush
        self.mx = mx

    def command(self, tag, bt=0):
        return encode_command(self.fmt, 1, tag, in_flush=self.in_flush, out_flush=self.out_flush, bt=bt, mx=self.mx)

    def packets(self, tag, bt=0, geometry=None):
        """A, B and C beats of the case, B in the layout that bt selects."""
        geometry = geometry or Geometry()
        a_data = pack_lanes(self.a, 32)
        store = [[self.b[stage]] * geometry.lanes for stage in range(geometry.stages)]
        b_data = b_packet(Geometry(geometry.variant), bt, store)
        b_users = b_user_words([self.xb] * geometry.lanes)
        a_beats = [Beat(1, tag, a_data, a_user_word(self.xa))]
        b_beats = [Beat(int(j == len(b_data) - 1), tag, data, user) for j, (data, user) in enumerate(zip(b_data, b_users))]
        c_beats = [Beat(1, tag, pack_lanes([self.c] * geometry.lanes, 32))]
        return a_beats, b_beats, c_beats


def _stages(first, rest=0):
    return [first] + [rest] * (STAGES - 1)


def review_mx1():
    """Products that cancel exactly beside a partial far from them. Summed one
    product at a time, the partial or the products would end as sticky bits
    and leave the result inexact."""
    e2m1_36 = (0x00000077, 0x000000F7)
    e2m1_quarter = (0x00000011, 0x00000091)
    int8_big = (0x00007F7F, 0x0000817F)
    int8_small = (0x00000101, 0x0000FF01)
    return [
        ReviewCase("mx1_e2m1_36_tiny_c", fp.FMT_E2M1, _stages(e2m1_36[0]), _stages(e2m1_36[1]), 0x21800000, 0x21800000, 0),
        ReviewCase("mx1_e2m1_36_tiny_c_scaled", fp.FMT_E2M1, _stages(e2m1_36[0]), _stages(e2m1_36[1]), 0x21800000, 0x21800000, 0,
                   xa=(150, 127), xb=(140, 127)),
        ReviewCase("mx1_e2m1_quarter_huge_c", fp.FMT_E2M1, _stages(e2m1_quarter[0]), _stages(e2m1_quarter[1]), 0x5D800000, 0x5D800000, 0),
        ReviewCase("mx1_mxint8_big_tiny_c", fp.FMT_INT8, _stages(int8_big[0]), _stages(int8_big[1]), 0x21800000, 0x21800000, 0),
        ReviewCase("mx1_mxint8_small_huge_c", fp.FMT_INT8, _stages(int8_small[0]), _stages(int8_small[1]), 0x5D800000, 0x5D800000, 0),
    ]


def review_mx2():
    """The sign of a zero product sum. Eight negative zero E2M1 products and a
    negative zero partial give -0 in every flush mode, and MXINT8 zero
    products are +0."""
    cases = []
    for in_flush in (0, 1):
        for out_flush in (0, 1):
            suffix = f"if{in_flush}_of{out_flush}"
            cases.append(ReviewCase(f"mx2_e2m1_neg_zeros_{suffix}", fp.FMT_E2M1, [0x88888888] * STAGES, [0x22222222] * STAGES,
                                    0x80000000, 0x80000000, 0, in_flush=in_flush, out_flush=out_flush))
    # One positive zero product turns the sum to +0
    cases.append(ReviewCase("mx2_e2m1_one_pos_zero", fp.FMT_E2M1, [0x88888880] * STAGES, [0x22222222] * STAGES,
                            0x80000000, 0x00000000, 0))
    # -0.5 times 0.5 is -0 after input flush, and eight products of -0.25 per stage without it
    cases.append(ReviewCase("mx2_e2m1_flushed_halves", fp.FMT_E2M1, [0x99999999] * STAGES, [0x11111111] * STAGES,
                            0x80000000, 0x80000000, 0, in_flush=1))
    cases.append(ReviewCase("mx2_e2m1_kept_halves", fp.FMT_E2M1, [0x99999999] * STAGES, [0x11111111] * STAGES,
                            0x80000000, 0xC1800000, 0))
    cases.append(ReviewCase("mx2_mxint8_zero_products", fp.FMT_INT8, [0x00000000] * STAGES, [0x80808080] * STAGES,
                            0x80000000, 0x00000000, 0))
    return cases


def review_mx4():
    """A scale of 255 acts as a quiet NaN operand, so invalid comes only from a
    signaling NaN or infinity times zero, as without scales."""
    inf_a = _stages(0x0000007C)
    return [
        ReviewCase("mx4_nan_scale_snan_c", fp.FMT_E5M2, _stages(0x3C3C3C3C), _stages(0x3C3C3C3C), 0x7FA00000,
                   fp.FP32_QNAN, fp.FLAG_NV, xa=(255, 127)),
        ReviewCase("mx4_nan_scale_inf_times_zero", fp.FMT_E5M2, inf_a, _stages(0x3C3C3C00), 0x3F800000,
                   fp.FP32_QNAN, fp.FLAG_NV, xb=(255, 127)),
        ReviewCase("mx4_nan_scale_inf_times_one", fp.FMT_E5M2, inf_a, _stages(0x3C3C3C3C), 0x3F800000,
                   fp.FP32_QNAN, 0, xb=(255, 127)),
        ReviewCase("mx4_nan_scale_snan_c_e2m1", fp.FMT_E2M1, _stages(0x22222222), _stages(0x22222222), 0xFF800001,
                   fp.FP32_QNAN, fp.FLAG_NV, xb=(255, 255)),
        ReviewCase("mx4_nan_scale_mxint8", fp.FMT_INT8, _stages(0x7F7F7F7F), _stages(0x81818181), 0x3F800000,
                   fp.FP32_QNAN, 0, xa=(127, 255)),
        ReviewCase("mx4_nan_scale_qnan_c", fp.FMT_E2M1, _stages(0x22222222), _stages(0x22222222), 0x7FC00001,
                   fp.FP32_QNAN, 0, xa=(127, 255)),
        ReviewCase("mx4_nan_scale_alone", fp.FMT_E2M1, _stages(0x22222222), _stages(0x22222222), 0x3F800000,
                   fp.FP32_QNAN, 0, xb=(127, 255)),
        ReviewCase("mx4_no_mx_ignores_255", fp.FMT_E2M1, _stages(0x22222222), _stages(0x22222222), 0x3F800000,
                   0x41100000, 0, xa=(255, 255), xb=(255, 255), mx=0),
    ]


REVIEW_CASES = {"mx1": review_mx1, "mx2": review_mx2, "mx4": review_mx4}


def review_stream(names=("mx1", "mx2", "mx4"), bt_both=True, geometry=None, first_tag=0x30):
    """Command words and A, B and C beats of the review cases, each case once
    stage-major and, with bt_both, once more lane-major."""
    geometry = geometry or Geometry()
    words = []
    streams = {"a": [], "b": [], "c": []}
    cases = []
    tag = first_tag
    for name in names:
        for case in REVIEW_CASES[name]():
            for bt in (0, 1) if bt_both else (0,):
                words.append(case.command(tag, bt))
                for port, beats in zip("abc", case.packets(tag, bt, geometry)):
                    streams[port].extend(beats)
                cases.append((case, bt))
                tag = (tag + 1) & 0xFF
    return words, streams, cases
