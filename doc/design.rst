Ermine-DPAS design
==================

Ermine-DPAS keeps B stationary in an array of 8 stages by 16 lanes and streams
rows of A and C through it, one row per cycle. The array never stalls. Every
row travels with a sideband that names it, and every check on the way marks the
row as failed and sends a record to the checker, which either restarts the
instruction from its held operands or poisons the row. The drain puts rows back
into command order, waits for each row's last verdict, and writes the result
beats with their own parity, so the receiver can check every beat end to end.

The binary64 (DP) build uses the same top, control, staging, checker, drain
and registers. Only the lane cell and the port widths differ. Shared constants
live in ``rtl/erm_dpas_defs.vh``, which every module includes inside its body.
The ports and registers are specified in the interface document, "Ermine-DPAS
interface", which stays the reference for everything seen at the ports.

Units
-----

``erm_dpas`` holds two parts side by side. The control part ``erm_ctl``
(instance ``u_ctl``) contains the reset synchronizer, the sequencer, the
operand staging, the checker, the drain and the registers. The stage array
(``g_stage[s].u_stage``) contains the stages with their held B stores and lane
cells. The two parts meet only at the ends of the stage chain: the stage 0
inputs (sideband, A row and C row), the stage 7 outputs, the held B write, the
detection records and the synchronized reset ``rst_n_sync``, which ``erm_ctl``
drives into the array. Synthesis and layout use the same modules, so no
wrapper repeats the top's wiring.

======================  ==========================================================
Module                  Job
======================  ==========================================================
``erm_dpas``            Top level, ``u_ctl`` and the stage chain
``erm_ctl``             Control part, with the reset synchronizer and the units
                        below up to ``erm_apb_regs``
``erm_seq``             Command queue, decode, slot queue, credits, issue,
                        segments and preload marks, restart, retire
``erm_seq_slots``       Slot records and operand fill pointers
``erm_stage_buf``       Operand register slices, byte parity, TID and TLAST
                        framing, A and C hold RAMs, routing of B beats
``erm_chk``             Issue history, detection filtering, restart and poison
                        decisions, error log events
``erm_drain``           Arrival check, acceptance, result FIFO, output register
                        and result parity, credits, retire, bounded wait
``erm_apb_regs``        Registers, counters, error log, interrupt
``erm_stage``           One stage across all lanes: A skew, sideband pipeline and
                        parity, bank select and tag check, step controls,
                        detection records
``erm_bhold``           Held B store of one stage and its two banks
``erm_cell_lp``         One LP lane of one stage (``erm_cell_dp`` for DP)
``erm_mod3``            Residue tree of the cells (``erm_mod3_prefix_dp`` gives
                        the residues of every low part)
``erm_ram_1r1w``        RAM wrapper, flops or ASAP7 register-file macros
``erm_rst_sync``        Reset synchronizer
======================  ==========================================================

Signal names carry the prefix of their unit: ``seq_`` (sequencer), ``slt_``
(slot records), ``sbuf_`` (staging), ``stg_`` (stage), ``chk_`` (checker) and
``drn_`` (drain). A register that holds a row at a fixed cycle carries that
cycle as a suffix, so the sequencer's issue registers end in ``_t0``, its
sideband registers in ``_t1`` and ``_t2``, and a cell register ending in
``_p1`` holds its row in step P1.

Cycle numbering
---------------

All timing is counted from the issue cycle t0 of a row copy, the cycle in which
the sequencer presents the row's hold RAM address (``seq_iss_*``). The LP
numbers are below. M_LAT is 2 for LP and 3 for DP, and every other figure
follows from it.

==================  ==============================================================
Cycle               Event
==================  ==============================================================
t0                  ``seq_iss_*`` valid, the address is at the A and C hold RAMs,
                    the row enters the issue history
t0 + 1              RAM read data registered
X = t0 + 2          Row sideband ``seq_sb`` and A beat at stage 0, step M0
X + 4s + j          Stage s, step j (M0 = 0, M1 = 1, P0 = 2, P1 = 3, P2 = 4,
                    P3 = 5)
X + 2               C (or zero) at stage 0 as its incoming partial, step P0
X + 4s + 6          Stage s output partial, which is stage s+1's P0
t0 + 34             Stage 7 sideband output at the drain (X + 32)
t0 + 36             Stage 7 partial at the drain (arrival, A0)
t0 + 38             Acceptance decision (A2)
t0 + 39             Result beat valid on the port when the FIFO is bypassed
==================  ==============================================================

A record registered at the end of stage s step j is seen by the checker in
cycle t0 + 3 + 4s + j, and the drain's record in t0 + 37. The issue history
is a shift register in which entry h[d] holds the row issued d cycles ago, so
each record is matched to its row by the fixed tap ``ERM_REC_BASE + 4s + j``,
and the drain uses taps 36 (arrival) and 38 (acceptance). A DP stage has seven
steps (M0, M1, M2, P0 to P3), so its records are indexed s * 7 + j. For reduced
``STAGES`` the drain taps become ``ERM_RD_LAT + 4(STAGES-1) + M_LAT + L`` and
two more.

Row sideband
------------

The sideband is 34 bits with even parity in bit 33. Field positions are the
``ERM_SB_*`` constants. Parity is checked at the input of every stage in every
cycle, whether or not a row or preload is present, and at the drain. A
sideband with a parity error is never trusted, because the checker names the
row from the issue history.

===========  =============================================  ========================
Bits         Field                                          Meaning
===========  =============================================  ========================
0            ``valid``                                      A row is present
4:1          ``slot``                                       Identity of the row copy
7:5          ``row``
15:8         ``isn``                                        Issued copies modulo 256
19:16        ``fmt``                                        Modes from the command
20 to 23     ``in_flush``, ``out_flush``, ``a_signed``,
             ``b_signed``
24           ``bsel``                                       B bank of the segment
25, 26       ``first``, ``last``                            First and last row of
                                                            the instruction
27           ``pre_valid``                                  Preload mark, independent
31:28        ``pre_slot``                                   of the row fields
32           ``pre_bank``
33           ``par``                                        Even parity over 32:0
===========  =============================================  ========================

Sequencer
---------

Commands enter a 4-entry queue. The key of each entry (``tag``, ``rep`` and
``c_zero``) is held with the voted control state described below, and the
other 52 bits are held in ``seq_cq_data_q`` with one parity bit in
``seq_cq_par_q``. The head is decoded and allocated the next slot when one is
free. Slots are allocated and retired in order, so they form a circular queue
of ten and the age of a slot follows from the head pointer. At allocation the
slot records the modes, M, tag, C = 0, and a slot poison bit that is set for an
illegal command or a command queue parity error. Because the key is voted, a
parity error can only come from the modes, ``fmt`` or a reserved bit, so the
slot still takes its packets by the right tag and beat counts and issues M
poisoned rows. The allocation is announced on ``seq_alloc_*`` to the drain and
the checker.

For each operand port the sequencer points at the oldest allocated slot that
lacks the operand (``seq_afill_*``, ``seq_bfill_*``, ``seq_cfill_*``, with the
beat count and tag). The staging unit answers with ``sbuf_Xdone`` when the
packet has been taken and ``sbuf_Xbad`` when it was short or long, which sets
the slot poison bit. A C pointer skips slots with C = 0.

An instruction becomes issuable when its slot holds A, B and C, it is the
oldest instruction not yet fully issued, and the drain shows at least M free
credits (``drn_cred_avail``). Credits are taken once per instruction
(``seq_cred_take`` with ``seq_cred_num`` = M) in the cycle its first row
issues, and never again by a replay. From then on the rows of the instruction
issue back to back, one per cycle. The drain's wait rule relies on this.

Rows issue in command order, in segments. A segment is a run of consecutive
rows of one instruction, either the whole instruction or, after a restart, its
rows from the failing one on. Each segment uses one B bank (``bsel``), and
segments alternate banks. A segment's preload mark enters stage 0 exactly
``ERM_B_LOAD`` = 2 cycles before the segment's first row, so it is on
``seq_sb`` in the cycle the first row is presented on ``seq_iss_*``. Two rules
keep the banks consistent:

* A preload into bank x is never earlier than the last row of the previous
  segment that used bank x (the same cycle is allowed).
* A normal segment starts at least max(rows of the previous segment,
  ``ERM_B_LOAD``) cycles after the previous segment's start.

Each row copy gets the next ISN and the slot poison bit (``seq_iss_poison``).

A restart (``chk_restart_*``) arrives registered, in cycle R. The row that the
sequencer presents in cycle R is dropped (the checker kills its history entry),
and the issue pointer moves to the restart row. In cycle R + 1 the restart row
is presented with the new segment's preload mark, exactly as for the first row
of a normal segment. A segment counts for bank alternation from the cycle its
preload mark is sent, even when a restart cuts it before its first row. With
``chk_restart_poison`` set, the slot poison bit of the restart slot is set
before the rows are reissued. Younger instructions already issued simply issue
again after it.

``drn_retire_*`` frees the oldest slot. ``seq_idle`` is high with an empty
queue and no slot in use. ``seq_next_slot`` and ``seq_next_row`` give the issue
pointer to the checker and the drain. ``seq_next_valid`` is high when that row
has not been issued yet, which is the case unless a segment is open, a row is
presented on ``seq_iss_*`` in this cycle, or all ten slots are issued and the
pointer has wrapped onto the oldest one.

Voted control state
~~~~~~~~~~~~~~~~~~~

The sequencer's control registers are kept in three copies (``seq_ctl_a_q``,
``seq_ctl_b_q``, ``seq_ctl_c_q``), and so are the slot records (``slt_rec_a_q``
to ``slt_rec_c_q`` in ``erm_seq_slots``). In every cycle the copies are voted
bit by bit, the next state is computed from the vote and all three copies load
it, so a flip in one copy is outvoted at once and overwritten at the next edge.
A cycle in which the copies of either group disagree raises ``seq_vote_fix``
for one cycle in the next cycle, however many bits differ, and the register
block counts it as a corrected error. ``seq_state_err`` reports only a command
queue parity error.

We vote rather than check parity because none of these registers can be
rebuilt after a flip. A wrong issue pointer or slot tail would skip, repeat or
reorder rows, and a wrong credit request would hang the block or overflow the
result FIFO. A slot record is used in the same cycle as it would be checked,
so a flipped M would make the sequencer issue a different number of rows than
the drain waits for. The key of a queued command cannot be recovered from the
stream either, because a C packet that is not expected looks the same as the C
packet of the next instruction. The ``keep`` attribute on the register blocks
stops synthesis from merging the copies.

.. list-table::
   :header-rows: 1

   * - Registers
     - Protection
   * - Command queue keys (``tag``, ``rep``, ``c_zero``), pointers and
       count, slot head, tail, count and in-use bits, operand fill pointers,
       allocation notice (``seq_alloc_*``), issue pointer, spacing counter,
       bank bit, ISN counter, issue outputs (``seq_iss_*``), credit request
       (``seq_cred_*``), slot records (modes, M, tag, C = 0, poison, operand
       done and credit bits)
     - Three copies
   * - Other command bits (``seq_cq_data_q``, ``seq_cq_par_q``)
     - Parity, the slot is poisoned
   * - Issue modes and sideband registers (``seq_iss_mode_t0``, ``seq_sb_t1``,
       ``seq_sb_t2``)
     - Sideband parity at stage 0
   * - Out-of-reset flag (``seq_up_q``)
     - None. A flip lowers ``s_cmd_ready`` for one cycle.
   * - Event registers (``seq_illegal_evt_q``, ``seq_state_err_q``,
       ``seq_vote_fix_q``)
     - None. A flip loses or adds one report and changes no row.

Operand staging
---------------

Each port frames a beat in the cycle it takes it and then holds it for one
cycle in a one-entry register slice, from which the beat is written. Byte
parity is generated at the port input. A byte parity bit is the XOR of its
byte's eight bits, and parity bit k covers data bits 8k+7:8k of its word. The
same rule holds for every byte parity in the block. ``TREADY`` is high when the
fill pointer is valid and the block is out of reset. The first beat of a packet
is compared with the slot's tag. A stray packet is dropped to its TLAST and
reported in ``sbuf_pe_evt``. Beats of a matching packet are written to the hold
RAM at address slot * 8 + row (A and C), or passed to the held B stores with
the slot and beat number (B). An early TLAST ends the operand with
``sbuf_Xbad``. Beats past the count are dropped up to TLAST, and then the
operand ends with ``sbuf_Xbad``.

Because the framing looks at the beat as it is taken, ``sbuf_Xdone`` rises in
the same cycle as the packet's TLAST handshake, and the sequencer has moved the
pointer by the next cycle. If another slot needs the operand, the port takes
the next beat without a bubble. If none does (for example with ``CTRL.enable``
clear and every accepted instruction filled), ``TREADY`` is low. A beat is
therefore only ever taken for the slot that owns it.

The slice records the slot with the beat, because the pointer has usually
moved on by the time the beat is written. For B the slice drives the held B
write (``sbuf_bwr_*``) to all stages, one cycle after the beat is taken. The
sequencer issues a slot's first row no earlier than two cycles after the slot's
last done pulse, so the row is in the RAM before it is read. The bound checker
asserts this (``a_a_issue_unwritten`` and its C twin).

The A and C hold RAMs have 80 rows of data and byte parity. The A row is read
with the issue address at t0 and reaches stage 0 at t0 + 2. The C row is read
with the same address M_LAT cycles later, and its registered data, or zero with
good parity for C = 0, reaches stage 0 at t0 + 2 + M_LAT. Only the address, the
C = 0 bit and a valid bit are delayed. The late read is safe because a slot is
never refilled before it retires. The data keeps its byte parity from the port
to stage 0.

The staging control registers are kept in three copies and voted with
``erm_stage_buf_vote``. A cycle with any disagreement raises
``sbuf_vote_fix`` in the next cycle. Parity would not do here, because a
flipped slot, beat or write bit moves good data with good parity to the wrong
place, which for B is a stage or slot of the held store that the bank tag
cannot see.

.. list-table::
   :header-rows: 1

   * - Registers
     - Protection
   * - Framing state and beat count of each port (``u_frame.u_vote``),
       write bit, slot and beat of each slice (``u_skid.u_vote``), read
       pipeline (``u_rd_vote``), out-of-reset flag (``u_run_vote``)
     - Three copies
   * - Slice data and parity, A and C rows read from the RAMs
     - Byte parity, checked at stage 0 (types 1, 2 and 4)
   * - Event registers (``sbuf_pe_q``, ``sbuf_vote_fix_q``)
     - None. A flip adds or drops one report and changes no operand.

Held B and banks
----------------

Every stage has a held B store of one entry per slot (LP 16 lanes of 32 bits
plus byte parity, kept as two half-lane flop arrays of 2,880 bits each) and two
banks. B beat s is written to stage s's store (DP: beat b to stages 2b and
2b+1). When a preload mark is at the stage's M0, the store entry of
``pre_slot`` is read and registered in that cycle and written into bank
``pre_bank`` at the end of the next cycle, together with the slot number and
its parity as the bank tag. A row at M0 uses the bank named by ``bsel``, and
the stage compares the bank tag with the row's slot. A mismatch or tag parity
error is a ``BTAG`` detection, so a lost or misdirected preload is always
seen.

Stage
-----

A stage takes the row sideband and the A beat at M0 and passes both to the next
stage four cycles later through its skew registers, which keep the beat's byte
parity. It takes the incoming partial at P0 and registers its output at the end
of P3. The numbers below are the check types of the error log.

====  ==================================================  ==========================
Step  Work (LP)                                           Checks (type)
====  ==================================================  ==========================
M0    Bank select, unpack of A and B, Booth encoding,     A parity (1), B parity
      partial products, first compressor levels           (2), bank tag, sideband
                                                          parity
M1    Remaining compressor levels, carry-save product     Product side parity (7)
P0    Unpack of the partial, product resolve, exponents,  Partial parity (4), flags
      largest exponent                                    parity (11), multiplier
                                                          residue (6), product side
                                                          parity (7)
P1    Alignment with sticky                               Product residue, side
                                                          parity (7)
P2    Carry-save adder tree, carry-propagate add,         Term residue, side parity
      leading-zero count                                  (7)
P3    Normalize, round, flush, flags, pack, parity        Magnitude residue and
                                                          parity (8), rounding
                                                          residue (9), control
                                                          parity
====  ==================================================  ==========================

The stage keeps one pipeline of the sideband's control fields for steps M0 to
P3 with parity, and drives each step's control (valid, format, modes) to all
lanes as ``cell_ctl_*``. Step registers load only when the step holds a valid
row, and the idle multiplier slices of 16-bit formats are held.

Each cell returns a vector of check types per step. The stage ORs every check
of a row into the row's ``failed`` bit, which travels with the partial, and
registers one record per step: detected, the lowest failing lane, and the
lowest check type in that lane. Sideband parity records report lane 0. A
detection in a step without a valid row still makes a record, and the checker
ignores it when the history shows no live row. The partial between stages is
the lanes' packed values with byte parity, the row's flags (OR over the lanes
and over earlier stages) and ``failed``, with one parity bit over flags and
``failed``.

Failed bits and records
~~~~~~~~~~~~~~~~~~~~~~~

The record is what acts on a failing row. The checker kills or poisons the live
row at the record's tap whatever the row's failed bit says, and the drain
accepts a failed row only when its history entry is poisoned. The stage and
step of a record are given by its position in ``stg_rec_det``, so no stage
register can move a record to another row or stage.

Without a fault every check is quiet, so one flip can only set a failed bit or
a record bit. A record bit that is set restarts the live row at its tap, or
poisons it when its slot has already been replayed, and is ignored when the
tap holds no live row. A failed bit set without a record is the case to avoid,
because the drain would refuse the row and nothing would restart it. The
failed bits of P0 to P3 travel under the flags parity. The failed bit of the
multiplier steps is kept twice in ``stg_fail_m_q``, as failed (bit 0) and as
its complement (bit 1). At P0 the row's failed bit is taken from the first and
the flags parity from the second, so a flip in either copy is a flags parity
error at the next stage or the drain, and the row is replayed.

.. list-table::
   :header-rows: 1

   * - Registers
     - Single flip
     - Flip beside an earlier fault
   * - ``stg_fail_m_q``
     - Flags parity (11) in the next stage or the drain, replay
     - The earlier fault's record still restarts or poisons the row
   * - ``stg_pfailed_q``, ``stg_pflags_q``, ``stg_pfpar_q``
     - Flags parity (11), replay
     - Flags parity (11), replay
   * - ``stg_rec_det_q``
     - Replay of the live row at the tap, poison when its slot was replayed,
       nothing without a live row
     - A lost record leaves the row failed and unpoisoned, and the drain makes
       the record (type 12)
   * - ``stg_rec_lane_q``, ``stg_rec_type_q``
     - No effect
     - Wrong lane or type in the error log

The drain makes its own ``LOST`` record for a live, unpoisoned row that
arrives failed, which the checker treats like any other record. In the normal
case the row's own record has acted on the entry before the drain's tap, so
the drain's record finds the entry dead or poisoned and is ignored. The checker
passes the poison bit of the arrival tap to the drain on ``chk_harr_poison``
for this.

LP arithmetic
-------------

A stage computes, for one lane, the fused sum of n exact products and the
incoming FP32 partial c, rounded once to FP32 with round to nearest even::

    p(s) = round( a0*b0 + ... + a(n-1)*b(n-1) + c )

Element formats follow ml-dtypes (``float8_e4m3fn``, ``float8_e5m2``) and
IEEE 754 (BF16 with 8 exponent bits, FP16, FP32).

============  =========  =========  ====  ==========================================
Format        Exponent   Fraction   Bias  Special values
              bits       bits F
============  =========  =========  ====  ==========================================
BF16          8          7          127   IEEE infinities and NaNs
FP16          5          10         15    IEEE infinities and NaNs
E4M3          4          3          7     No infinity. S.1111.111 is NaN (quiet).
                                          Exponent 1111 is otherwise normal, so the
                                          largest value is 448.
E5M2          5          2          15    IEEE infinities and NaNs
FP32 partial  8          23         127   IEEE infinities and NaNs
============  =========  =========  ====  ==========================================

A NaN is signaling when its top fraction bit is zero (all formats except E4M3,
whose one NaN is quiet).

Addends. A finite element has significand m = 2^F + fraction and exponent
e = biased exponent when normal, and m = fraction, e = 1 when denormal. With
``in_flush`` a denormal element, c included, is read as zero of the same sign.
Product k has sign sa xor sb, significand ma*mb (exact, 2F+2 bits) and field
top T = ea + eb - 2*bias + 2. The partial c has significand mc (24 bits) and
field top T = ec - 126. Its value is below 2^T in every case. An addend whose
significand is zero is a zero addend.

Window. Let E be the largest T over the non-zero addends. Every non-zero addend
is scaled to units of 2^(E-48), so the window is W = 48 bits wide
(``ERM_LP_WIN``). The scaled magnitude v is truncated to t = floor(v), and the
addend's own sticky bit s is set when v is not an integer. The addend enters
the sum as j = t OR s, with the sticky bit ORed into bit 0 of the window. The
signed sum S' of the n+1 values j is exact (``ERM_LP_SUM_W`` = 52 bits).

Rounding. The value S' * 2^(E-48) is rounded to FP32 with round to nearest
even, with unbounded exponent range first, then:

* A result above the FP32 range is infinity of the sum's sign, with overflow
  and inexact.
* A value below 2^-126 before rounding is tiny, and is rounded on the denormal
  grid of 2^-149.
* Inexact is raised when rounding drops a non-zero bit or any addend's sticky
  bit is set.
* Underflow is raised when the value is tiny and inexact.
* With ``out_flush``, a result that is denormal after rounding is written as
  zero of the same sign, with underflow and inexact.

Zero. When S' is zero the result is zero. Its sign is negative only when every
addend is a zero addend and every one of them is negative (products take the
sign sa xor sb). In every other case it is +0. Inexact follows the sticky rule
above, and underflow is never raised for a zero S'.

Special values are checked before the finite path:

* Any NaN among the used elements of A and B and c gives the canonical quiet
  NaN 0x7FC00000. Invalid is raised if one of them is signaling.
* A product of an infinity and a zero (zero after input flush included) is
  invalid and gives the canonical NaN.
* Otherwise, infinite addends (infinity times a finite non-zero value, or an
  infinite c) give that infinity. Infinities of both signs are invalid and
  give the canonical NaN.
* Invalid from an infinity times a zero is raised even when a quiet NaN is
  also present. Infinities of both signs raise nothing when a NaN is present.
* No other flag is raised with a NaN or infinite result.

INT8. Elements are sign or zero extended by ``a_signed`` and ``b_signed``, the
products are exact, and the result is (c + sum of products) modulo 2^32 as an
INT32 bit pattern. INT8 raises no flags and ignores the denormal modes.

Error bound. For a finite result R without output flush, with S the exact
rational sum of the addends after input flush, the window rule guarantees::

    |R - S| <= ulp(R)/2 + (n + 1) * 2^(E - 48)

where ulp(R) is the FP32 unit in the last place of R (2^-149 for denormals and
zero). When all addends fit in the window without sticky bits the result is the
correctly rounded sum.

LP multiplier
~~~~~~~~~~~~~

``erm_mul_lp`` holds four signed 12x12 slices (``erm_mul_slice``), one per
significand pair. A slice Booth-encodes x in radix 4 at M0, builds six digit
rows and one correction row, and reduces them with 3:2 counter rows to four
registered rows. M1 reduces these to a carry-save pair, registered for P0. The
pair is 25 bits wide and sums to exactly x * y + 2^24 with no carry lost, so
the cell resolves the product from bits 23 to 0. The cell holds slices 2 and 3
for 16-bit formats.

A mod-3 residue of the product travels beside the rows. At M0 we reduce x and
y straight from the operand bits and multiply the residues mod 3. A signed
operand's sign bit weighs -2^11, so its residue is the unsigned residue minus
one when the sign is set. In P0 the sum and carry vectors are reduced
separately and added mod 3, and because 2^24 is 1 mod 3 this must equal the
registered residue plus one. For example, x = -3 and y = 5 give the product
-15, residue 0, and a pair that sums to 2^24 - 15, residue 1. ``mul_res_p0``
carries the residue of each slice's signed product (bits 2k+1 to 2k, so a
product of -1 gives 2), and bit k of ``mul_res_err_p0`` is asserted when slice
k's pair disagrees with it or the register holds the unused code 3. The cell
masks the error bits with the row's valid and the slices in use.

A flip of bit i in the four M1 rows or the pair moves the pair sum by 2^i, and
no power of two is 0 mod 3, so every such flip is detected. Bit 24 is the one
case where the M1 counters can drop a carry, which moves the sum by
2^24 - 2^25, and that is 2 mod 3.

LP residue checks
~~~~~~~~~~~~~~~~~

A mod-3 residue travels with every product and sum of the LP cell, and every
other register of the cell carries a parity bit. We check a register in the
step after it is written, against a small predicted residue or parity register,
and the result goes combinationally into ``cell_chk_<step>``, so no step is
added. 2^k is 1 modulo 3 for even k and 2 for odd k.

* Products (P1). r(P) = r(product) + P[23] for the resolved 24-bit product P,
  because the sign bit of the pattern weighs 2^24 more than it should.
* Alignment (P2). The window w = kept * 2^s + dropped gives
  r(kept) = (r(w) - r(dropped)) * 2^s, plus 1 when the sticky OR sets bit 0. A
  negative term is the one's complement over 52 bits, which negates the
  residue because 2^52 - 1 is a multiple of 3.
* Adder (P3). The sum of r(term) - term[51] + carry over the five terms
  (``add_sum_res_p3``) must equal the residue of the magnitude, negated for a
  negative float sum.
* Rounding (P3). The residue of the bits below the fraction field follows from
  the magnitude's residue through a mask of the shift distance, reduced once
  for each of the left shift, the right shift and INT8 so that the check does
  not wait for ``add_below_p3``. A NaN result has residue 1 below the sign bit,
  and an infinity, overflow, zero or flushed result has residue 0 (type 9).

For example, a window 1011_0110 (182, residue 2) shifted right by 3 keeps
1_0110 (22) and drops 110 (6, residue 0). The prediction is (2 - 0) * 2 = 4,
that is 1, the residue of 22. The lost bits set bit 0, so the term is 23 and
its predicted residue is 2.

Exponents, field tops, shift amounts, signs, sticky and special-value bits are
held under one parity bit per register group. The sign, zero flag, leading-zero
count, normal flag and left shift that P2 writes are kept twice and compared
instead, to avoid an XOR tree behind the leading-zero count. Note that parity
covers the register and not the logic that computed it. No cell step follows
the flags register, so its parity is folded into byte parity 0 of the result,
which the next stage or the drain checks.

DP arithmetic
-------------

A DP stage computes one fused multiply-add, p(s) = fma(a_s, b_s, p(s-1)), in
binary64 or binary32 with one rounding, bit for bit as SoftFloat's
``f64_mulAdd`` and ``f32_mulAdd`` with round to nearest even and tininess
detected after rounding. Every NaN result is the canonical quiet NaN
(0x7FF8000000000000, or 0x7FC00000 for binary32). Invalid is raised for a
signaling NaN operand and for an infinity times a zero, even when the addend is
a quiet NaN. A binary32 value sits in the low half of its lane, the high half
of every operand is ignored, and the high half of a binary32 result is zero.
With ``in_flush`` a denormal a, b or partial is read as zero of the same sign
first. With ``out_flush`` a result that is denormal after rounding is written as
zero of the same sign, with underflow and inexact.

====  ==================================================  ==========================
Step  Work (DP)                                           Checks (type)
====  ==================================================  ==========================
M0    Unpack of A and B, triple of B, Booth encoding,     A parity (1), B parity (2)
      product exponent and classes
M1    Booth rows, first compressor levels                 Triple residue (6),
                                                          product side parity (7)
M2    Remaining compressor levels, carry out of the pair  Product side parity (7)
P0    Unpack of the partial, alignment with sticky,       Partial parity (4),
      special cases, frame exponent                       multiplier residue (6),
                                                          side parity (7)
P1    3:2 row, 168-bit carry-select add, magnitude        Alignment residue and
                                                          parity (7)
P2    Leading-zero count, normalize shift                 Adder residue and parity
                                                          (8)
P3    Round, pack, flush, flags, result parity            Rounding residue and
                                                          parity (9)
====  ==================================================  ==========================

DP multiplier
~~~~~~~~~~~~~

``erm_mul_dp`` multiplies the two 53-bit significands in M0 to M2. In M0,
``erm_booth8_enc`` splits x into 18 radix-8 digits, each a sign and a one-hot
magnitude of 1, 2, 3 or 4, and the digits are registered with y and the triple
3y that the cell forms in the same cycle (``erm_fma_dp_triple``). In M1,
``erm_booth8_pp`` selects 19 rows of 106 bits, and ``erm_csa_tree`` compresses
them to four registered rows. M2 compresses those to the pair s and c and
registers the carry out of s + c as ``mul_wrap_p0``. The rows are exact only
modulo 2^106, so the product is s + c - wrap * 2^106. For example, when s + c
is 2^106 + P the wrap bit is 1 and the product is P.

The product residue is formed in M0 from the operands alone, so the prediction
never sees the digits, the triple or the rows. In P0 one ``erm_mod3`` tree
reduces the 212-bit word {c, s}, which is r(s) + r(c) because 2^106 mod 3 is 1,
and the wrap bit is subtracted. ``mul_res_err_p0`` is asserted when this
differs from ``mul_res_p0`` or on a parity error of the M1 or M2 registers, and
``mul_y3_err_m1`` when the registered triple is not a multiple of 3. Both are
combinational and not qualified by valid, so the cell gates them with its own
step valid.

A mod-3 code misses every error that is a multiple of 3, and the multiplier has
such classes. A flip of bit k in ``mul_y_m1`` escapes when x is a multiple of
3, a flip in a digit register escapes when y is, a flip of the 3y select always
escapes, and a flip in ``mul_cut_m2`` that pushes the row sum across 2^106
changes the product by 2^k - 2^106, a multiple of 3 for even k. We close these
classes with parity. ``mul_par_m1`` is made in M0 over the digits and y and
compared in M1, and ``mul_cut_par_m2`` is made over the rows in M1 and compared
in M2. Both are registered on to P0 and ORed into ``mul_res_err_p0``, so the
cell reports them as type 6.

DP residue checks
~~~~~~~~~~~~~~~~~

Each unit predicts the residue of the value it registers from the residue it
was given and a few bits on the side, and the next step compares it with the
residue of the register.

* Alignment (P1). The 164-bit addend frame holds floor(sig * 2^(111 - d)) for
  shift distance d with the sticky bit ORed into bit 0, so
  r(addend) = (r(sig) - r(lost)) * 2^(d - 111), plus 1 when the sticky bit sets
  a clear kept LSB. ``erm_mod3_prefix_dp`` forms the residue of every low part
  of the significand while d is computed, and the mask edge selects one. For
  example, sig = 5 at d = 112 loses bit 0 and keeps 2, and (2 - 1) * 2 + 1 = 0
  matches the frame value 3.
* Adder (P2). The magnitude is 8P + A, 8P - A or A - 8P, so the prediction is
  2 r(P) + r(A), 2 r(P) - r(A) or r(A) - 2 r(P). The check also fails when any
  of the three top bits of the 168-bit magnitude is set, because a flip that
  clears a pair bit above a small product wraps the sum by 2^168, which keeps
  the residue.
* Normalize (P3). A left shift gives r(mag) * 2^s, and a right shift keeps
  (mag - lost) / 2^s with the lost bits of ``nrm_lost_p3``. The right shift
  saturates at 255 places. It only happens when the frame reference comes from
  the product and the partial is zero, and such a product lies below the
  binary64 round bit, so the saturated shift gives the same result, sticky bit
  and residue as the full distance.
* Round (P3). The significand is compared in three pieces split at frame bits
  112 and 141 (the binary64 and binary32 rounding positions), and the packed
  word adds w times the exponent field less the hidden bit plus the increment,
  with w = 1 for binary64 and 2 for binary32. A quiet NaN has residue 0
  (binary64) or 1 (binary32), an infinity 1 or 0, and a zero 0.

The side registers carry parity, and the sum sign is kept twice, once inverted
(``add_sign_inv_p2``), so that synthesis cannot merge the copies. Every check
is masked with the valid bit of its step. The result register and its byte
parity, with the flags parity folded into byte 0, are checked as the partial
parity (type 4) of the next stage or the drain.

Residue trees
-------------

Every mod-3 residue of both cells comes from ``erm_mod3``. The tree starts with
full-adder levels. Each level cuts the vector into 6-bit chunks and compresses
the three bits of each weight (1 and 2 modulo 3) with a full adder. The carry
of the weight-2 bits weighs 4, which is 1 again, so 6 bits become 4 with the
same alternating weights. Once 8 bits or fewer are left, a tree of 2-bit
modulo-3 adders folds the digits. The output is 0, 1 or 2. We start with the
full adders because the flow's ABC speed script collapses a plain digit tree
into wide sums of products.

``erm_mod3_prefix_dp`` gives the residue of every low part of a vector, entry n
being the residue of the n lowest bits. Bit pairs form digits of weight 1
modulo 3, and a Kogge-Stone scan adds them in one-hot form, where a modulo-3
add is three AND-OR terms per output bit. A lone even bit is added for the odd
part widths.

Issue history and checker
-------------------------

The checker keeps the issue history (``chk_hist_q``), a shift register of
``ERM_HIST_DEPTH`` = 40 entries. Each cycle the row at ``seq_iss_*`` enters
h[0], and every entry moves one place. An entry holds valid, slot, row, ISN, a
live bit, a poison bit (initially ``seq_iss_poison``) and parity over them.
Because the array never stalls, tap h[d] always names the row copy that a check
point d cycles after issue is looking at, without trusting any field that the
row carried.

Every record is matched to its tap. A record whose entry is empty, dead or
already poisoned is ignored. The last case covers the stale rows of a
misframed instruction, which fail parity but leave poisoned anyway. Among the
remaining failing live rows of one cycle:

1. The restart candidate is the oldest row (the largest tap) whose slot has not
   been replayed. Live copies are always in command order.
2. Every failing live row older than the candidate is poisoned. With no
   candidate, every failing live row is poisoned.
3. On a restart every entry at the candidate's tap and younger is killed in the
   same cycle, the slot is marked replayed, and ``chk_restart_*`` is
   registered. In the next cycle the entry entering h[0] is killed too, because
   the sequencer had already presented it.

Poisoning sets the poison bit of the history entry, raises ``chk_uncorr_evt``
and produces an error log event with the row, stage, lane, type and the slot's
tag. The replayed bits clear when the slot is allocated again.

A parity error in a history entry at any tap (type 14) means the row cannot be
named. The checker then kills the whole history and restarts at the drain's
expected row (``drn_exp_*``). This restart is registered one cycle later than a
record restart, because the drain may accept its expected row in the cycle of
the error, and by the next cycle ``drn_exp_*`` has moved past it. If the
restart slot was already replayed the restart carries ``chk_restart_poison``.

When the drain waits for the very row the sequencer will issue next
(``seq_next_valid`` with ``seq_next_slot`` and ``seq_next_row`` equal to
``drn_exp_*``, and no restart registered), no live row copy is in flight. The
checker then only clears the history. No row is restarted, the slot keeps its
replay, and the cycle counts as a repair on ``chk_state_fix``. The same test is
made again in the cycle of the pending restart (``chk_pend_idle``), because the
drain may have accepted its last issued row in the cycle of the error. For
example, with eight-row instructions streaming, a flip at any tap while row 5
of slot 2 is the drain's expected row gives the restart at slot 2 row 5 two
cycles later, and its beat leaves 42 cycles after the flip.

A result FIFO parity failure is reported by the drain with its row. The drain
poisons that beat itself, and the checker only logs it (type 13) and raises
``chk_uncorr_evt``. A parity failure in the protected control state of the
sequencer (command queue) or of the drain (slot table) poisons the instruction
where it is found and reaches the checker on ``ctl_state_err``, which logs it
as type 15 at stage 9 with slot, row and tag zero.

The checker's registers outside the history (restart outputs, pending history
restart, replayed bits, error log fields and ``chk_uncorr_evt``) are voted in
three copies (``chk_ctl_a_q`` to ``chk_ctl_c_q``). A lost or invented restart
would hang the drain on a killed row or rewind the sequencer to a wrong row.
A disagreement raises ``chk_state_fix`` for one cycle, and a flip of
``chk_state_fix`` itself only loses or adds one repair count.

An upset in a voted register is repaired and harms no row, so software must not
see an uncorrected error for it. We OR ``seq_vote_fix``, ``sbuf_vote_fix``,
``drn_vote_fix`` and ``chk_state_fix`` into ``ctl_vote_fix`` of
``erm_apb_regs``, where it counts in ``CNT_CORR`` and sets ``INT_STATUS.corr``.
The error log and ``CNT_UNCORR`` are not touched. Repairs in several units in
the same cycle count once, and a repair and a replay-corrected retire in the
same cycle count twice.

A drain timeout (``drn_hol_err``) is handled like a history error. The checker
kills the whole history in that cycle and one cycle later restarts at
``drn_exp_*``, which has already moved past the given-up row, or only clears
the history when that row is the sequencer's next one. The timeout is logged as
type 16 with the slot, row and tag of the given-up row (``drn_hol_slot``,
``drn_hol_row``), and a poisoned restart that follows it is logged as type 16
too. The voted bit ``chk_pend_hol_q`` remembers which of the two started the
pending restart.

When several uncorrected events meet in one cycle the checker logs the first in
the order FIFO, control state, drain timeout, history, oldest poisoned row, and
sets the log's multi bit so that the overflow bit of the log is set.

Drain
-----

At arrival (tap 36) the drain compares the stage 7 row with the history. When
the history holds a live row and the arriving sideband is invalid, has a parity
error, or names another slot, row or ISN, the drain registers a ``LOST``
record, and the checker restarts or poisons that row like any other detection.
A row whose valid bit or identity was lost in flight is therefore known to be
missing in the very cycle it should have arrived.

At acceptance (tap 38) the row is written when the history entry is valid,
live, and is the drain's expected (slot, row), and either the row did not fail
(its ``failed`` bit and the arrival check are clear) or the entry is poisoned.
A poisoned beat has zero data and adds no flags. Anything else is dropped. A
row whose slot was already replayed and which was lost in flight is therefore
written as a poisoned beat in its own place.

Accepted rows go to the 64-row result FIFO, which holds data, byte parity and
the TUSER fields, or straight to the output register when the FIFO is empty and
the register is free (the bypass). Parity is checked at the FIFO read. The
drain keeps the per-slot M and tag from ``seq_alloc_*`` in its slot table, sets
TLAST on row M-1, and retires the slot when the TLAST beat is taken. Credits
(64 at reset) are taken by ``seq_cred_take`` and returned one per beat taken on
the result port.

The slot table is walked twice. The expected row walks it at acceptance, and
a second pointer (``drn_ld_slot_q``, ``drn_ld_row_q``) walks it again as beats
enter the output register. Beats reach the output register in exactly the
order the drain took them, so the two walks see the same rows, and the second
one gives each beat its row, tag and TLAST and names the slot to retire. The
FIFO still stores these fields under its parity check, and the bound checker
compares them with the walk for every beat that passes the check.
A flip in a stored beat therefore poisons that beat and nothing else. Taking
TLAST or the slot from a beat that has just failed its check could cut an
instruction short, retire it twice or free another slot.

The FIFO holds each row's own flags, which are zero for a row poisoned at
acceptance. The instruction's flags are accumulated only as beats enter the
output register, after the FIFO read check, so a beat poisoned at the read adds
nothing to the beats after it. For example, if only row 1 of a four-row
instruction raised inexact and its beat fails parity at the FIFO read, beats 1
to 3 leave with inexact clear.

The slot table (``drn_slot_tab``) holds every entry (last row and tag) three
times, and each copy has its own parity bit. A parity error in any copy, or any
difference between the copies, poisons every row of the instruction accepted
from then on and raises ``drn_state_err`` for each of them, which the checker
logs as type 15. The last row and the tag are taken from the vote of the three
copies when every parity is good, and otherwise from the first copy with good
parity, so the instruction still ends on its own TLAST. For example, if bit 1
of the last row of a four-row instruction (3) flips after row 0 is accepted,
rows 1 to 3 leave poisoned and row 3 carries TLAST. Two flips in one entry are
covered, three are not. With at most two flips in an entry, the vote and the
parity pick both return the entry as written, so the two walks agree whenever
each of them reads it.

Result parity
~~~~~~~~~~~~~

Every result beat leaves with its own parity in TUSER (interface document,
section "Result TUSER"). The data byte parity is the byte parity that stage 7
generated when it packed the row (``drn_ppar_in``, 64 bits in LP and 32 in DP).
It is carried through the arrival registers, the result FIFO and the output
register (``drn_out_dpar``) and is never generated again, so a flip anywhere
from stage 7 to the port leaves a beat whose parity does not match. The DP
build drives the upper 32 parity bits to zero with the upper 256 data bits. A
beat zeroed by a failed check gets zero data parity.

``upar`` is generated over the TUSER fields and TLAST that enter the output
register, in the cycle of the drain's last check of the beat (the FIFO read
check or the bypass check), and is kept in ``drn_out_upar``. It must cover the
poison bit that this check sets, which is why it cannot be made earlier. The
row, tag and TLAST come from the second walk of the slot table and are ready
early in the cycle, so only the poison and flag bits wait for the FIFO read
check, and they enter the parity tree last. Because ``upar`` covers TLAST, a
flipped TLAST in the output register reaches the writeback as a parity error
and not as a misframed instruction.

The retire never reads TLAST from the port. When a beat enters the output
register, the drain also loads its TLAST and slot into ``drn_ret_last`` and
``drn_ret_slot`` in the voted control state. The retire is ``drn_out_valid``
and ``drn_ret_last`` with ``m_r_tready``, and names ``drn_ret_slot``. All
three fields are voted, and the vote sits on flops ahead of the TREADY gate,
so the retire still comes in the cycle the TLAST beat is taken and the
sequencer's timing is unchanged. A flip in one copy is outvoted and counted as
corrected, so it can neither free a slot early, free the wrong one nor lose a
retire. For example, if copy b of ``drn_ret_last`` flips to 1 while row 2 of a
four-row instruction waits on the port, the vote still reads 0, nothing
retires when the beat is taken, and ``CNT_CORR`` goes up by one. The receiver
cannot see a wrong retire, which is why these bits are voted rather than put
under ``upar``.

The output register is still after the last check of the block. It drives the
port straight from flops so that the receiver has the whole cycle, and with the
port ready every beat stays exactly one cycle in it, so any check inside the
block would answer after the beat has left. A flip there is detected by the
receiver's parity check instead. The TUSER and TLAST bits of the register
(``drn_out_dpar``, ``drn_out_upar``, ``drn_out_meta``) have the asynchronous
reset, so ``m_r_tuser`` and ``m_r_tlast`` read zero from reset to the first
beat. The data bits (``drn_out_data``) have no reset.

The poison and flag bits of the output register also drive
``drn_retire_poison`` and ``drn_retire_flags``, and they are not voted. A flip
of them while the TLAST beat waits is seen by the receiver, but it can also
change whether a replayed instruction counts as corrected and can set a bit of
``FLAGS``. No beat and no slot changes.

Voted drain state
~~~~~~~~~~~~~~~~~

The drain's control registers are voted in three copies (``drn_ctl_a_q`` to
``drn_ctl_c_q``) like the sequencer's. A disagreement raises ``drn_vote_fix``
for one cycle and is counted as corrected. ``drn_state_err`` reports only a
slot table error on an accepted row.

.. list-table::
   :header-rows: 1

   * - Registers
     - Protection
   * - Expected slot and row, flags accumulator, arrival record, valid and
       failed bits of A1 and A2, FIFO pointers, count, read and output valid,
       credit count, retire poison accumulator, wait counter,
       ``drn_live_cnt``, ``drn_open_cnt``, timeout report, FIFO error report,
       ``drn_state_err``, output side slot and row (``drn_ld_slot_q``,
       ``drn_ld_row_q``), TLAST and slot of the beat in the output register
       (``drn_ret_last``, ``drn_ret_slot``)
     - Three copies
   * - Slot table (``drn_slot_tab``)
     - Three copies with parity each, the beats leave poisoned
   * - Sideband delay to the partial (``drn_sb_dly``)
     - Sideband parity, a ``LOST`` record
   * - Data, parity and flags of A1 and A2
     - Byte and flags parity, checked at the FIFO write and read
   * - Output register (``drn_out_*``)
     - Result parity in TUSER over data, metadata and TLAST, checked by the
       receiver
   * - ``drn_vote_fix_q``
     - None. A flip adds or loses one corrected count and changes no beat.

Bounded wait
~~~~~~~~~~~~

The drain must never wait for ever, and the order of the beats must hold even
when a row copy vanishes without any check seeing it. That takes two upsets
(for example the live and the parity bit of one history entry), so it is
outside the single-upset model, but a stopped block is the worst outcome we can
give the execution unit.

The drain counts in ``drn_wait_cnt`` the cycles in which it waits for an
expected row that the sequencer has already issued. The count clears on every
acceptance and in every cycle in which the expected row counts as not issued,
so waiting for operands, credits or the result port never counts. When the
count reaches ``ERM_DRN_WAIT`` - 1 without an acceptance, ``drn_hol_fire``
writes the expected row as a poisoned beat through the normal acceptance path
(zero data, no flags, tag and TLAST from the slot table) and moves the expected
row on. ``drn_hol_err`` reports it in the next cycle, and the checker flushes
and restarts from the next row. Rows of younger instructions that went by in
the meantime were dropped and come again in order after the restart.

The expected row counts as not issued while it equals the sequencer's next row
(``seq_next_slot``, ``seq_next_row``), compared without ``seq_next_valid``,
unless every slot is issued and an instruction is still open. With all ten
slots issued the pointer wraps onto row 0 of the oldest slot, and the drain may
then wait there either for a lost copy of that row, or for the next command in
that slot while the result port stalls. Two voted counts tell the cases apart.
Both go up with the credit take that the sequencer makes with the first row of
every instruction.

==================  ==============  ================================================
Count               Up              Down
==================  ==============  ================================================
``drn_live_cnt``    Credit take     Retire
``drn_open_cnt``    Credit take     Last row of the instruction taken at the drain
                                    (accepted or given up)
==================  ==============  ================================================

Every slot is issued when ``drn_live_cnt`` equals ``ERM_SLOTS``, because the
rows of an instruction issue back to back once its credits are taken. The
expected row then counts as issued when ``drn_open_cnt`` is not zero, because
the drain still waits for a row of a started instruction. When the drain has
taken every instruction whole and waits in the oldest slot for the next
command, ``drn_open_cnt`` is zero and the wait does not count. Below ten
started slots the rule is the plain compare. The wait for a row that is not
yet issued has no bound, because it waits for the operand ports or the result
port.

``ERM_DRN_WAIT`` is 88 cycles, the history depth plus the replay budget. With
one fault the longest wait is a replay from the last check point or a history
error at the acceptance tap, both about two trips from issue to acceptance. A
timeout with an unknown cause does not repair everything. The cases beyond one
upset are listed in the interface document, section "Fault model".

Budgets
-------

The replay budget runs from the cycle a check fires to the replayed beat on the
port. The requirement is 48 cycles. The DP replay is one cycle longer because
M_LAT is 3.

=============================================  ======
Step (LP)                                      Cycles
=============================================  ======
Check fires, record registered                 1
Checker decision, restart registered           1
Sequencer presents the restart row             1
Hold RAM read to stage 0                       2
Multiplier ahead of the partial (M_LAT)        2
Eight stages (8L)                              32
Arrival to acceptance                          2
Output register                                1
Total                                          42
=============================================  ======

At repeat count 8 a slot lives 59 cycles in LP: 8 for the operands, 2 for
allocation and the issue decision, 8 to issue its rows, 39 from issue to the
last beat and 2 to retire and reallocate. Ten slots cover 80 cycles. The result
FIFO of 64 rows covers the 39 cycles from issue to output plus a full
instruction, so issue never waits for credit while the result port is ready.

Registers and reset
-------------------

The registers are specified in the interface document, section "Registers".
The reset synchronizer ``erm_rst_sync`` in ``erm_ctl`` releases the internal
reset ``rst_n_sync`` two edges after ``rst_n`` rises, and drives both the
control part and the stage array. It contains three two-flop chains and an
AND-OR majority vote, so an upset in one flop neither resets the block in
traffic nor holds it in reset. The chains are cleared asynchronously by
``rst_n``, so the internal reset still asserts at once, and the vote cannot
glitch when only one chain changes or all three rise together.

Every control register is reset. Datapath registers are not, because their
contents are ignored until a valid row loads them. This includes the drain's
output data, TUSER and TLAST, which are unknown out of reset while
``m_r_tvalid`` is low. The ready outputs are gated by a registered out-of-reset
flag, so they stay low in the cycle the internal reset is released.

Synthesis
---------

``make synth`` runs seven parts in this order: ``cell_lp``, ``cell_dp``,
``lp_stage``, ``dp_stage``, ``ctl``, ``lp_top``, ``dp_top``, and ``make
synth-PART`` runs one. Every part runs the stock OpenROAD flow for ASAP7 from
the one configuration ``syn/config.mk``, with the part named by ``ERM_PART``
and its results in ``build/synth/PART``. ``syn/report.py`` prints the figures
of each part, and the README gives them.

================  ====================================  ====================================
Part              Top and parameters                    Contents
================  ====================================  ====================================
``cell_lp``       ``erm_cell_lp``                       One LP lane cell, with a table of its
                                                        units and a timing model of the cell
``cell_dp``       ``erm_cell_dp``                       The same for DP
``lp_stage``      ``erm_syn_stage``, VARIANT 0,         ``erm_stage`` with four LP cells and
                  LANES 4                               its ``erm_bhold``
``dp_stage``      ``erm_syn_stage``, VARIANT 1,         ``erm_stage`` with one DP cell and
                  LANES 1                               its ``erm_bhold``
``ctl``           ``erm_ctl``, VARIANT 0, LANES 16      ``erm_rst_sync``, ``erm_seq``,
                                                        ``erm_stage_buf`` with its hold RAMs,
                                                        ``erm_chk``, ``erm_drain`` with its
                                                        result FIFO, ``erm_apb_regs``
``lp_top``        ``erm_dpas``, VARIANT 0, LANES 16     The whole block with the lane cell as
                                                        a black box
``dp_top``        ``erm_dpas``, VARIANT 1, LANES 4      The same for DP
================  ====================================  ====================================

The ``ctl`` part is the RTL module ``erm_ctl`` itself, so it cannot drift from
the top. Only the stage parts have a wrapper, ``syn/erm_syn_stage.v``. The cell
parts synthesize the lane cell alone and write its timing model at the slow
corner (OpenSTA ``write_timing_model``). The full-size tops are synthesized
with the lane cell as a black box, so the cell is synthesized once. The flow's
database step needs a layout view of every instance, which the black box
lacks, so the top netlist is timed by OpenSTA alone with the cell's model in
place of each cell, against the same SDC. That times every path of the top
outside the cells, and each path into or out of a cell up to its first or from
its last register. Paths inside the cell are timed in the cell part. The
flow keeps a module as its own hierarchy when its estimated gate count is over
a limit, and Yosys stops on a black box that has no count, so
``syn/blackbox_cost.tcl`` gives the cell the cell count of its cell part (run
by the flow's ``SYNTH_CANONICALIZE_TCL`` hook). Each black-box instance
keeps the shared localparams as instance parameters, which the OpenSTA netlist
reader rejects, so OpenSTA times a copy of the netlist without them
(``build/synth/PART/sta_netlist.v``).

The report lists cells and flops per module, the largest register groups, the
macros, the worst slack, the ten worst paths, the named port paths and the
count of the voted copies. It fails when a report or one of its sections is
missing, when a line cannot be parsed, when any endpoint misses 2.5 ns, when a
named port path misses hold, and when a voted copy has lost a flop.

Flow settings
~~~~~~~~~~~~~

The flow reads the RTL with slang and synthesizes hierarchically. Modules below
1,000 NAND2 equivalents are merged into their parent (the platform default),
except in ``dp_stage``, where the limit is 100 so that the 3B adder
(``erm_fma_dp_triple``) stays a module of its own and can be counted. Note that
a kept module is optimized on its own, so constants and unused outputs do not
cross its ports, and a lower limit gives a higher count. The residue trees fall
under the limit and are counted in the unit that contains them.

``SYNTH_ARGS = -noabc`` removes only the generic ABC pass inside the Yosys
``synth`` script. The flow still maps every module with its own ABC speed
script against the slow-corner library at the SDC clock period, and adders
still get the flow's Kogge-Stone carry map. ``ADDER_MAP_FILE`` is empty, so
full adders are not mapped to the library's slow FA cells. Synthesis and timing
use the slow corner (``CORNER = WC``), and the fast corner is loaded for hold.

Every array over 4,096 bits is built from ASAP7 register-file macros by
``erm_ram_1r1w`` when ``ERM_RAM_MACRO`` is defined, which the configuration
does. The wrapper picks the smallest macro deep enough and places copies side
by side to cover the width. Smaller arrays, and the held B store, stay in
flops. The macros register their read data on the read clock, exactly as the
behavioral array does.

=============  ==============  ==============  ===========================
Array          LP rows x bits  DP rows x bits  Macro
=============  ==============  ==============  ===========================
A hold RAM     80 x 288        80 x 576        ``fakeregfile_128x64``
C hold RAM     80 x 576        80 x 288        ``fakeregfile_128x64``
Result FIFO    64 x 598        64 x 598        ``fakeregfile_64x64``
=============  ==============  ==============  ===========================

``syn/models`` holds simulation models of the ASAP7 register files, written
from their Liberty views, since the PDK's own models do not match the Liberty
pins. ``make synth-ram-sim`` runs the staging unit testbench with the hold RAMs
built from these models.

Constraints
~~~~~~~~~~~

``syn/erm_syn.sdc`` is shared by all parts. The interface specification gives
no port timing, so the port delays are our own budget, and the same numbers
serve the block ports and the cut between parts.

==========================  ===========  ===============================================
Constraint                  Value (ps)   Reason
==========================  ===========  ===============================================
Clock ``clk``               2,500        400 MHz
Input delay, max and min    500 and 50   Clock to output of the driving flop and the
                                         wire, a fifth of the cycle
Output delay, max and min   500 and 0    Wire and setup of the receiving flop
False path from ``rst_n``                Only in ``ctl`` and the full-size tops, where
                                         ``rst_n`` clears the synchronizer chains
==========================  ===========  ===============================================

Every other input and output has both delays, so ``check_setup`` in
``syn/sta.tcl`` finds no unconstrained endpoint, and the report fails if it
does. The port delays are counted from the clock pin of a register of the part
(``-reference_pin``), because the registers on the other side of every port are
on the same clock tree, and after clock tree synthesis an ideal reference would
take the whole insertion delay out of the hold margin of every input. Before
placement the clock is ideal and there are no wire loads.

In ``ctl`` and the tops, ``rst_n`` only clears the three synchronizer chains
and its release is synchronized, so the port is a false path. In the stage and
cell parts ``rst_n`` stands for the synchronized reset that ``ctl`` drives out
on ``rst_n_sync``, so it keeps the port delays of every other input, and its
recovery and removal at the part's registers are real paths. The SDC tells the
cases apart by ``DESIGN_NAME``.

Before placement no reset net is buffered. In ``ctl`` the synchronized reset
reaches every reset pin of the part and the ``rst_n_sync`` port on one net, so
its recovery paths and the path to that port fail. ``syn/sta.tcl`` therefore
prints the worst recovery slack and the worst slack to ``rst_n_sync``,
switches recovery and removal checks off, and takes the port out of the
timing, so data pins only are timed. The report prints both figures as not
counted. In the layout the reset tree is
built, and ``syn/pnr.tcl`` reports recovery and removal at both corners after
routing. ``syn/pnr_check.py`` fails a part whose figure is missing or negative.

An operand port frames every beat in the cycle it is taken, and the done or bad
pulse sets the slot record and moves the fill pointer at the same edge, so the
port inputs reach the sequencer's voted state in one cycle. For ``ctl`` the
timing run reports the worst setup path (slow corner) and hold path (fast
corner) from each operand port's inputs through its ``sbuf_Xdone`` and
``sbuf_Xbad`` nets into a register. The pairs are listed in ``ERM_STA_PORTS``
in ``syn/config.mk``. We go through the driver pin of each net, because
``-through`` on the net itself crashes the OpenROAD build we use.

Voted copies
~~~~~~~~~~~~

Yosys merges flops that have the same clock, reset and input, so the three
copies of a voted register would become one set of flops and every vote would
pass with nothing behind it. Every block that loads voted copies therefore
carries the ``keep`` attribute, and the report counts the copies after every
synthesis run. The count takes the RTL that synthesis started from (the flow's
``1_1_yosys_canonicalize.rtlil``), runs ``proc`` on it and lists every register
with its width. A voted register is found by its name, as three registers in
the same instance named ``X_a_Y``, ``X_b_Y`` and ``X_c_Y``. In ``ctl`` these
are ``seq_ctl_X_q``, ``slt_rec_X_q``, ``chk_ctl_X_q``, ``drn_ctl_X_q`` and the
``vote_X_q`` registers of the staging (framing and slice of each port, read
pipeline, out-of-reset flag). The report then looks in the mapped netlist for a
flop of every bit index of every copy, by its full instance path. The part
fails if one flop is missing from any copy, and ``ctl`` also fails if no voted
register is found at all. The reset chains, the stage's failed bits and the DP
sum sign are held under other names and are not counted.

``make synth-keep-check`` shows that the count can fail. It copies ``rtl/`` and
``syn/`` to ``build/synth/nokeep``, deletes every ``(* keep *)`` line from the
copy, synthesizes ``ctl`` from it and passes only if the report fails on merged
copies. The product RTL is never changed by this target.

Layout
------

``make pnr`` takes each layout part through the OpenROAD flow one after
another, from ``syn/config.mk`` and ``syn/erm_syn.sdc``, and ``make pnr
ERM_PART=ctl`` takes one. After routing, ``syn/pnr.tcl`` reads the routed
database with its extracted parasitics, and ``syn/pnr_check.py`` fails the
part on a missing report section, an unparsed line, an unrouted net, a router
DRC violation, a negative setup, hold, recovery or removal slack at WC or BC,
or a port without both a minimum and a maximum delay in the routed SDC. The whole block does not
fit in the memory of the build machine, so it is laid out part by part and the
stage parts at one lane. The parts run one at a time for the same reason.

=============  =============================================================
Part           Size laid out
=============  =============================================================
``ctl``        ``erm_ctl`` of the LP build, 16 lanes (full size)
``dp_stage``   1 lane
``lp_stage``   1 lane
=============  =============================================================

``ctl`` has about 4,600 port bits. At 35% utilization the pins of one side
took six a micron on one layer and global routing overflowed at the die edge,
so ``ctl`` is laid out at 25% (a die of 220 um a side in ``make pnr
ERM_PART=ctl``) with its pins on two layers in each direction, M4 and M6 for
the horizontal ones and M5 and M7 for the vertical ones.

The DP stage part is at the memory limit, so its placement is neither
routability- nor timing-driven. Nets that span all lanes, such as the bank
select, have a fraction of their full-size fanout in the stage parts.
