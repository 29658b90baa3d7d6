Ermine-DPAS design
==================

Ermine-DPAS keeps B stationary in an array of 8 stages by 16 lanes and streams
rows of A and C through it, one row per cycle, and the array never stalls.
Every row travels with a sideband that names it. A failed check marks the row
and sends a record to the checker, which restarts the instruction from its held
operands or poisons the row. The drain puts rows back into command order, waits
for the last verdict on each row and writes each beat with parity for the
receiver to check. The binary64 (DP) build differs only in the lane cell and
the port widths. Shared constants are in ``rtl/erm_dpas_defs.vh``, which each
module includes inside its body. The ports and registers are specified in
"Ermine-DPAS interface".

Units
-----

``erm_dpas`` holds the control part ``erm_ctl`` (instance ``u_ctl``) beside the
stage array (``g_stage[s].u_stage``). The two meet only at the ends of the
stage chain: the stage 0 inputs (sideband, A row and C row), the stage 7
outputs, the held B write, the detection records and the synchronized reset
``rst_n_sync``, which ``erm_ctl`` drives into the array.

==================  ==============================================================
Module              Contents
==================  ==============================================================
``erm_ctl``         Control part, with the reset synchronizer and the units below
``erm_seq``         Command queue, slots, credits, issue, segments, restart, retire
``erm_seq_slots``   Slot records and operand fill pointers
``erm_stage_buf``   Register slices, byte parity, framing, hold RAMs, B routing
``erm_chk``         Issue history, record filtering, restart and poison, error log
``erm_drain``       Arrival check, acceptance, result FIFO and port, credits, wait
``erm_apb_regs``    Registers, counters, error log, interrupt
``erm_stage``       One stage of all lanes, skew, sideband, banks, records
``erm_bhold``       Held B store of one stage and its two banks
``erm_cell_lp``     One LP lane of one stage (``erm_cell_dp`` for DP)
``erm_sr_lp``       Random value of stochastic rounding, in every LP cell
``erm_dot4_lp``     INT4 dot unit, in the LP multiplier beside the slices
``erm_mod3``        Residue tree (``erm_mod3_prefix_dp`` for every low part)
``erm_ram_1r1w``    RAM wrapper, flops or ASAP7 register-file macros
``erm_rst_sync``    Reset synchronizer
==================  ==============================================================

Signals carry the prefix of their unit: ``seq_``, ``slt_`` (slot records),
``sbuf_`` (staging), ``stg_``, ``chk_`` and ``drn_``. A register that holds a
row at a fixed cycle has that cycle as its suffix, so the sequencer's issue
registers end in ``_t0``, its sideband registers in ``_t1`` and ``_t2``, and a
cell register ending in ``_p1`` holds its row in step P1.

Cycle numbering
---------------

Timing counts from the issue cycle t0 of a row copy, in which the sequencer
presents the row's hold RAM address on ``seq_iss_*``. X is t0 + 2. M_LAT is 2
in LP and 3 in DP. Steps are numbered j = 0, 1 and so on from M0 (M0, M1, P0
to P3 in LP, and M0, M1, M2, P0 to P3 in DP).

===========  ===========  ==============================================================
LP           DP           Event
===========  ===========  ==============================================================
t0           t0           ``seq_iss_*`` valid, address at the hold RAMs, row enters h[0]
t0 + 1       t0 + 1       RAM read data registered
X            X            Sideband ``seq_sb`` and A beat at stage 0, step M0
X + 4s + j   X + 4s + j   Stage s, step j
X + 2        X + 3        C (or zero) at stage 0 as its incoming partial (P0)
X + 4s + 6   X + 4s + 7   Stage s output partial, which is stage s+1's P0
t0 + 34      t0 + 34      Stage 7 sideband at the drain (X + 32)
t0 + 36      t0 + 37      Stage 7 partial at the drain (arrival, A0)
t0 + 38      t0 + 39      Acceptance decision (A2)
t0 + 39      t0 + 40      Result beat on the port when the FIFO is bypassed
===========  ===========  ==============================================================

A record registered at the end of stage s, step j is seen by the checker in
cycle t0 + 3 + 4s + j. The issue history is a shift register whose entry h[d]
holds the row issued d cycles ago, so a record finds its row at the fixed tap
``ERM_REC_BASE`` + 4s + j. The drain uses taps 36 (arrival), 37 (the drain's
record) and 38 (acceptance) in LP, and one more each in DP. A DP stage has
seven steps, so its records are indexed s * 7 + j in ``stg_rec_det``. For
reduced ``STAGES`` the arrival tap is ``ERM_RD_LAT`` + 4(``STAGES`` - 1) +
M_LAT + L and the other two follow it.

Row sideband
------------

The sideband is 52 bits (``ERM_SB_*``). Its parity is checked at the input of
every stage in every cycle, whether or not a row or preload is present, and at
the drain. The preload mark is independent of the row fields. The DP build
drives ``sr``, ``seed`` and ``mx`` to zero.

==========  ======================================================  =====================
Bits        Field                                                   Meaning
==========  ======================================================  =====================
0           ``valid``                                               A row is present
7:1         ``slot`` 4:1, ``row`` 7:5                               Row identity
15:8        ``isn``                                                 Issued copies mod 256
23:16       ``fmt`` 19:16, ``in_flush`` 20, ``out_flush`` 21,       Command modes
            ``a_signed`` 22, ``b_signed`` 23
24          ``bsel``                                                B bank of the segment
26:25       ``first`` 25, ``last`` 26                               Ends of the instruction
32:27       ``pre_valid`` 27, ``pre_slot`` 31:28, ``pre_bank`` 32   Preload mark
49:33       ``sr`` 33, ``seed`` 49:34                               Stochastic rounding (LP)
50          ``mx``                                                  Block scaling (LP)
51          ``par``                                                 Even parity over 50:0
==========  ======================================================  =====================

Sequencer
---------

Commands enter a 4-entry queue. The key of each entry (``tag``, ``rep``,
``c_zero``) is voted with the control state, because it cannot be recovered
from the streams (an unexpected C packet looks like the next instruction's).
The other 52 bits sit in ``seq_cq_data_q`` under one parity bit
(``seq_cq_par_q``). The ten slots form a circular queue, allocated and retired
in order. A slot records the modes (with ``sr``, ``seed`` and ``mx`` in the LP
build), ``bt``, M, tag, C = 0 and a poison bit, set for an illegal command or a
command queue parity error. Such an error can only hit the modes, ``bt``,
``fmt`` or a reserved bit, so the slot still takes its packets by tag and beat
count and issues M poisoned rows. The decode depends on the build. The LP
build takes formats 0 to 7 and 10 and rejects ``mx`` with BF16, FP16 or INT4,
and the DP build takes formats 8 and 9 with or without ``bt``, while ``mx`` is
reserved there. ``seq_alloc_*`` announces the allocation to the drain and the
checker.

For each operand port the sequencer points at the oldest allocated slot that
lacks the operand (``seq_afill_*``, ``seq_bfill_*``, ``seq_cfill_*``, with the
beat count and tag), and the C pointer skips slots with C = 0. The B pointer
also gives ``bt`` of the slot it names (``seq_bfill_bt``), read from the voted
record without a register. The staging answers with ``sbuf_Xdone`` when the
packet is taken, or ``sbuf_Xbad`` when it was short or long, which sets the
slot poison bit.

An instruction issues when its slot holds A, B and C, it is the oldest
instruction not yet fully issued, and the drain shows at least M free credits
(``drn_cred_avail``). The credits are taken once, with the first row
(``seq_cred_take``, ``seq_cred_num`` = M), and never by a replay. The rows then
issue back to back, one per cycle, and each row copy gets the next ISN and the
slot poison bit (``seq_iss_poison``). Every row copy, a replayed one included,
takes its modes from the slot record, so ``mx`` reaches the sideband from the
record each time.

Rows issue in command order in segments. A segment is a run of consecutive rows
of one instruction, either the whole instruction or, after a restart, its rows
from the failing one on. Segments alternate between the two B banks (``bsel``).
A segment's preload mark enters stage 0 ``ERM_B_LOAD`` = 2 cycles before its
first row, so it is on ``seq_sb`` in the cycle the first row is on
``seq_iss_*``. Two rules keep the banks consistent:

* A preload into bank x is never earlier than the last row of the previous
  segment that used bank x (the same cycle is allowed).
* A normal segment starts at least max(rows of the previous segment,
  ``ERM_B_LOAD``) cycles after the previous segment's start.

A restart (``chk_restart_*``) arrives registered, in cycle R. The row presented
in R is dropped (the checker kills its history entry), and in R + 1 the restart
row is presented with the new segment's preload mark. A segment counts for
bank alternation from the cycle its preload mark is sent, even when a restart
cuts it before its first row. ``chk_restart_poison`` sets the poison bit of the
restart slot before its rows are reissued, and younger instructions that had
already issued issue again after it.

``drn_retire_*`` frees the oldest slot, and ``seq_idle`` is high with an empty
queue and no slot in use. ``seq_next_slot`` and ``seq_next_row`` give the issue
pointer to the checker and the drain. ``seq_next_valid`` (that row is not
issued yet) is low while a segment is open, while a row is on ``seq_iss_*``,
and when all ten slots are issued and the pointer has wrapped onto the oldest.

Sequencer control state
~~~~~~~~~~~~~~~~~~~~~~~

The control registers (``seq_ctl_a_q`` to ``seq_ctl_c_q``) and the slot records
(``slt_rec_a_q`` to ``slt_rec_c_q``) are kept in three copies. All three load
the next state computed from a bit-by-bit vote, so a flip in one copy is
outvoted at once and overwritten at the next edge. The staging, the checker and
the drain vote their control state the same way. A disagreement in either
group raises ``seq_vote_fix`` for one cycle in the next cycle, however many
bits differ. ``seq_state_err`` reports only a command queue parity error.

=================  ===========================================================================
Protection         Registers
=================  ===========================================================================
Three copies       Command queue keys, pointers and count, slot head, tail, count and in-use
                   bits, operand fill pointers, ``seq_alloc_*``, issue pointer, spacing
                   counter, bank bit, ISN counter, ``seq_iss_*``, ``seq_cred_*``, slot records
                   (modes, ``sr``, ``seed`` and ``mx`` in LP, ``bt``, M, tag, C = 0, poison,
                   operand done and credit bits)
Parity             ``seq_cq_data_q``, ``seq_cq_par_q``, the slot is poisoned
Sideband parity    ``seq_iss_mode_t0`` (with ``sr``, ``seed`` and ``mx`` in LP), ``seq_sb_t1``,
                   ``seq_sb_t2``, checked at stage 0
None               ``seq_up_q`` (a flip lowers ``s_cmd_ready`` for one cycle), and
                   ``seq_illegal_evt_q``, ``seq_state_err_q``, ``seq_vote_fix_q`` (a flip
                   loses or adds one report and changes no row)
=================  ===========================================================================

Operand staging
---------------

Each port frames a beat in the cycle it takes it and holds it for one cycle in
a one-entry register slice, from which it is written. Byte parity is made at
the port input (bit k over data bits 8k+7:8k, as for every byte parity in the
block) and travels with the data to stage 0. A stray first beat is reported on
``sbuf_pe_evt``, and a short or long packet ends the operand with
``sbuf_Xbad``. A matching packet is written to the hold RAM at address
slot * 8 + row (A, C) or passed to the held B stores with the slot and beat
number (B). In the LP build the A TUSER scales and their two parity bits are
written into the A row beside the data, so an A row is 306 bits, and the B
TUSER scales with their four parity bits go with the B write
(``sbuf_bwr_scale``, ``sbuf_bwr_spar``). The DP build stores no scales.

``sbuf_Xdone`` rises in the cycle of the TLAST handshake and the pointer has
moved by the next cycle, so the port takes the next slot's beat without a
bubble. The slice therefore records the slot with the beat, and for B it drives
the held B write ``sbuf_bwr_*`` to all stages one cycle after the beat is
taken. The B layout is recorded the same way. ``bt`` is read from the slot
record through the fill pointer when the beat is taken and kept in the slice's
voted address beside the slot and beat, because by the time the last beat is
written the pointer already names the next packet, whose layout may differ.
For example, when a lane-major packet for slot 3 is followed at once by a
stage-major packet for slot 4, beat 7 of slot 3 is written with ``bt`` set in
the cycle that beat 0 of slot 4 is taken with ``bt`` clear.

A slot's first row issues no earlier than two cycles after its last done
pulse, so the row is in the RAM before it is read (``a_a_issue_unwritten`` and
its C twin).

The A and C hold RAMs hold 80 rows with byte parity. The A row is read at t0.
The C row is read with the same address M_LAT cycles later, so only the
address, the C = 0 bit and a valid bit are delayed, and its data (or zero with
good parity for C = 0) reaches stage 0 at X + M_LAT. The late read is safe
because a slot is never refilled before it retires.

The staging control registers are voted by ``erm_stage_buf_vote``, and a
disagreement raises ``sbuf_vote_fix`` in the next cycle. Parity would not do
here, because a flipped slot, beat or write bit moves good data with good
parity to the wrong place, which for B is a stage or slot that the bank tag
cannot see.

=================  ===========================================================================
Protection         Registers
=================  ===========================================================================
Three copies       Framing state and beat count of each port (``u_frame.u_vote``), write bit,
                   slot and beat of each slice (``u_skid.u_vote``), read pipeline
                   (``u_rd_vote``), out-of-reset flag (``u_run_vote``). The B slice's
                   address also holds ``bt``
Byte parity        Slice data and parity, A and C rows read from the RAMs, checked at stage 0
                   (types 1, 2 and 4)
None               ``sbuf_pe_q``, ``sbuf_vote_fix_q`` (a flip adds or drops one report)
=================  ===========================================================================

Held B and banks
----------------

Every stage has a held B store with one entry per slot and two banks. An LP
entry is 16 lanes of 32 bits plus byte parity, kept as two half-lane flop
arrays of 2,880 bits each. B beat s is written to stage s (in DP beat b goes to
stages 2b and 2b+1). When a preload mark is at the stage's M0, the entry of
``pre_slot`` is read and registered in that cycle and written into bank
``pre_bank`` at the end of the next, with the slot number and its parity as
the bank tag. A row at M0 uses bank ``bsel``, and the stage compares the bank
tag with the row's slot. A mismatch or tag parity error is a ``BTAG`` detection
(type 3), so a lost or misdirected preload is always seen.

Each lane of a store entry has its own write enable and a two-way source
select, driven from the voted ``bt``, slot and beat of the B write. Without
``bt``, beat s writes every lane of stage s from bits ``32l+31:32l``. With
``bt``, beat j writes lanes 2j and 2j+1 of every stage from bits
``256h+32s+31:256h+32s`` (DP: lane j of every stage from bits ``64s+63:64s``).
Byte parity moves with its data. The B scales do not depend on the layout.
Beat j writes the scale byte of lanes 2j and 2j+1 for the stage's block into
every stage, with one parity bit each, so an LP entry holds 8 scale bits and a
parity bit per lane (a half-lane array grows to 3,600 bits). The preload copies
the scales into the bank beside the data under the same tag.

The scales sit above the data and its parity in an A row and in each half-lane
entry of the LP build. Lane i of a half-lane entry is lane i of the lower half
or lane 8 + i of the upper one.

================  =========  ======================================================
Storage (LP)      Bits       Contents
================  =========  ======================================================
A row             255:0      A data, the dword of stage s at bits ``32s+31:32s``
A row             271:256    A scales, group g at bits ``256+8g+7:256+8g``
A row             303:272    Byte parity of the data
A row             305:304    Parity of the scales, bit 304 + g for group g
Half-lane entry   255:0      Dword of lane i at bits ``32i+31:32i``
Half-lane entry   287:256    Byte parity, lane i at bits ``256+4i+3:256+4i``
Half-lane entry   351:288    Scale of lane i for the stage's block at ``288+8i+7:288+8i``
Half-lane entry   359:352    Scale parity, lane i at bit 352 + i
================  =========  ======================================================

In the DP build an A row is the 512 data bits and their 64 parity bits, and a
half-lane entry of two lanes is 128 data bits and their 16 parity bits.

A lane-major packet fills the entry of every stage only with its last beat, and
stage 0 preloads first. The sequencer issues a slot's first row no earlier than
two cycles after its last B done pulse, and the preload mark runs
``ERM_B_LOAD`` cycles ahead of the row, so stage 0 reads the entry at least one
cycle after the last write. The bound checker of the held B store asserts that
no preload reads an entry in the cycle it is written, and that no later beat of
the packet that fills the entry writes it after a preload has read it. A new
packet for the slot starts at beat 0 again.

Stage
-----

A stage takes the sideband and the A beat at M0 and passes both to the next
stage four cycles later through its skew registers, which keep the byte parity.
It takes the incoming partial at P0 and registers its output at the end of P3.
Check types are numbered as in the error log.

====  ==========================================================  ================================
Step  Work (LP)                                                   Checks (type)
====  ==========================================================  ================================
M0    Bank select, unpack of A and B, Booth encoding, partial     A (1) and B (2) parity, bank tag
      products, first compressor levels, INT4 products            (3), sideband parity (5)
M1    Remaining compressor levels, carry-save product             Side parity (7)
P0    Unpack of the partial, product resolve, exponents, largest  Partial (4) and flags (11) parity,
      exponent                                                    multiplier and dot residue (6),
                                                                  side (7)
P1    Alignment with sticky, first two rounds of H                Product residue, side parity (7)
P2    Carry-save adder tree, carry-propagate add, leading zeros,  Term residue, side parity (7),
      last two rounds of H                                        hash parity (7)
P3    Normalize, round (nearest even or stochastic), flush,       Magnitude residue and parity (8),
      flags, pack, parity                                         rounding residue and random value
                                                                  parity (9), control (10)
====  ==========================================================  ================================

The stage keeps one pipeline of the sideband's control fields for M0 to P3
under parity and drives each step's control (valid, format, modes and ``mx``
from sideband bit 50, ten bits in all) to all lanes as ``cell_ctl_*``. The DP
cell ignores ``mx``. Step registers load only when the step holds a valid row,
and the idle multiplier slices of 16-bit formats are held.

In the LP build the row's two A scale bytes travel beside the A beat in skew
registers of their own (``stg_ascale_skew_q``, ``stg_aspar_skew_q``), each byte
with its parity bit, and load under the same valid bits. A stage carries a byte
only while a later stage reads it. Stages 3 to 6 pass byte 1 alone and stage 7
passes neither, and a dropped byte leaves as zero with good parity. At M0 every
cell of stage s gets A scale byte s / 4 (``cell_ascale_m0``, ``cell_aspar_m0``)
and the B scale of its own lane from the bank that the row selects
(``cell_bscale_m0``, ``cell_bspar_m0``). The stage checks no scale itself. The
cells check both parity bits on ``mx`` rows and report them as A (1) and B (2)
parity, so a scale flip on a row without ``mx`` has no effect. The DP build has
no scale registers and its cells take no scales.

Each cell returns a vector of check types per step. The stage ORs every check
of a row into the row's ``failed`` bit, which travels with the partial, and
registers one record per step (detected, the lowest failing lane, and the
lowest check type in that lane, lane 0 for sideband parity), also in a step
without a valid row. The partial between stages is the packed lane values with
byte parity, the row's flags (OR over the lanes and earlier stages) and
``failed``, with one parity bit over flags and ``failed``. The lane flags are
ORed in without a valid gate, so a bubble carries stale flags that nothing
reads. A gate flop would be one place where a single flip drops a row's flags
with every parity still good.

Failed bits and records
~~~~~~~~~~~~~~~~~~~~~~~

The record is what acts on a failing row. The checker kills or poisons the live
row at the record's tap whatever its failed bit says, and the drain accepts a
failed row only when its history entry is poisoned. A record's stage and step
are its position in ``stg_rec_det``, so no stage register can move it to
another row or stage.

Without a fault every check is quiet, so one flip can only set a failed bit or
a record bit. A failed bit without a record must be avoided, because the drain
would refuse the row and nothing would restart it. The failed bits of P0 to P3
travel under the flags parity. The multiplier steps keep theirs twice in
``stg_fail_m_q``, as failed (bit 0) and complement (bit 1). At P0 the row's
failed bit comes from the first and the flags parity from the second, so a flip
in either copy is a flags parity error at the next stage or the drain.

==================  ======================================  =====================================
Registers           Single flip                             Flip beside an earlier fault
==================  ======================================  =====================================
``stg_fail_m_q``    Flags parity (11) downstream, replay    The earlier record still restarts or
                                                            poisons the row
``stg_pfailed_q``   Flags parity (11), replay               Flags parity (11), replay
``stg_pflags_q``    Flags parity (11), replay               Flags parity (11), replay
``stg_pfpar_q``     Flags parity (11), replay               Flags parity (11), replay
``stg_rec_det_q``   Replay of the live row at the tap,      Lost record, the drain makes it
                    poison if its slot was replayed,        (type 12)
                    nothing without a live row
``stg_rec_lane_q``  No effect                               Wrong lane in the error log
``stg_rec_type_q``  No effect                               Wrong type in the error log
==================  ======================================  =====================================

Arithmetic
----------

LP arithmetic
~~~~~~~~~~~~~

An LP stage computes, per lane, the fused sum of n exact products and the
incoming FP32 partial c, rounded once to FP32 with round to nearest even::

    p(s) = round( a0*b0 + ... + a(n-1)*b(n-1) + c )

Element formats follow IEEE 754 (BF16, FP16, FP32) and ml-dtypes
(``float8_e4m3fn``, ``float8_e5m2``), with F = 7, 10, 23, 3 and 2 fraction
bits. E4M3 (bias 7) has no infinity. S.1111.111 is its only NaN and is quiet,
and exponent 1111 is otherwise normal (max 448). In the other formats a NaN is
signaling when its top fraction bit is zero.

Addends. A finite element has significand m = 2^F + fraction and exponent e =
biased exponent when normal, and m = fraction, e = 1 when denormal. With
``in_flush`` a denormal element, c included, is read as zero of the same sign.
Product k has sign sa xor sb, significand ma*mb (exact, 2F+2 bits) and field
top T = ea + eb - 2*bias + 2. The partial c has significand mc (24 bits) and T
= ec - 126. Every addend is below 2^T, and one with a zero significand is a
zero addend.

Window. With E the largest T over the non-zero addends, every non-zero addend
is scaled to units of 2^(E-48), a window of ``ERM_LP_WIN`` = 48 bits. The
scaled magnitude v is truncated to t = floor(v), the addend's sticky bit s is
set when v is not an integer, and it enters the sum as t OR s (the sticky bit
ORed into bit 0). The signed sum S' of the n+1 terms is exact (``ERM_LP_SUM_W``
= 52 bits).

Rounding. S' * 2^(E-48) is rounded to FP32 with unbounded exponent range first.
Tininess is detected before rounding (below 2^-126), and a tiny value is
rounded on the denormal grid of 2^-149. Inexact is raised when rounding drops a
non-zero bit or any addend's sticky bit is set, and underflow when the value is
tiny and inexact. With ``out_flush`` a result that is denormal after rounding
is written as zero of the same sign, with underflow and inexact. A zero S'
gives -0 only when every addend is a zero addend and every one is negative (a
product takes the sign sa xor sb), and +0 otherwise, and raises no underflow.

Special values are handled ahead of the finite path:

* Any NaN among the used elements of A and B and c gives the canonical NaN
  0x7FC00000, invalid if one of them is signaling.
* An infinity times a zero (zero after input flush included) is invalid and
  gives the canonical NaN, even when a quiet NaN is also present.
* Otherwise infinite addends (infinity times a finite non-zero value, or an
  infinite c) give that infinity. Infinities of both signs give the canonical
  NaN, invalid unless a NaN is present.
* No other flag is raised with a NaN or infinite result.

INT8 and INT4. Elements are sign or zero extended by ``a_signed`` and
``b_signed``, and the result is (c + sum of exact products) modulo 2^32 as an
INT32 pattern. A dword holds four INT8 elements or eight INT4 elements (element
i in bits ``4i+3:4i``), so an INT4 stage is a DP8.5. Both raise no flags and
ignore the denormal modes and ``sr``. INT8 with ``mx`` is MXINT8, a floating
format with an FP32 result (section "Block scaling").

Stochastic rounding
~~~~~~~~~~~~~~~~~~~

With ``sr`` set, an LP stage of a floating format rounds S' * 2^(E-48) to FP32
by the rule below instead of to nearest even. Everything before the rounding is
unchanged, and so are special values, exact zeros and their sign.

Take the rounding position as for round to nearest: with m the exponent of the
leading bit of abs(S') * 2^(E-48), the kept LSB has weight 2^q, q = max(m - 23,
-149). D is the 16 bits of abs(S') * 2^(E-48) directly below it::

    D = floor(abs(S') * 2^(E - 48 - q + 16)) mod 2^16

Bits that the window does not have are zero, so D = 0 whenever q is at or
below the window's LSB weight E - 48. D is taken from S' as the adder produces
it. An addend's sticky bit is bit 0 of its term, so it usually reaches D only
through the carries of the sum, and after a cancellation that leaves the
window's LSB within 16 bits of q it is a bit of D itself. Window bits below D
play no other part in the decision. The magnitude is
truncated at 2^q and one unit of 2^q is added when D + r >= 2^16, which is the
carry out of the 16-bit sum D + r (D > ~r). A carry out of the fraction moves
the exponent as usual.

Flags follow round to nearest. Inexact is raised when any bit below 2^q is
non-zero or any addend's sticky bit is set. Tininess is detected before
rounding. A result whose magnitude after rounding reaches 2^128 is infinity
with overflow and inexact, so a value at or above 2^128 before rounding always
is. With ``out_flush`` a result that is denormal after rounding is zero of the
same sign, with underflow and inexact.

For example, BF16 with A = (1.0, 0), B = (1.0, 0) and c = 1.0 gives E = 2,
S' = 2^47 and D = 0. It is exact, so no r rounds it up. With c = 1 + 2^-23 and
the product 2^-30, the sum lies 2^-7 of an ulp above the kept value, so D =
0x0200 and the row rounds up exactly when r >= 0xFE00.

The error bound becomes abs(R - S) < ulp(R) + (n + 1) * 2^(E - 48), with R and
S as for round to nearest.

Random value. Every (row, stage, lane) of an instruction has its own r, a fixed
function of the command's 16-bit ``seed`` and the position. With row r_i (0 to
7), stage s and lane l, the position is p = 64 * l + 8 * s + r_i (10 bits), and
with x0 = seed XOR p, four rounds with constants K = (0x9E37, 0x79B9, 0x7F4A,
0x7C15) give r = x4::

    y      = (x(i) + K(i)) mod 2^16
    x(i+1) = y XOR rotl(y, 3) XOR rotl(y, 10)

Each round is a bijection of 16-bit words, because the linear map 1 + x^3 +
x^10 has an odd number of terms and so is invertible for a word size of a
power of two. For a fixed position, r is therefore uniform over the seeds, and
the positions of one instruction get different values for any seed. A replayed
row gets the r of its first issue. Two instructions with the same seed get the
same values at the same positions.

INT4 dot unit
~~~~~~~~~~~~~

``erm_dot4_lp`` sits in ``erm_mul_lp`` beside the four slices. It extends the
eight A and B elements to 5 bits by ``a_signed`` and ``b_signed`` (an E2M1
element enters as 2v instead, section "Block scaling"), forms the
eight exact products in M0 and reduces them with a compressor tree over M0 and
M1 to one carry-save pair, registered for P0. The dot sum lies between -960
and 1,800, so the tree adds a bias of 2^12 and works on 12 bits with no carry
lost, and P0 turns the bias into 2^24 with constant bits. The tree is a Dadda
column compressor, because the row tree of the slices came out at about 2,800
cells against 2,036 for these short rows (``make synth-cell_lp``). For an INT4
row (and an E2M1 row) the slices are held
by their enables and slice 0's outputs to P0 (pair, residue and mismatch) come
from the dot unit instead, with (s + c) mod 2^24 equal to the dot sum as a
24-bit pattern, so the alignment step takes it as a single INT8-style product
at shift zero and the other three products as zero.

Its residue is formed in M0 from the element residues, sum over i of r(a_i) *
r(b_i) mod 3 (a signed element with its sign bit set is its unsigned value
minus 16, so its residue is the unsigned residue minus one), and
checked against the pair in P0 as a slice does (type 6). Every register of the
unit holds part of the sum (``dot_cut_m1``, ``dot_s_q``, ``dot_c_q``) or its
residue (``dot_res_m1``, ``dot_res_q``), so the P0 check covers them all and
the unit needs no parity bit. The tree drops no carry, so a flipped bit of the
cut or the pair moves the sum by a power of two, which is never 0 mod 3. A
flipped residue register fails the compare or holds the unused code 3.

Error bound. For a finite result R without output flush, with S the exact sum
of the addends after input flush and ulp(R) the FP32 ulp of R (2^-149 for
denormals and zero), abs(R - S) <= ulp(R)/2 + (n + 1) * 2^(E - 48). When all
addends fit in the window without a sticky bit, R is the correctly rounded sum.

Block scaling
~~~~~~~~~~~~~

Three element formats join the LP build, each as ml-dtypes defines it. None
has an infinity or a NaN.

==========  =======  ====  ====  ========  =================================
Format      ``fmt``  F     Bias  Max       Denormals
==========  =======  ====  ====  ========  =================================
E2M1        6        1     1     6         0.5
E2M3        7        3     1     7.5       multiples of 2^-3
E3M2        10       2     3     28        multiples of 2^-4
==========  =======  ====  ====  ========  =================================

E2M3 and E3M2 use the FP8 product path with the addend rules of section "LP
arithmetic" (significand, e, and T = ea + eb - 2*bias + 2), four products per
stage. E2M1 and MXINT8 (INT8 with ``mx``) are different. Their products share
one exponent, so a stage adds them exactly as integers and has only two
addends, the exact product sum and the partial:

* E2M1. Each element v is sent to the INT4 dot unit as the 5-bit signed integer
  2v (-12 to 12), after input flush reads 0.5 as zero. The sum P of the eight
  products of 2v values lies within +-1,152, so the product-sum addend has
  significand abs(P), field top T = ``ERM_MX_TOP_E2M1`` = 9 and value P * 2^-2.
* MXINT8. The four products of signed INT8 elements are summed into P (within
  +-2^16), and the addend has significand abs(P), T = ``ERM_MX_TOP_INT8`` = 5
  and value P * 2^-12.

With ``mx``, every product's field top (or the product-sum addend's) gains
XA + XB - 254, formed once per stage and lane when the scales are read. The
partial is not scaled. The window, sticky rule, rounding (nearest even or
stochastic), flags, output flush and overflow to infinity then apply unchanged
to the addends, so a stage whose products cancel exactly adds a zero addend
and no sticky bit. For example, E2M1 with A = 0x00000077 and B = 0x000000F7
has products +36 and -36 and P = 0, and with c = 2^-60 the result is exactly
2^-60 with inexact clear, where two separate addends would have left c as a
sticky bit below E = 6.

The product-sum addend is a negative zero only for E2M1 when every one of the
eight products is a negative zero (sa xor sb set and a zero element after input
flush). Unpack forms this bit from the codes. An MXINT8 zero product is +0, so
its zero sum is +0. A zero result then follows the rule of section "LP
arithmetic".

A scale of 255 in either operand of a stage acts as a quiet NaN operand of
every product of the stage, so the stage result is the canonical NaN. Invalid
follows the LP rules unchanged, which raise it for a signaling NaN among the
elements or the partial and for infinity times zero. With ``mx``, T spans about
-300 to +300, and every exponent field of the cell holds that range, so a scale
sum that overflows gives infinity with overflow and inexact, and one that puts
every product below the window leaves them as sticky bits.

The error bound of section "INT4 dot unit" holds with n = 1 for E2M1 and
MXINT8 and n = 4 for E2M3 and E3M2.

Scales reach the cell beside their data. The A scales ride the stage skew
registers with the A beat under one parity bit per byte, and stage s hands byte
s / 4 to its cells. The B scale of a lane comes from the bank that the row
selects. Both are checked against their parity at M0 on ``mx`` rows (types 1
and 2), and every later cell register that holds a scale, the scale sum, the
NaN-scale bit or an exponent that includes them has parity or residue, checked
in the step that reads it.

In the cell
^^^^^^^^^^^

Field tops travel through the cell as T + 512 in 10 bits. That holds every
scaled top (about -280 to +290) and leaves 0 free for a zero addend, which
stays below every real top. The adder and the rounder work out the FP32
exponent in 11-bit signed arithmetic from L = E - 384, so a top above the FP32
range takes the overflow path to infinity and one far below it takes the right
shift below the denormal grid, where every bit becomes sticky.

Unpack forms the scale sum XA + XB - 254 at M0 as a 10-bit two's complement
value (zero without ``mx``) and the NaN-scale bit. Both are registered to M1
and P0 under one parity bit (``cell_scale_par_m1``, ``cell_scale_par_p0``),
checked as type 7 in each of those steps. In P0 the sum is added to every
non-zero product top before the largest top is picked, so P1 to P3 only ever
see scaled tops and need nothing new. The NaN-scale bit joins the NaN summary
of the elements and the partial in P0.

E2M3 and E3M2 take the E4M3 and E5M2 paths through the slices and the window
(their products are 8 and 6 bits wide) with their own top offsets, and bits
7:6 of each byte are never read.

The exact sums come out of P0 in product slot 0. For E2M1 the dot unit turns
every code into 2v in M0 (-0.5 and 0.5 become 0 under input flush), and its
pair stands in for slice 0 as for INT4. For MXINT8 the four slices run as for
INT8 with signed elements, and P0 compresses the four pairs into one with four
levels of 3:2 counters. In both cases P0 adds P and P - 1 side by side and takes
abs(P) as P or ~(P - 1), which with the sign of P becomes the addend. A zero P
is found from the pair without the carry chain, because s + c is zero modulo
2^24 exactly when every bit of s XOR c equals the OR of the two bits one place
below. A zero P gives the slot top 0, so the partial alone sets E. P1 places
abs(P) at the window top (11 bits for E2M1, 17 for MXINT8) and shifts it like
any product.

For example, MXINT8 with A = 0x80808080 and B = 0x80808080 gives P = 65,536,
which needs all 17 bits, and with XA = XB = 127 the addend is 2^16 * 2^-12 =
16.

Scale registers
^^^^^^^^^^^^^^^

The table names every register that holds a scale or the ``bt`` bit, with
its protection and what a single flip ends as. Paths are below ``erm_dpas``,
with stage s, block g, half h and slot k.

==============================================================  ===================  ====================================
Registers                                                       Protection           Single flip
==============================================================  ===================  ====================================
A hold RAM row, bits 305:288 (``u_ctl``)                        Parity per byte      Poisoned, type 1, replay rereads it
``g_stage[s].u_bhold.g_half[h].g_slot[k].bh_entry_q``, scale    Parity per byte      Poisoned, type 2, replay rereads it
bytes and their parity bits
``g_stage[s].u_bhold.g_scale.bh_rd_scale_q``, ``bh_rd_spar_q``  Parity per byte      Replayed, type 2
and ``bh_bank0_scale_q``, ``bh_bank1_scale_q`` with their
``_spar_q``
``g_stage[s].u_stage.g_ascale.g_group[g].g_keep.``              Parity per byte      Replayed, type 1
``stg_ascale_skew_q`` and ``stg_aspar_skew_q``
``cell_scale_sum_m1``, ``cell_scale_nan_m1`` and their P0       One parity bit       Replayed, type 7
copies, in every LP cell
The ``bt`` bit of the B slice address in ``vote_a_q``,           Three voted copies   Outvoted, no change
``vote_b_q`` and ``vote_c_q`` of
``u_ctl.u_stage_buf.u_b_port.u_skid.u_vote``
==============================================================  ===================  ====================================

Scale parity is checked on ``mx`` rows only, because a row without ``mx``
never reads its scales, so a flip there changes nothing.

LP multiplier
~~~~~~~~~~~~~

``erm_mul_lp`` holds four signed 12x12 slices (``erm_mul_slice``), one per
significand pair, and slices 2 and 3 are held for 16-bit formats. A slice
Booth-encodes x in radix 4 at M0, builds six digit rows and a correction row
and reduces them with 3:2 counter rows to four registered rows. M1 reduces
these to a 25-bit carry-save pair for P0, which sums to exactly x * y + 2^24
with no carry lost, so the cell resolves the product from bits 23 to 0.

A mod-3 residue of the product travels beside the rows. At M0 the residues of x
and y are taken from the operand bits and multiplied mod 3. A signed operand's
sign bit weighs -2^11, so its residue is the unsigned residue minus one when
the sign is set. In P0 the sum and carry are reduced separately and added, and
because 2^24 is 1 mod 3 this must equal the registered residue plus one (for
example x = -3 and y = 5 give -15, residue 0, and a pair summing to 2^24 - 15,
residue 1). ``mul_res_p0`` holds slice k's residue in bits 2k+1:2k (a product
of -1 gives 2). Bit k of ``mul_res_err_p0`` is asserted when slice k's pair
disagrees or the register holds the unused code 3, and the cell masks these
bits with the row's valid and the slices in use, keeping bit 0 for an INT4 or
E2M1 row, where it carries the dot unit's check. The one carry the M1 counters
can drop, at bit 24, moves the sum by 2^24 - 2^25, which is 2 mod 3, so it is
detected like any single flip of the rows or the pair.

LP residue checks
~~~~~~~~~~~~~~~~~

A mod-3 residue travels with each product and sum of the LP cell, and the
other cell registers have parity bits. A register is checked in the step after
it is written, against a small predicted residue or parity register, and the
result goes combinationally into ``cell_chk_<step>``, so no step is added.

* Products (P1). r(P) = r(product) + P[23] for the resolved 24-bit product P,
  because the pattern's sign bit weighs 2^24 more than it should. Slot 0 of an
  E2M1 or MXINT8 row holds abs(P) instead, and its residue is the dot residue
  or the sum of the four slice residues, negated when P is negative.
* Alignment (P2). The window w = kept * 2^s + dropped gives r(kept) = (r(w) -
  r(dropped)) * 2^s, plus 1 when the sticky OR sets bit 0. The exact sums
  sit 37 (E2M1) or 31 (MXINT8) places up in the window, an odd distance, so
  their window residue is minus the residue of abs(P). A negative term is
  the one's complement over 52 bits, which negates the residue because 2^52 - 1
  is a multiple of 3.
* Adder (P3). The sum of r(term) - term[51] + carry over the five terms
  (``add_sum_res_p3``) must equal the residue of the magnitude, negated for a
  negative sum.
* Rounding (P3, type 9). The residue of the bits below the fraction field
  follows from the magnitude's residue through a mask of the shift distance,
  reduced separately for the left shift, the right shift and INT8 so that it
  does not wait for ``add_below_p3``. A NaN result has residue 1 below the sign
  bit, and an infinity, overflow, zero or flushed result has residue 0.

For example, window 1011_0110 (182, residue 2) shifted right by 3 keeps 1_0110
(22) and drops 110 (residue 0). The prediction (2 - 0) * 2 = 4 is 1, the
residue of 22. The lost bits set bit 0, so the term is 23, predicted 2.

Stochastic rounding (P2 and P3). The stage hands each cell ``sr``, ``seed`` and
the row index from its sideband skew register of step P1, which the next stage
or the drain checks under sideband parity. ``erm_sr_lp`` registers ``sr`` with
the word after two rounds of H and a parity bit over both, checked in P2 (type
7), and ``sr`` with r and a parity bit, checked in P3 (type 9) where the
rounding uses them. The stage and lane numbers enter as input ports tied to
constants, so one synthesized cell serves every position. No complement or
threshold of r is registered. The increment that the decision selects is part
of the rounding residue prediction, so a flip that spoils the packed result
after the select is a rounding residue error, while a flip of r or ``sr`` is a
parity error. The decision itself is combinational and, as for round to
nearest, no check sees a wrong one. The fault model has register upsets only.
The decision selects between the packed value and its increment, which are
formed side by side, rather than entering the incrementer as a carry in. In
``make synth-cell_lp`` the carry-in form had 40 to 75 ps more slack, but the
worst path of the cell is the rounding residue check in both forms and both
pass, so the select stays as planned.

Exponents, field tops, shift amounts, signs, sticky and special-value bits have
one parity bit per register group. The sign, zero flag, leading-zero count,
normal flag and left shift written by P2 are kept twice and compared instead,
to avoid an XOR tree behind the leading-zero count. No cell step follows the flags register, so
its parity is folded into byte parity 0 of the result, which the next stage or
the drain checks.

DP arithmetic
~~~~~~~~~~~~~

A DP stage computes p(s) = fma(a_s, b_s, p(s-1)) in binary64 or binary32 with
one rounding, bit for bit as SoftFloat's ``f64_mulAdd`` and ``f32_mulAdd``
(round to nearest even, tininess after rounding). Every NaN result is the
canonical quiet NaN (0x7FF8000000000000, or 0x7FC00000). Invalid is raised for
a signaling NaN operand and for an infinity times a zero, even when the addend
is a quiet NaN. ``in_flush`` (a, b and the partial) and ``out_flush`` act as in
LP. The stage adds its own checks at the same steps as in LP: bank tag (3) and
sideband parity (5) at M0, flags parity (11) at P0 and control parity (10) at
P3.

====  ==========================================================  ================================
Step  Work (DP)                                                   Cell checks (type)
====  ==========================================================  ================================
M0    Unpack, triple of B, Booth encoding, product exponent and   A (1) and B (2) parity
      classes
M1    Booth rows, first compressor levels                         Triple residue (6), side (7)
M2    Remaining compressor levels, carry out of the pair          Side parity (7)
P0    Unpack of the partial, alignment with sticky, special       Partial parity (4), multiplier
      cases, frame exponent                                       residue (6), side parity (7)
P1    3:2 row, 168-bit carry-select add, magnitude                Alignment residue, parity (7)
P2    Leading-zero count, normalize shift                         Adder residue, parity (8)
P3    Round, pack, flush, flags, result parity                    Rounding residue, parity (9)
====  ==========================================================  ================================

DP multiplier
~~~~~~~~~~~~~

``erm_mul_dp`` multiplies the 53-bit significands in M0 to M2. In M0
``erm_booth8_enc`` splits x into 18 radix-8 digits (a sign and a one-hot
magnitude of 1 to 4), registered with y and the triple 3y that the cell forms
in the same cycle (``erm_fma_dp_triple``). In M1 ``erm_booth8_pp`` selects 19
rows of 106 bits and ``erm_csa_tree`` compresses them to four registered rows.
M2 compresses those to the pair s and c and registers the carry out of s + c as
``mul_wrap_p0``. The rows are exact only modulo 2^106, so the product is s + c
- wrap * 2^106 (when s + c is 2^106 + P, the product is P).

The product residue is formed in M0 from the operands alone, so it never sees
the digits, the triple or the rows. In P0 one ``erm_mod3`` tree reduces the
212-bit word {c, s}, which gives r(s) + r(c) because 2^106 is 1 mod 3, and the
wrap bit is subtracted. ``mul_res_err_p0`` is asserted when this differs from
``mul_res_p0`` or on a parity error of the M1 or M2 registers, and
``mul_y3_err_m1`` when the registered triple is not a multiple of 3. Neither is
qualified by valid, so the cell gates both with the step valid.

The residue alone has these escape classes in the multiplier:

* A flip of bit k in ``mul_y_m1`` escapes when x is a multiple of 3.
* A flip in a digit register escapes when y is a multiple of 3.
* A flip of the 3y select always escapes.
* A flip in ``mul_cut_m2`` that pushes the row sum across 2^106 changes the
  product by 2^k - 2^106, a multiple of 3 for even k.

Parity closes them. ``mul_par_m1`` is made in M0 over the digits and y and
compared in M1, and ``mul_cut_par_m2`` is made over the rows in M1 and
compared in M2. Both are registered on to P0 and ORed into ``mul_res_err_p0``,
so they report as type 6.

DP residue checks
~~~~~~~~~~~~~~~~~

Each unit predicts the residue of the value it registers from the residue it
was given and a few side bits, and the next step compares it with the residue
of the register.

* Alignment (P1). The 164-bit addend frame holds floor(sig * 2^(111 - d)) for
  shift distance d with the sticky bit ORed into bit 0, so r(addend) = (r(sig)
  - r(lost)) * 2^(d - 111), plus 1 when the sticky bit sets a clear kept LSB.
  ``erm_mod3_prefix_dp`` forms the residue of every low part of the
  significand while d is computed, and the mask edge selects one.
* Adder (P2). The magnitude is 8P + A, 8P - A or A - 8P, so the prediction is
  2 r(P) + r(A), 2 r(P) - r(A) or r(A) - 2 r(P). The check also fails when any
  of the three top bits of the 168-bit magnitude is set, because a flip that
  clears a pair bit above a small product wraps the sum by 2^168, which keeps
  the residue.
* Normalize (P3). A left shift gives r(mag) * 2^s, and a right shift keeps (mag
  - lost) / 2^s with the lost bits of ``nrm_lost_p3``. The right shift
  saturates at 255 places. That only happens when the frame reference comes
  from the product and the partial is zero, and such a product lies below the
  binary64 round bit, so the saturated shift gives the same result, sticky bit
  and residue as the full distance.
* Round (P3). The significand is compared in three pieces split at frame bits
  112 and 141 (the binary64 and binary32 rounding positions), and the packed
  word adds w times the exponent field less the hidden bit plus the increment
  (w = 1 for binary64, 2 for binary32). A quiet NaN has residue 0 (binary64) or
  1 (binary32), an infinity 1 or 0, and a zero 0.

The side registers carry parity, and the sum sign is kept twice, once inverted
(``add_sign_inv_p2``) so that synthesis cannot merge the copies. Every check is
masked with the valid bit of its step. The result register and its byte parity,
with the flags parity folded into byte 0, are checked as the partial parity
(type 4) of the next stage or the drain.

Residue trees
~~~~~~~~~~~~~

Every mod-3 residue of both cells comes from ``erm_mod3``, which compresses
6-bit chunks to 4 bits with full adders before a tree of 2-bit mod-3 adders.
We start with full adders because the flow's ABC speed script collapses a plain
digit tree into wide sums of products. ``erm_mod3_prefix_dp`` gives the residue
of every low part of a vector from a Kogge-Stone scan in one-hot form.

Issue history and checker
-------------------------

The issue history (``chk_hist_q``) has ``ERM_HIST_DEPTH`` = 40 entries, and the
row at ``seq_iss_*`` enters h[0]. An entry holds valid, slot, row, ISN, a live
bit, a poison bit (from ``seq_iss_poison``) and parity over them. Because the
array never stalls, h[d] always names the row copy that a check point d cycles
after issue is looking at, without trusting any field that the row carried.

Every record is matched to its tap, and one whose entry is empty, dead or
already poisoned is ignored. This covers the stale rows of a misframed
instruction, which fail parity but leave poisoned anyway. Among the remaining
failing live rows of one cycle:

1. The restart candidate is the oldest row (the largest tap) whose slot has not
   been replayed. Live copies are always in command order.
2. Every failing live row older than the candidate is poisoned, and with no
   candidate every failing live row is.
3. On a restart every entry at the candidate's tap and younger is killed in the
   same cycle, the slot is marked replayed and ``chk_restart_*`` is
   registered. In the next cycle the entry entering h[0] is killed too, because
   the sequencer had already presented it.

Poisoning sets the entry's poison bit, raises ``chk_uncorr_evt`` and makes an
error log event with the row, stage, lane, type and the slot tag. The replayed
bits clear when the slot is allocated again.

A parity error in a history entry at any tap (type 14) leaves a row unnamed,
so the checker kills the whole history and restarts at the drain's expected row
(``drn_exp_*``), poisoned if that slot was already replayed. This restart is
registered one cycle later than a record restart, because the drain may accept
its expected row in the cycle of the error. When the drain waits for the very
row the sequencer will issue next (``seq_next_valid`` set, ``seq_next_slot``
and ``seq_next_row`` equal to ``drn_exp_*``, no restart registered), no copy is
in flight. The checker then only clears the history, the slot keeps its
replay, and the cycle counts as a repair on ``chk_state_fix``. The test is made
again in the cycle of the pending restart (``chk_pend_idle``), because the
drain may have accepted its last issued row in the cycle of the error. For
example, with eight-row instructions streaming, a flip at any tap while the
drain expects row 5 of slot 2 restarts slot 2 at row 5 two cycles later, and
that beat leaves 42 cycles after the flip.

A drain timeout (``drn_hol_err``) is handled the same way. The whole history is
killed in that cycle, and one cycle later the checker restarts at
``drn_exp_*``, which is already past the given-up row, or only clears the
history when that row is the sequencer's next one. The timeout is logged as
type 16 with the slot, row and tag of the given-up row (``drn_hol_slot``,
``drn_hol_row``), and so is a poisoned restart that follows it. The voted bit
``chk_pend_hol_q`` records which of the two started the pending restart.

The drain poisons a beat that fails the result FIFO parity and reports it with
its row, and the checker only logs it (type 13) and raises ``chk_uncorr_evt``.
A parity failure in the command queue or the drain's slot table poisons the
instruction where it is found and reaches the checker on ``ctl_state_err``,
logged as type 15. When several uncorrected events meet in one cycle the
checker logs the first in the order FIFO, control state, drain timeout,
history, oldest poisoned row, and its multi bit sets the log's overflow bit.

The checker's other registers (restart outputs, pending history restart,
replayed bits, error log fields, ``chk_uncorr_evt``) are voted in
``chk_ctl_a_q`` to ``chk_ctl_c_q``, because a lost or invented restart would
hang the drain on a killed row or rewind the sequencer to a wrong row. A
disagreement raises ``chk_state_fix`` for one cycle. ``seq_vote_fix``,
``sbuf_vote_fix``, ``drn_vote_fix`` and ``chk_state_fix`` are ORed into
``ctl_vote_fix`` of ``erm_apb_regs``, which counts a repair as corrected, so a
flip of one of them only loses or adds one count.

Drain
-----

At arrival (tap 36) the drain compares the stage 7 row with the history. It
registers a ``LOST`` record, which the checker handles like any other, when the
history holds a live row and the arriving sideband is invalid, fails parity or
names another slot, row or ISN, and also for a live, unpoisoned row that
arrives failed. In the second case the stage's record has normally acted on
the entry already, so the drain's record finds it dead or poisoned
(``chk_harr_poison``, the poison bit of the arrival tap) and is ignored.

At acceptance (tap 38) the row is written when the history entry is valid, live
and the drain's expected (slot, row), and either the row did not fail (its
``failed`` bit and the arrival check are clear) or the entry is poisoned.
Anything else is dropped. A row lost in flight after the replay of its slot
therefore still leaves as a poisoned beat in its place.

Accepted rows go to the 64-row result FIFO (data, byte parity and TUSER
fields), or straight to the output register when the FIFO is empty and the
register is free. Parity is checked at the FIFO read. The slot table keeps each
slot's M and tag from ``seq_alloc_*``, and the slot retires when its TLAST beat
is taken. Credits (64 at reset) are taken by ``seq_cred_take`` and returned one
per beat taken on the result port.

The slot table is walked twice, by the expected row at acceptance and by a
second pointer (``drn_ld_slot_q``, ``drn_ld_row_q``) as beats enter the output
register in the order they were taken. The second walk gives each beat its row,
tag and TLAST and names the slot to retire. The FIFO still stores these fields
under its parity, and the bound checker compares them with the walk for every
beat. A flip in a stored beat therefore poisons that beat only, and cannot cut
an instruction short, retire it twice or free another slot.

The FIFO holds the flags of each row alone (zero for a row poisoned at
acceptance). The instruction's flags are accumulated as beats enter the output
register, after the read or bypass check, so a beat poisoned there adds nothing
to later beats either. A poisoned row therefore changes the flags of a later
beat when no other row up to that beat raised the same flag. For example, when
row 1 of an eight-row instruction alone raises ``nv`` and leaves poisoned, beats
2 to 7, the retire and ``FLAGS`` carry no ``nv``.

The slot table (``drn_slot_tab``) holds every entry (last row and tag) three
times, each copy with a parity bit. A parity error in any copy, or any
difference between copies, poisons every row of the instruction accepted from
then on and raises ``drn_state_err`` for each (type 15). The entry is the vote
of the copies when every parity is good, and otherwise the first copy with
good parity, so the instruction still ends on its TLAST. For example, if bit 1
of the last row (3) of a four-row instruction flips after row 0 is accepted,
rows 1 to 3 leave poisoned and row 3 carries TLAST. Two flips in one entry are
covered, because the vote and the parity pick both return the entry as written
and the two walks agree, and three are not.

Result parity
~~~~~~~~~~~~~

The data byte parity enters the drain from stage 7 on ``drn_ppar_in`` (64 bits
in LP, 32 in DP) and passes the arrival registers and the FIFO to
``drn_out_dpar``. ``upar`` is made in the cycle of the FIFO read check or the
bypass check and kept in ``drn_out_upar``. Its row, tag and TLAST come early in
the cycle from the second walk, and only the poison and flag bits wait for the
read check and enter the parity tree last.

The retire never reads TLAST from the port. As a beat enters the output
register, its TLAST and slot are also loaded into the voted ``drn_ret_last``
and ``drn_ret_slot``. The retire is ``drn_out_valid`` and ``drn_ret_last`` with
``m_r_tready`` and names ``drn_ret_slot``. The vote sits on flops ahead of the
TREADY gate, so the retire still comes in the cycle the TLAST beat is taken.
For example, copy b of ``drn_ret_last`` set while row 2 of four waits is
outvoted, retires nothing and adds one to ``CNT_CORR``. These bits are voted
rather than put under ``upar`` because the receiver cannot see a wrong retire.

The output register drives the port from flops so that the receiver has the
whole cycle, and with the port ready a beat stays exactly one cycle in it.
``drn_out_dpar``, ``drn_out_upar`` and ``drn_out_meta`` have the asynchronous
reset and ``drn_out_data`` has none. Its poison and flag bits also drive
``drn_retire_poison`` and ``drn_retire_flags`` unvoted, with the effect on
``FLAGS`` and ``CNT_CORR`` given in the interface document, section "Fault
model".

Voted drain state
~~~~~~~~~~~~~~~~~

The drain's control registers are voted in ``drn_ctl_a_q`` to ``drn_ctl_c_q``,
and a disagreement raises ``drn_vote_fix`` for one cycle. ``drn_state_err``
reports only a slot table error on an accepted row.

======================  ==================================================================
Protection              Registers
======================  ==================================================================
Three copies            Expected slot and row, flags accumulator, arrival record, valid and
                        failed bits of A1 and A2, FIFO pointers, count, read and output
                        valid, credit count, retire poison accumulator, wait counter,
                        ``drn_live_cnt``, ``drn_open_cnt``, timeout and FIFO error reports,
                        ``drn_state_err``, ``drn_ld_slot_q``, ``drn_ld_row_q``,
                        ``drn_ret_last``, ``drn_ret_slot``
Three copies, parity    ``drn_slot_tab``, the beats leave poisoned
Sideband parity         ``drn_sb_dly`` (sideband delay to the partial), a ``LOST`` record
Byte and flags parity   Data, parity and flags of A1 and A2, checked at the FIFO write
                        and read
Result parity           Output register ``drn_out_*``, checked by the receiver
None                    ``drn_vote_fix_q`` (a flip adds or loses one corrected count)
======================  ==================================================================

Bounded wait
~~~~~~~~~~~~

``drn_wait_cnt`` counts the cycles in which the drain waits for an expected row
that the sequencer has already issued. It clears on each acceptance and in
each cycle in which the expected row counts as not issued, so waiting for
operands, credits or the result port does not count. When it reaches
``ERM_DRN_WAIT`` - 1 without an acceptance, ``drn_hol_fire`` writes the
expected row as a poisoned beat through the normal acceptance path, moves the
expected row on and reports ``drn_hol_err`` to the checker in the next cycle.
Rows of younger instructions that went by in the meantime were dropped and
come again in order.

The expected row counts as not issued while it equals ``seq_next_slot`` and
``seq_next_row`` (without ``seq_next_valid``), unless every slot is issued and
an instruction is still open. With all ten slots issued the pointer wraps onto
row 0 of the oldest slot, where the drain may wait either for a lost copy of
that row or for the slot's next command while the result port stalls. Two
voted counts tell the cases apart. Both count up with the credit take, and
``drn_live_cnt`` counts down at the retire and ``drn_open_cnt`` when the last
row of the instruction is taken at the drain (accepted or given up). Every
slot is issued when ``drn_live_cnt`` equals ``ERM_SLOTS``, because the rows
issue back to back once the credits are taken, and the expected row then
counts as issued while ``drn_open_cnt`` is not zero.

``ERM_DRN_WAIT`` is the history depth plus the replay budget. With one fault the
longest wait is a replay from the last check point or a history error at the
acceptance tap, both about two trips from issue to acceptance.

Budgets
-------

The replay budget ``ERM_REPLAY_MAX`` runs from the cycle a check fires to the
replayed beat on the port. A replay spends three cycles before the restart row
is on ``seq_iss_*`` (the record, the checker's decision and the sequencer's
restart) and then goes from t0 to the port as in "Cycle numbering", so it takes
42 cycles in LP and 43 in DP.

At repeat count 8 an LP slot lives 59 cycles: 8 for the operands, 2 for
allocation and the issue decision, 8 to issue, 39 from issue to the last beat
and 2 to retire and reallocate. Ten slots cover 80 cycles. The 64-row FIFO
covers the 39 cycles from issue to output plus a full instruction, so issue
does not wait for credit while the result port is ready.

Reset
-----

``erm_rst_sync`` in ``erm_ctl`` drives ``rst_n_sync`` into both parts from
three two-flop chains and an AND-OR majority vote. The chains are cleared
asynchronously by ``rst_n``, so the internal reset still asserts at once, and
the vote cannot glitch when one chain changes or all three rise together. Every
control register is reset. Datapath registers, the drain's output data
included, are not, because they are ignored until a valid row loads them. The
ready outputs are gated by a registered out-of-reset flag, so they stay low in
the cycle the internal reset is released.

Synthesis
---------

Every part runs the stock OpenROAD flow for ASAP7 from ``syn/config.mk``, which
selects the part by ``ERM_PART``. ``make synth`` runs the parts in the order
below and ``make synth-PART`` runs one. Only the stage parts have a wrapper
(``syn/erm_syn_stage.v``).

==============  ===================  ==========================================================
Part            Top                  Contents
==============  ===================  ==========================================================
``cell_lp``     ``erm_cell_lp``      One LP lane cell, a table of its units, a timing model
``cell_dp``     ``erm_cell_dp``      The same for DP
``lp_stage``    ``erm_syn_stage``    ``erm_stage`` and ``erm_bhold``, VARIANT 0, LANES 4
``dp_stage``    ``erm_syn_stage``    ``erm_stage`` and ``erm_bhold``, VARIANT 1, LANES 1
``ctl``         ``erm_ctl``          The control part, VARIANT 0, LANES 16, with its RAMs
``lp_top``      ``erm_dpas``         VARIANT 0, LANES 16, the lane cell as a black box
``dp_top``      ``erm_dpas``         VARIANT 1, LANES 4, the lane cell as a black box
==============  ===================  ==========================================================

The lane cell is synthesized once, in its cell part, which also writes its
timing model at the slow corner. A full-size top is timed by OpenSTA alone with
that model in place of every cell, which covers every path outside the cells
and up to the first or from the last register of a cell. ``syn/report.py``
fails a part on a missing report or section, an unparsed line, an endpoint that
misses 2.5 ns, a named port path that misses hold, or a voted copy that has
lost a flop.

The flow reads the RTL with slang and synthesizes hierarchically. Modules below
1,000 NAND2 equivalents (100 in ``dp_stage``, to count ``erm_fma_dp_triple``)
are merged into their parent, so the residue trees are counted in their unit.
``SYNTH_ARGS = -noabc`` removes only the generic ABC pass, and the flow's ABC
speed script still maps every module at the SDC period, with the Kogge-Stone
carry map for adders. ``ADDER_MAP_FILE`` is empty to keep full adders off the
library's slow FA cells. Setup is timed at the slow corner (``CORNER = WC``)
and hold at the fast corner.

With ``ERM_RAM_MACRO`` defined, ``erm_ram_1r1w`` builds every array over 4,096
bits from the smallest ASAP7 register-file macro deep enough, and smaller
arrays and the held B store stay in flops. The PDK's simulation models do not
match the Liberty pins, so ``syn/models`` holds models written from the Liberty
views, and ``make synth-ram-sim`` runs the staging unit testbench on them.

=============  ==============  ==============  ===========================
Array          LP rows x bits  DP rows x bits  Macro
=============  ==============  ==============  ===========================
A hold RAM     80 x 306        80 x 576        ``fakeregfile_128x64``
C hold RAM     80 x 576        80 x 288        ``fakeregfile_128x64``
Result FIFO    64 x 598        64 x 310        ``fakeregfile_64x64``
=============  ==============  ==============  ===========================

Constraints
~~~~~~~~~~~

``syn/erm_syn.sdc`` is shared by all parts. The interface gives no port timing,
so the port delays below are our budget. A block port faces the host's flops,
while a cut port faces another part of the block that is laid out apart.

==============================  ============  ==============================================
Constraint                      Value (ps)    Reason
==============================  ============  ==============================================
Clock ``clk``                   2,500         400 MHz
Block input delay, max and min  500 and 50    Clock to output of the host's flop and the wire
Block output delay, max, min    500 and 0     Wire and setup of the host's flop
Cut output delay, max and min   1,700, -30    The driving part delivers by 800 and holds 30
Cut input delay, max and min    1,000 and 10  The receiving part has 1,500 and credits 10
False path from ``rst_n``                     Only in ``ctl`` and the tops, where ``rst_n``
                                              only clears the synchronizer chains
==============================  ============  ==============================================

The cut ports are every data port of a stage part and, in ``ctl``, the ports
that face the stage array (``sbuf_*``, ``seq_sb``, ``rst_n_sync``, ``drn_*`` and
``stg_rec_*``). The two sides of a cut share one budget. The driver's output
maximum and the receiver's input maximum add up to the period plus 200 ps,
which pays for the wire between the parts and their clock skew, and the
driver holds its output 20 ps longer than the receiver credits. So a part
that meets its own constraints also meets the paths it shares with its
neighbours, as far as the wire between them fits in those margins. Every cut
leaves its driver from flops or through a few gates after them (the flag merge
of a stage, the votes of the B write address and of the reset synchronizer),
so the driver gets the smaller share.
For example the stage-to-stage cut runs from the skew flops of ``stg_sb_out``
in one stage to the first skew flops behind ``stg_sb_in`` in the next, and
``stg_rec_*`` leave the stage from flops and meet the checker's logic in
``ctl``, which gets the 1,500 ps.

Every port has both delays, counted from the clock pin of a register of
the part (``-reference_pin``) so that they move with the clock tree, and the
report fails on an unconstrained endpoint. In the stage and cell parts
``rst_n`` stands for ``rst_n_sync`` and has real recovery and removal paths (a
stage part gives it the cut's input delays). Reset nets are unbuffered before placement, so
synthesis prints recovery and the path to the ``rst_n_sync`` port without
counting them, and the layout checks recovery and removal at both corners
after routing. No run times the assembled array, so the paths between parts
are signed off through these budgets alone.

Both the synthesis report and the routed report list the worst path from a cut
input and to a cut output on their own (setup, and after routing hold at both
corners), so a cut that fails is never hidden behind an internal path.
``syn/cut_ports.tcl`` finds the cut ports by their maximum delay in the loaded
constraints, because the flow keeps only a flattened copy of the SDC, so the
cut budgets must differ from the block budget. Both checks fail a part with cut
ports when the section is missing, when no cut port is found, or when a cut
slack is negative.

An operand port input reaches the sequencer's voted state in one cycle, because
its done and bad pulses set the slot record and move the fill pointer at the
same edge. For ``ctl`` the worst setup and hold paths through ``sbuf_Xdone``
and ``sbuf_Xbad`` (``ERM_STA_PORTS``) are reported.

Voted copies
~~~~~~~~~~~~

Yosys would merge the three copies of a voted register, which share clock,
reset and input, so every block that loads voted copies carries the ``keep``
attribute. The report finds the voted registers by name (``X_a_Y``, ``X_b_Y``
and ``X_c_Y`` in one instance, and in ``ctl`` the ``seq_ctl``, ``slt_rec``,
``chk_ctl``, ``drn_ctl`` and staging ``vote`` registers) and fails the part if
the netlist lacks a flop for any bit of any copy, or if ``ctl`` has no voted
register at all. The reset chains, the stage's failed bits and the DP sum sign
are named otherwise and are not counted. ``make synth-keep-check`` synthesizes
``ctl`` from a copy of ``rtl/`` and ``syn/`` without the ``(* keep *)`` lines
and passes only if the report then fails.

Layout
------

The whole block does not fit in the memory of the build machine, so ``make
pnr`` lays out ``ctl`` at 4 lanes (LP) and then ``dp_stage`` and ``lp_stage``
at one lane, and ``make pnr-PART`` lays out one part. At 16 lanes ``ctl``
places and routes globally, but its detailed route needs more than the 24 GB
of the machine. ``syn/pnr_check.py`` fails a routed part on a missing report
section, an unparsed line, an unrouted net, a router DRC violation, a negative setup, hold,
recovery or removal slack at WC or BC (with extracted parasitics), or a port
without both a minimum and a maximum delay in the routed SDC.

``ctl`` has about 3,700 port bits at 4 lanes (4,600 at 16). It is laid out at
25% utilization with its pins on M4 and M6 (horizontal) and M5 and M7
(vertical), and hold is repaired with a 10 ps margin at clock tree synthesis,
because the repair after global routing is skipped. Placement of ``dp_stage`` is neither routability- nor
timing-driven, to stay within the memory of the machine. Nets that span all
lanes, such as the bank select, have a fraction of their full-size fanout in
the stage parts.