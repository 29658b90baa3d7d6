Ermine-DPAS design
==================

Ermine-DPAS keeps B stationary in an array of 8 stages by 16 lanes and streams
rows of A and C through it, one row per cycle. The array never stalls. Every
row travels with a sideband that names it, and every check on the way marks the
row as failed and sends a record to the checker, which either restarts the
instruction from its held operands or poisons the row. The drain puts rows back
into command order, waits for each row's last verdict, and writes the result
beats.

The binary64 build uses the same top, control, staging, checker, drain and
registers. Only the lane cell and the port widths differ. Shared constants live
in ``rtl/erm_dpas_defs.vh``, which every module includes inside its body.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``erm_dpas``
     - Top level, reset synchronizer, wiring of the stage chain
   * - ``erm_seq``
     - Command queue, decode, slot queue, credits, issue, segments and preload
       marks, restart, retire
   * - ``erm_seq_slots``
     - Slot records and operand fill pointers
   * - ``erm_stage_buf``
     - Operand register slices, byte parity, TID and TLAST framing, A and C
       hold RAMs, routing of B beats
   * - ``erm_bhold``
     - Held B store of one stage and its two B banks with slot tags
   * - ``erm_stage``
     - One stage across all lanes: A skew, sideband pipeline and parity, bank
       select and tag check, step controls, detection records
   * - ``erm_cell_lp``
     - One LP lane of one stage: unpack, multiplier, align and add, round
   * - ``erm_unpack_lp``, ``erm_mul_lp``, ``erm_align_lp``, ``erm_round_lp``
     - Parts of the LP cell
   * - ``erm_chk``
     - Issue history, detection filtering, restart and poison decisions, error
       log events
   * - ``erm_drain``
     - Arrival check, acceptance, result FIFO, output register, credits, retire
   * - ``erm_apb_regs``
     - Registers, counters, error log, interrupt
   * - ``erm_ram_1r1w``, ``erm_rst_sync``
     - RAM and reset synchronizer wrappers

Cycle numbering
---------------

All timing is counted from the issue cycle t0 of a row copy, the cycle in which
the sequencer presents the row's hold RAM address (``seq_iss_*``). The LP
numbers are below. M_LAT is 2 for LP and 3 for DP, and every other figure
follows from it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - t0
     - ``seq_iss_*`` valid, the address is at the A and C hold RAMs, the row
       enters the issue history
   * - t0 + 1
     - RAM read data registered
   * - X = t0 + 2
     - Row sideband ``seq_sb`` and A beat at stage 0, step M0
   * - X + 4s + j
     - Stage s, step j (M0 = 0, M1 = 1, P0 = 2, P1 = 3, P2 = 4, P3 = 5)
   * - X + 2
     - C (or zero) at stage 0 as its incoming partial, step P0
   * - X + 4s + 6
     - Stage s output partial, which is stage s+1's P0
   * - X + 32 = t0 + 34
     - Stage 7 sideband output at the drain
   * - X + 34 = t0 + 36
     - Stage 7 partial at the drain (arrival, A0)
   * - t0 + 38
     - Acceptance decision (A2)
   * - t0 + 39
     - Result beat valid on the port when the FIFO is bypassed

A record registered at the end of stage s step j is seen by the checker in
cycle t0 + 3 + 4s + j, and the drain's record in t0 + 37. The issue history
(below) is a shift register in which entry h[d] holds the row issued d cycles
ago, so each record is matched to its row by the fixed tap
``ERM_REC_BASE + 4s + j``, and the drain uses taps 36 (arrival) and 38
(acceptance). For reduced ``STAGES`` the drain taps become
``ERM_RD_LAT + 4(STAGES-1) + M_LAT + L`` and two more.

Row sideband
------------

The sideband is 34 bits with even parity in bit 33. Field positions are the
``ERM_SB_*`` constants.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 0
     - A row is present
   * - ``slot``, ``row``, ``isn``
     - 4:1, 7:5, 15:8
     - Identity of the row copy, ISN counts issued copies modulo 256
   * - ``fmt``, ``in_flush``, ``out_flush``, ``a_signed``, ``b_signed``
     - 19:16, 20 to 23
     - Modes from the command
   * - ``bsel``
     - 24
     - B bank used by the row's segment
   * - ``first``, ``last``
     - 25, 26
     - First and last row of the instruction
   * - ``pre_valid``, ``pre_slot``, ``pre_bank``
     - 27, 31:28, 32
     - Preload mark, independent of the row fields in the same cycle
   * - ``par``
     - 33
     - Even parity over bits 32:0

Parity is checked at the input of every stage in every cycle, whether or not a
row or preload is present, and at the drain. A sideband with a parity error is
never trusted: the record goes to the checker, which names the row from the
issue history.

Sequencer
---------

Commands enter a 4-entry queue. Each entry is split in two. The key of the
command (``tag``, ``rep`` and ``c_zero``) is held with the voted control state
described below, and the other 52 bits are held in ``seq_cq_data_q`` with one
parity bit in ``seq_cq_par_q``. The head is decoded and allocated the next slot
when one is free. Slots are allocated and retired in order, so they form a
circular queue of ten and the age order of two slots follows from the head
pointer. At allocation the slot records the modes, M, tag, C = 0, and a slot
poison bit that is set for an illegal command or a command queue parity error.
A parity error can only come from the modes, ``fmt`` or a reserved bit, so the
slot still takes its packets by the right tag and beat counts and issues M
poisoned rows. Every later instruction is unaffected.
The records live in ``erm_seq_slots`` together with the operand done bits and
the credit bit of each slot. The allocation is announced on ``seq_alloc_*`` to
the drain and the checker.

For each operand port the sequencer points at the oldest allocated slot that
lacks the operand (``seq_Xfill_*``, with the beat count and tag). The staging
unit answers with ``sbuf_Xdone`` when the packet has been taken and
``sbuf_Xbad`` when it was short or long, which sets the slot poison bit. A C
pointer skips slots with C = 0, which are complete for C at allocation.

An instruction becomes issuable when its slot holds A, B and C, it is the
oldest instruction not yet fully issued, and the drain shows at least M free
credits (``drn_cred_avail``). Credits are taken once per instruction
(``seq_cred_take`` with ``seq_cred_num`` = M) in the cycle its first row
issues and are never taken again by a replay.

Rows issue one per cycle in command order, in segments. A segment is a run of
consecutive rows of one instruction: the whole instruction, or after a restart
its rows from the failing one on. Each segment uses one B bank (``bsel``),
and segments alternate banks. A segment's preload mark (``pre_valid``,
``pre_slot``, ``pre_bank``) enters stage 0 exactly ``ERM_B_LOAD`` = 2 cycles
before the segment's first row, so it is on ``seq_sb`` in the cycle the first
row is presented on ``seq_iss_*``. Two rules keep the banks consistent:

* A preload into bank x is never earlier than the last row of the previous
  segment that used bank x (the same cycle is allowed).
* A normal segment starts at least max(rows of the previous segment,
  ``ERM_B_LOAD``) cycles after the previous segment's start.

The row copy gets the next ISN and the slot poison bit (``seq_iss_poison``).

A restart (``chk_restart_*``) arrives registered, in cycle R. The row that the
sequencer presents in cycle R is dropped (the checker kills its history entry),
and the sequencer moves its issue pointer to the restart row. In cycle R + 1 it
presents the restart row and sends the new segment's preload mark on
``seq_sb``, exactly as for the first row of a normal segment. A segment counts
for bank alternation from the cycle its preload mark is sent, even when a
restart cuts it before its first row. With ``chk_restart_poison`` set, the slot
poison bit of the restart slot is set before the rows are reissued. Younger
instructions already issued simply issue again after it.

``drn_retire_*`` frees the oldest slot. ``seq_idle`` is high with an empty queue
and no slot in use.

``seq_next_slot`` and ``seq_next_row`` give the issue pointer to the checker.
``seq_next_valid`` is high when that row has not been issued yet, which is the
case unless a segment is open, a row is presented on ``seq_iss_*`` in this
cycle, or all ten slots are issued and the pointer has wrapped onto the oldest
one. The checker uses it after a history parity error (see the checker
section). The drain compares the pointer alone, without ``seq_next_valid``,
for its bounded wait (see the drain section).

The sequencer's control registers are kept in three copies (``seq_ctl_a_q``,
``seq_ctl_b_q``, ``seq_ctl_c_q``), and so are the slot records (``slt_rec_a_q``,
``slt_rec_b_q``, ``slt_rec_c_q`` in ``erm_seq_slots``). In every cycle the copies are
voted bit by bit, the next state is computed from the vote and all three
copies load it, so a flip in one copy is outvoted at once and overwritten at
the next edge. A cycle in which the copies of either group disagree raises
``seq_vote_fix`` for one cycle in the next cycle, however many bits differ. The
pulse goes to the register block, which counts it as a corrected error (see the
checker section). ``seq_state_err`` reports only a command queue parity error.

We vote rather than check parity because none of these registers can be
rebuilt after a flip. A wrong issue pointer or slot tail would skip, repeat or
reorder rows, and a wrong credit request would hang the block or overflow the
result FIFO. Parity with a poisoned slot is not enough for the slot records,
because a record is used in the same cycle as it is checked. A flipped M would
make the sequencer issue a different number of rows than the drain waits for,
which hangs the block, and a flipped credit bit would take credits twice or
never. The same holds for the key of a queued command. With the key under
parity, a flipped tag made every packet of the instruction a stray and the
ports waited for good, and a flipped ``rep`` or ``c_zero`` would have set the
beat count or the C packet wrong. No fill pointer can recover the key from the
stream, because a C packet that is not expected looks the same as the C packet
of the next instruction. Voting adds two gate levels in front of the next-state logic, in
parallel with the vote of the issue pointer that selects the record, and needs
no parity prediction for the counters. The ``keep`` attribute on the register
blocks stops synthesis from merging the copies. The records take 750 flops for
ten slots of 25 bits, against 290 with parity. The queue keys take 144 flops
for four entries of 12 bits, against 48 unprotected in ``seq_cq_data_q``.

.. list-table:: Sequencer control state
   :header-rows: 1

   * - Registers
     - Protection
   * - Command queue keys (``tag``, ``rep``, ``c_zero`` of each entry), write
       and read pointers and count
     - Three copies
   * - Slot head, tail, count and in-use bits
     - Three copies
   * - Operand fill pointers (valid, slot, tag, beats)
     - Three copies
   * - Allocation notice (``seq_alloc_*``)
     - Three copies
   * - Issue pointer (slot, row, open, age), spacing counter, bank bit, ISN
       counter
     - Three copies
   * - Issue outputs (``seq_iss_*``), credit request (``seq_cred_*``)
     - Three copies
   * - Slot records (modes, M, tag, C = 0, poison, operand done and credit
       bits)
     - Three copies
   * - Command queue entries, other bits (``seq_cq_data_q``, ``seq_cq_par_q``)
     - Parity, the slot is poisoned
   * - Modes of the issued row, sideband registers
     - Sideband parity at stage 0
   * - Out-of-reset flag
     - None. It is set in every cycle, so a flip lowers ``s_cmd_ready`` for
       one cycle.
   * - Event registers (``seq_illegal_evt``, ``seq_state_err``,
       ``seq_vote_fix``)
     - None. A flip loses or adds one report and changes no row.

The sequencer unit test (``make unit-seq``, phase ``cmdflip``) flips each of
the 64 command bits and the parity bit once, every flip in another command
while it waits behind the queue head. A key bit is flipped in one of the three
copies and must give one ``seq_vote_fix`` pulse and an exact instruction. Any
other bit must give one ``seq_state_err`` and a type 15 log, and every row of
that instruction must issue poisoned. In both cases the fill pointers must
carry the command's own tag, beat count and C = 0, and every later instruction
must issue unchanged. In the last run the 65 flips gave 12 repairs and 53
poisoned instructions, and all 180 commands retired. The bound checker
(``erm_seq_sva``) keeps its own copy of every accepted command and asserts the
same rules for the allocation notice, the fill pointers and ``seq_iss_czero``
(``a_alloc_key``, ``a_afill_key``, ``a_bfill_key``, ``a_cfill_key``,
``a_issue_czero_key``), and that a parity error is reported once and poisons
every row of its instruction (``a_parity_event``, ``a_parity_poison``).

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
pointer by the next cycle. If another slot needs the operand, its pointer is
valid then and the port takes the next beat without a bubble. If none does
(for example with ``CTRL.enable`` clear and every accepted instruction filled),
``TREADY`` is low and the next beat waits on the port. A beat is therefore only
ever taken for the slot that owns it. Framing the head of the slice instead
would let the port take a beat in the cycle the previous packet ends, before it
is known whether any slot needs it.

The slice records the slot with the beat, because the pointer has usually
moved on by the time the beat is written. For B the slice is the register that
drives the held B write (``sbuf_bwr_*``) to all stages, so a B beat reaches the
held stores one cycle after it is taken. An A or C row is written one cycle
after its beat is taken, which for the last row is one cycle after the done
pulse. The sequencer issues a slot's first row no earlier than two cycles after
the slot's last done pulse, so the row is in the RAM before it is read. The
bound checker asserts this for A (``a_a_issue_unwritten``) and for C.

The staging control registers are kept in three copies and voted in the same
way as the sequencer's, with ``erm_stage_buf_vote``. A flip in one copy is
outvoted at once and repaired at the next edge. A cycle with any disagreement
raises ``sbuf_vote_fix`` in the next cycle, and the register block counts it
together with ``seq_vote_fix`` and ``drn_vote_fix``. Parity would not do here,
because a flipped slot, beat or write bit moves good data with good parity to
the wrong place. For B that means the wrong stage or slot of the held store,
which the bank tag cannot see because the tag comes from the preload mark.

.. list-table:: Staging control state
   :header-rows: 1

   * - Registers
     - Protection
   * - Framing state and beat count of each port (``u_frame.u_vote``)
     - Three copies
   * - Write bit, slot and beat of each slice (``u_skid.u_vote``), which for
       B is the held B write
     - Three copies
   * - Read pipeline (valid, C = 0 and C address for t0 + 1 to t0 + M_LAT + 1)
     - Three copies
   * - Out-of-reset flag
     - Three copies
   * - Beat data and parity in the slices, A and C rows read from the RAMs
     - Byte parity, checked at stage 0 (types 1, 2 and 4)
   * - Event registers (``sbuf_pe_q``, ``sbuf_vote_fix_q``)
     - None. A flip adds or drops one report and changes no operand.

The staging unit test (``make unit-stage_buf``) checks that a beat is only
taken while its own fill pointer is current, including the beat that follows a
packet's last one when no further pointer is due. It then flips every bit of
every voted copy and of the three reset chains in traffic, each at least twice,
and expects no change to any write, read or packet end, an internal reset equal
to a plain two-flop reference, and exactly one ``sbuf_vote_fix`` pulse per flip
of a voted copy. A flipped event bit must read inverted for one cycle. The
bound checkers are switched off during the flips, because under Verilator they
disagreed with the RTL after a flip made through VPI (``a_vote_fix_exact``).
In the last run there were 392 flips of voted copies and reset chains with 380
repair pulses (the other 12 were reset chain flips) and 24 event flips.

The A and C hold RAMs have 80 rows of data and byte parity. The A row is read
with the issue address at t0 and reaches stage 0 at t0 + 2. The C row is read
with the same address M_LAT cycles later, at t0 + M_LAT, and its registered
data, or zero with good parity for C = 0, reaches stage 0 at t0 + 2 + M_LAT.
Only the 7-bit address, the C = 0 bit and a valid bit are delayed, not the
576-bit row. The late read is safe because a slot is never refilled before it
retires, which is long after its last row copy has been read. The data keeps
its byte parity from the port to stage 0, and a restart changes nothing here
because it reissues rows through the same path.

Held B and banks
----------------

Every stage has a held B store of one entry per slot (LP 16 lanes of 32 bits
plus byte parity, kept as two half-lane flop arrays of 2,880 bits each) and two
banks. B beat s is written to stage s's store (DP: beat b to stages 2b and
2b+1). When a preload mark is at the stage's M0, the store entry of
``pre_slot`` is read and registered in that cycle and written into bank
``pre_bank`` at the end of the next cycle, together with the slot number and its
parity as the bank tag. A row at M0 uses the bank named by ``bsel``, and the
stage compares the bank tag with the row's slot. A mismatch or tag parity error
is a ``BTAG`` detection, so a lost or misdirected preload can never pass
silently.

Stage
-----

A stage takes the row sideband and the A beat at M0 and passes both to the next
stage four cycles later through its skew registers, which keep the beat's byte
parity. It takes the incoming partial at P0 and registers its output at the end
of P3.

.. list-table:: LP stage steps
   :header-rows: 1

   * - Step
     - Work
     - Checks
   * - M0
     - Bank select, unpack of A and B, Booth encoding, partial products, first
       compressor levels
     - A parity, B parity, bank tag, sideband parity
   * - M1
     - Remaining compressor levels, carry-save product registered
     - Parity of the product exponent, sign and special-value registers (7)
   * - P0
     - Unpack of the partial, product resolve, exponents, largest exponent
     - Partial parity, flags parity, multiplier residue (6), parity of the
       product side registers (7)
   * - P1
     - Alignment with sticky
     - Residue of the resolved products, parity of the exponent, shift and
       sign registers (7)
   * - P2
     - Carry-save adder tree, carry-propagate add, leading-zero count
     - Residue of every aligned term, parity of the carries, sticky bit, top
       and special values (7)
   * - P3
     - Normalize, round, flush, flags, pack, parity
     - Residue of the magnitude and parity of the adder registers (8),
       rounding residue (9), control parity

The numbers are the check types of the error log. The LP checks are described
under "LP residue checks" below.

The stage keeps one pipeline of the sideband's control fields for steps M0 to
P3 with parity, and drives each step's control (valid, format, modes) to all
lanes as ``cell_ctl_*``. Step registers load only when the step holds a valid
row, and the idle multiplier slices of 16-bit formats are held.

Each cell returns a vector of check types per step. The stage ORs every check
of a row into the row's ``failed`` bit, which travels with the partial, and
registers one record per step: detected, the lowest failing lane, and the
lowest check type in that lane. Sideband parity records report lane 0. A
detection in a step without a valid row still makes a record, and the checker
ignores it when the history shows no live row.

The partial between stages is the lanes' packed values with byte parity, the
row's flags (OR over the lanes and over earlier stages) and ``failed``, with
one parity bit over flags and ``failed``.

Failed bits and records under a flip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record is what acts on a failing row. The checker kills or poisons the
live row at the record's tap whatever the row's failed bit says, and the drain
accepts a failed row only when its history entry is poisoned. The stage and
step of a record are given by its position in ``stg_rec_det``, and the checker
names the row from the issue history, so no stage register can move a record
to another row or stage.

Without a fault every check is quiet, so one flip can only set a failed bit or
a record bit. A record bit that is set restarts the live row at its tap, or
poisons it when its slot has already been replayed, and is ignored when the tap
holds no live row. The lane and type fields are read only beside a detected
bit, so a flip there has no effect.

A failed bit that is set without a record is the case to avoid. The drain would
refuse the row, nothing would restart it, and the drain would wait for that row
for ever. The failed bits of P0 to P3 already travel under the flags parity. The
failed bit of the multiplier steps is kept twice in ``stg_fail_m_q``, as failed
(bit 0) and as its complement (bit 1). At P0 the row's failed bit is taken from
the first and the flags parity from the second, so a flip in either copy is seen
by the flags parity check of the next stage (or of the drain after stage 7) and
the row is replayed.

.. list-table:: Stage registers under a flip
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

A lost record needs two faults, and it used to stop the block because the
drain dropped the failed row and waited for it. The drain now makes its own
``LOST`` record for a live, unpoisoned row that arrives failed, which the
checker treats like any other record. It restarts the row, or poisons it when
the slot was already replayed. In the normal case the row's own record has
acted on the entry by the drain's tap (the last stage record is seen at the
arrival tap), so the drain's record finds the entry dead or poisoned and is
ignored. The checker passes the poison bit of the arrival tap to the drain on
``chk_harr_poison`` for this.

Arithmetic
----------

LP stage
~~~~~~~~

A stage computes, for one lane, the fused sum of n exact products and the
incoming FP32 partial c, rounded once to FP32 with round to nearest even::

    p(s) = round( a0*b0 + ... + a(n-1)*b(n-1) + c )

Element formats follow ml-dtypes (``float8_e4m3fn``, ``float8_e5m2``) and
IEEE 754 (BF16 with 8 exponent bits, FP16, FP32).

.. list-table::
   :header-rows: 1

   * - Format
     - Exponent bits
     - Fraction bits F
     - Bias
     - Special values
   * - BF16
     - 8
     - 7
     - 127
     - IEEE infinities and NaNs
   * - FP16
     - 5
     - 10
     - 15
     - IEEE infinities and NaNs
   * - E4M3
     - 4
     - 3
     - 7
     - No infinity. S.1111.111 is NaN (quiet). Exponent 1111 is otherwise
       normal, so the largest value is 448.
   * - E5M2
     - 5
     - 2
     - 15
     - IEEE infinities and NaNs
   * - FP32 partial
     - 8
     - 23
     - 127
     - IEEE infinities and NaNs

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

Special values, checked before the finite path:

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
rows, which are registered. M1 reduces these to a carry-save pair, which is
registered for P0. The pair is 25 bits wide and sums to exactly
x * y + 2^24 with no carry lost, so the cell resolves the product from bits
23 to 0 (``mul_s_p0``, ``mul_c_p0``). Every slice has its own enables, and the
cell holds slices 2 and 3 for 16-bit formats.

A mod-3 residue of the product travels beside the rows. At M0 we reduce x and
y to their residues straight from the operand bits, apart from the Booth
digits and partial products, and multiply them mod 3. A signed operand's sign
bit weighs -2^11, so its residue is the unsigned residue minus one when the
sign is set. The product residue is registered with the slice's M0 and M1
enables, next to the rows and the pair. In P0 the sum and carry vectors are
reduced mod 3 separately, all 25 bits each, and added mod 3 without resolving
them. Because 2^24 is 1 mod 3, this must equal the registered residue plus
one. For example, x = -3 and y = 5 give the product -15, residue 0, and a pair
that sums to 2^24 - 15, residue 1.

.. list-table:: Residue outputs of ``erm_mul_lp``
   :header-rows: 1

   * - Port
     - Width
     - Cycle
     - Meaning
   * - ``mul_res_p0``
     - 8
     - P0
     - Bits 2k+1 to 2k are the residue (0, 1 or 2) of the signed product of
       slice k, so a product of -1 gives 2
   * - ``mul_res_err_p0``
     - 4
     - P0
     - Bit k is asserted when the residue of slice k's pair disagrees with
       its registered residue, or the residue register holds the unused code 3

The error bits are combinational in P0 and not masked. The cell masks them
with the row's valid and the slices in use. The pair and residue registers
are datapath flops without reset, so a slice's error bit is only defined after
its P0 registers have been loaded once.

A flip of one bit i in the four M1 rows or the pair moves the pair sum by
2^i, and a flip in a residue register changes the residue itself. No power of
two is 0 mod 3, so every such flip is detected. Bit 24 is the one case where
the M1 counters can drop a carry, which moves the sum by 2^24 - 2^25 instead,
and that is 2 mod 3. Bit 24 does not reach the product, but its flips are
reported all the same. A fault in the Booth encoder, the
rows or a counter is caught unless it moves the product by a multiple of 3.
Faults in the operands before M0 belong to the A and B parity checks.

The P0 check sits beside the product resolve. It is two 25-bit ``erm_mod3``
trees (a digit fold and four levels of 2-bit mod-3 adders), one more mod-3
adder and a 2-bit compare, while the offset is added to the registered residue
in parallel. The check has not been through synthesis or timing yet.

.. list-table:: Multiplier verification
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make unit-mul_lp``
     - All 2^24 operand pairs, every Booth digit pattern, and more than one
       million random products with random enables and 16-bit row streams
       against the integer product. The residue must equal (x * y) mod 3 and
       the error bit must stay clear on every slice that holds a product. Then
       every flop bit of a Yosys netlist of ``erm_mul_lp`` is flipped through
       VPI during a live operation, in M1 and in P0 with four operand sets,
       and a changed product without an error bit fails the test. The last
       run flipped 616 flop bits, caught every one and had no escape.
   * - ``make formal-mul-mul_slice``
     - The exact pair sum at widths 6 and 8, and the residue registers and a
       silent error bit at width 6, proved by k-induction

LP residue checks
~~~~~~~~~~~~~~~~~

A mod-3 residue travels with every product and sum of the LP cell, and every
other register of the cell carries a parity bit. We check a register in the
step after it is written. The check reads the register and a small predicted
residue or parity register, and its result goes combinationally into
``cell_chk_<step>``, so no step is added and the wide residue trees stay beside
the datapath rather than in series with it. Every residue below is the
mathematical residue 0, 1 or 2 of the value the bits stand for, and 2^k is 1
modulo 3 for even k and 2 for odd k.

Products. The multiplier returns ``mul_res_p0``, the residue of the exact signed
product of each slice, and its own comparison with the carry-save pair
(``mul_res_err_p0``). The cell reports that comparison as type 6 for the slices
in use. ``mul_res_p0`` is registered into P1 beside the resolved 24-bit
product P, and P1 checks r(P) = r(product) + P[23], because the sign bit of the
pattern weighs 2^24 more than it should and 2^24 is 1 modulo 3.

Alignment. A significand is placed in the 48-bit window by an even shift, so
the window w has the residue of its product or of the partial. The shifter
splits w into the kept part and the dropped part, w = kept * 2^s + dropped. A
mask made from the shift distance s selects the dropped bits beside the
shifter, and the prediction is::

    r(kept) = (r(w) - r(dropped)) * 2^s

since 2^s is its own inverse modulo 3. The sticky OR adds 1 when a bit was lost
and bit 0 of the kept part is clear, and the bit at position s is again found
with a mask. A negative term is the one's complement over 52 bits, which
negates the residue because 2^52 - 1 is a multiple of 3. INT8 terms take the
product residue plus its sign bit (the 52-bit sign extension adds a multiple of
3), and the INT32 partial takes the residue computed in P0. For example, a
window 1011_0110 (182, residue 2) shifted right by 3 keeps 1_0110 (22) and
drops 110 (6, residue 0). The prediction is (2 - 0) * 2 = 4, that is 1, which
is the residue of 22. The lost bits set bit 0, so the term is 23 and its
predicted residue is 1 + 1 = 2.

Adder. Read as a signed 52-bit value, a term loses 2^52 (1 modulo 3) for its
sign bit, and its +1 carry adds one. P2 sums r(term) - term[51] + carry over
the five terms into the 2-bit ``add_sum_res_p3``. P3 compares it with the
residue of the registered magnitude, negated for a negative float sum. The
INT8 magnitude register holds the 51-bit pattern, which adds 2^51 (2 modulo
3) when the sum is negative.

Rounding. The bits of the magnitude that reach the 23-bit fraction field are
selected by a mask from the left or right shift distance (bits 31 to 0 for
INT8), and the residue of the others is taken from the predicted residue of the
magnitude. We reduce the masked magnitude three times, for the left shift, the
right shift and INT8, and let ``add_below_p3`` pick one of the three residues.
With one tree behind the mask select the check waited for ``add_below_p3`` and
its fanout, which made it the worst path in ``make synth-lp_stage``. The field
residue is then that difference times 2^k, where k is the distance the field
moved, and the packed result adds two times the residue of the exponent
(exponent base minus leading zeros, 0 on the denormal grid) and the rounding
increment. A NaN result has residue 1 below the sign bit, and an infinity,
overflow, zero or flushed result has residue 0. P3 compares this with the
residue of the 31 bits below the sign of the result before the result register
and its parity (type 9). The INT8 check adds bit 31 as 2.

Parity. Exponents, field tops, shift amounts, signs, sticky and special-value
bits are held under one parity bit per register group, made from the value
written, and checked in the next step with the type of the unit that owns the
register. The sign, zero flag, leading-zero count, normal flag and left shift
that P2 writes arrive last in that step, so they are kept twice and compared
instead, to avoid an XOR tree behind the leading-zero count. The product side
registers of M1 and P0 carry their parity along rather than make it again, so a
flip in M1 is also seen in P0. Note that this parity covers the register and
not the logic that computed its value.

Output registers. The result register is covered by its byte parity, which the
next stage or the drain checks. No cell step follows the flags register, so a
flip in it spoils byte parity 0 of the result instead, and the row is reported
as a partial parity error there.

A flip in a residue or parity register gives a detection without an effect on
the result, and the row is replayed like any other.

.. list-table:: LP cell register coverage
   :header-rows: 1

   * - Registers
     - Covered by
     - Type
     - Step
   * - Multiplier rows and carry-save pair (``slice_cut_m1``, ``slice_s_q``,
       ``slice_c_q``) and their residues
     - Pair residue against the product of the operand residues
     - 6
     - P0
   * - Product exponents and signs (``cell_prod_exp_m1``, ``cell_prod_sign_m1``,
       same in P0)
     - Parity per slice, carried from M0
     - 7
     - M1, P0
   * - Special-value summary (``cell_nan_m1`` to ``cell_zero_neg_m1``, same in
       P0)
     - Parity, carried from M0
     - 7
     - M1, P0
   * - Resolved products and their residues (``aln_prod_p1``,
       ``aln_mul_res_p1``)
     - Product residue
     - 7
     - P1
   * - Field tops, largest top, term signs, special values of P1
     - Parity made in P0
     - 7
     - P1
   * - Partial and its residue (``aln_part_p1``, ``aln_part_res_p1``)
     - Term residue
     - 7
     - P2
   * - Aligned terms and their residues (``aln_term_p2``, ``aln_term_res_p2``)
     - Term residue
     - 7
     - P2
   * - Carries, sticky bit, top, special values of P2
     - Parity made in P1
     - 7
     - P2
   * - Magnitude and sum residue (``add_mag_p3``, ``add_sum_res_p3``)
     - Magnitude residue
     - 8
     - P3
   * - Sign, zero, leading zeros, normal flag and left shift of P3
     - Second copy, compared
     - 8
     - P3
   * - Below flag, right shift, exponent base, sticky bit, special values of
       P3
     - Parity made in P2
     - 8
     - P3
   * - Result and its byte parity (``rnd_r_out``, ``rnd_rpar_q``)
     - Byte parity in the next stage or the drain
     - 4
     - Next P0
   * - Flags and their parity (``rnd_flags_out``, ``rnd_fpar_q``)
     - Spoiled byte parity 0 of the result
     - 4
     - Next P0

The cell unit test (``make unit-cell_lp``) first runs rows with expected
results from the reference model (the random model vectors, the corners of
``dv/unit/cell_lp/cell_corners.py`` and the hand-worked directed cases) and
then a million random rows of every format and mode, for which only silence of
the checks and the result parity are asserted. Every cell check must stay
silent except the injected operand and partial parity faults.

.. list-table:: LP cell silence (``make unit-cell_lp``)
   :header-rows: 1

   * - Rows with model results
     - Random rows
     - Result mismatches
     - Check mismatches
   * - 102,937
     - 1,000,000
     - 0
     - 0

The same test lists the registers from the RTL with ``dv/fault/erm_flops.py``
and flips every bit of every register in each of the seven cycles of an
isolated row, for 18 rows taken from the model vectors (three per format and
one each with a special, a denormal and a zero result). A flip is
result-altering when the result or the flags differ from the fault-free run,
and detected when any cell check fires for the row or the result parity is
wrong.

.. list-table:: LP cell flip campaign (``make unit-cell_lp``)
   :header-rows: 1

   * - Registers
     - Bits
     - Flips
     - Result-altering
     - Detected
     - Detected without effect
   * - 88
     - 1,376
     - 173,376
     - 10,331
     - 10,331
     - 10,645

DP stage
~~~~~~~~

A DP stage computes one fused multiply-add, p(s) = fma(a_s, b_s, p(s-1)), in
binary64 or binary32 with one rounding, bit for bit as SoftFloat's
``f64_mulAdd`` and ``f32_mulAdd`` with round to nearest even and tininess
detected after rounding. Every NaN result is the canonical quiet NaN
(0x7FF8000000000000, or 0x7FC00000 for binary32), as in the SoftFloat build of
the reference model. Invalid is raised for a signaling NaN operand and for an
infinity times a zero, even when the addend is a quiet NaN. A binary32 value
sits in the low half of its lane, the high half of every operand is ignored,
and the high half of a binary32 result is zero.

The denormal modes act around the fused operation. With ``in_flush`` a
denormal a, b or partial is read as zero of the same sign first. With
``out_flush`` a result that is denormal after rounding is written as zero of
the same sign, with underflow and inexact.

The DP multiplier is a 53x53 radix-8 Booth array with a 3B multiple, in the
three multiplier steps M0 to M2, so a DP stage has seven steps (M0, M1, M2, P0
to P3) and its records are indexed s * 7 + j.

.. list-table:: DP cell steps
   :header-rows: 1

   * - Step
     - Work
     - Checks (type)
   * - M0
     - Unpack of A and B, triple of B, Booth encoding, product exponent and
       classes
     - A parity (1), B parity (2)
   * - M1
     - Booth rows, first compressor levels, product exponent offsets
     - Triple residue (6), product side parity (7)
   * - M2
     - Remaining compressor levels, carry out of the pair
     - Product side parity (7)
   * - P0
     - Unpack of the partial, alignment with sticky, special cases, frame
       exponent
     - Partial parity (4), multiplier residue (6), product side parity (7)
   * - P1
     - 3:2 row, 168-bit carry-select add, magnitude and sign
     - Alignment residue and parity (7)
   * - P2
     - Leading-zero count, normalize shift, result exponent
     - Adder residue and parity (8)
   * - P3
     - Round, pack, flush, flags, result parity
     - Rounding residue and parity (9)

DP residue checks
^^^^^^^^^^^^^^^^^

A mod-3 residue follows the significand from the multiplier to the packed
result. Each unit predicts the residue of the value it registers from the
residue it was given and from a few bits on the side, and the step after it
compares the prediction with the residue of the register itself. A single
flipped bit moves a value by 2^k, which is never a multiple of 3, so every
flip in a register under a residue check is seen, as long as no bit of the
faulty value is cut off before the check. We use 2^k mod 3 = 1 for even k
and 2 for odd k, and that 2^k is its own inverse modulo 3. All residues are
2-bit codes 0 to 2 formed by ``erm_mod3``.

The multiplier delivers the residue of the exact product x*y with its
carry-save pair in P0 (``mul_res_p0``, see the multiplier paragraph). The cell
carries it to P1 beside the pair.

Alignment (P0, checked in P1). The addend frame is 164 bits, and for a shift
distance d it holds floor(sig * 2^(111 - d)) with the sticky bit ORed into
bit 0. Significand bit i falls off the frame when frame bit 111 + i lies
below d, so a mask of d marks the lost bits (none when d is at most 111) and
its edge marks the kept LSB. The prediction is::

    r(addend) = (r(sig) - r(lost)) * 2^(d - 111) + (1 if sticky and the kept LSB is 0)

The factor is 1 for odd d and 2 for even d. For example, sig = 5 at d = 112
loses bit 0 and keeps 2, and the prediction (2 - 1) * 2 + 1 = 0 matches the
frame value 3. Nothing in the prediction uses the shifter's output.

P0 holds the partial's input path, so r(lost) is not summed after the mask.
``erm_mod3_prefix_dp`` forms the residue of every low part of the
significand while the distance is still being computed, and the mask edge
selects one of them. The prefix reads the significand from the partial's
fields rather than from the unpacked value, which waits for the zero test of
the whole fraction, and a partial read as zero forces the prediction to zero.
A subtracted addend is not complemented here, so its complement is handled
by the adder.

Adder (P1, checked in P2). The frame sum is exact, and the magnitude is
8P + A, 8P - A or A - 8P, where the last two are told apart by the sign of the
sum as the magnitude mux does. The complement of a subtracted addend over the
168-bit frame and the carry-in of 1 cancel, because 2^168 mod 3 is 1, so the
prediction is 2 r(P) + r(A), 2 r(P) - r(A) or r(A) - 2 r(P). The check takes
the residue of the whole 168-bit magnitude. The three top bits are zero in a
correct sum but are registered for the check, because a wrong wrap bit moves
the low 165 bits by 2^165 - 2^109, which is a multiple of 3.

The check also fails when any of the three top bits is set. A flip in the
registered pair (``aln_mul_s_p1``, ``aln_mul_c_p1``) that clears a bit above a
small product makes an addition negative, and the sum wraps by 2^168, which is
1 modulo 3. For example, with s + c = 2^106 and the wrap bit set (a zero
product), clearing bit 1 of s moves the frame sum by -2^4 and the wrap adds
2^168, so the residue of the 168 bits does not move. The top bits are then
111. Without the top-bit test such a flip would only be caught in P3, because
the normalize step drops those bits (7 * 2^165 is 2 modulo 3), and it would be
reported with the rounding type 9 instead of the adder type 8.

Normalize (P2, checked in P3). A left shift by s never drops a one, so the
prediction is r(mag) * 2^s. A right shift below the denormal grid keeps
(mag - lost) / 2^s, and the lost bits come from the same mask that forms
``nrm_lost_p3``.

Round (P3, checked in P3). The significand register is compared with its
carried residue in three pieces, split at frame bit 112 and bit 141, which are
the binary64 and binary32 rounding positions. Given that match, the kept
significand's residue equals (r(sig) - r(dropped)) * 2^-lsb, and it is taken
from the pieces above the rounding position so that the prediction does not
wait for the 112-bit piece. The packed word adds w times the exponent field
less the hidden bit, plus the round increment, where w is 1 for binary64 and
2 for binary32. A carry out of the fraction needs no special case, because
the increment is an integer add on the packed word. The special paths
replace the prediction with a constant.

.. list-table:: Residues of the constant magnitudes
   :header-rows: 1

   * - Result
     - binary64
     - binary32
   * - Quiet NaN
     - 0
     - 1
   * - Infinity
     - 1
     - 0
   * - Zero (exact zero sum or flush)
     - 0
     - 0

The compare is made on the magnitude that goes into the result register,
before the result parity is formed from it.

The side registers carry parity instead. A parity bit is formed from the
values that a step writes, with each value taken from registers that are
already checked in that step or from logic on them. The bit is compared with
the register contents in the next step. The sum sign is a single flop and is
kept twice instead, once inverted so that synthesis cannot merge the copies.
Every check is masked with the valid bit of its step, because the registers
load only for valid rows and hold old data otherwise.

DP register coverage
^^^^^^^^^^^^^^^^^^^^

The DP cell has no control state. Its format and mode inputs come from the
stage's control pipeline, which carries its own parity, and every cell register
below loads only with the step's valid bit.

.. list-table:: DP cell registers and their checks
   :header-rows: 1

   * - Registers
     - Protection
     - Checked in (type)
   * - Booth digits and y (``u_mul.mul_*_m1``)
     - Multiplier parity, product residue
     - P0 (6)
   * - Triple of y (``u_mul.mul_y3_m1``)
     - Triple residue
     - M1 (6)
   * - Compressor rows (``u_mul.mul_cut_m2``)
     - Row parity, product residue
     - P0 (6)
   * - Carry-save pair and wrap (``u_mul.mul_s_p0``, ``mul_c_p0``,
       ``mul_wrap_p0``)
     - Product residue
     - P0 (6)
   * - Product residue pipeline and multiplier parity bits
       (``u_mul.mul_res_*``, ``u_mul.mul_*par*``, ``u_mul.mul_reg_err_*``)
     - Compared with the pair or the registers they cover
     - P0 (6)
   * - Product exponent and classes (``cell_prod_*_m1``)
     - Parity ``cell_prod_par_m1``
     - M1 (7)
   * - Product shift, reference exponent and classes (``cell_prod_*_m2``,
       ``cell_prod_*_p0``)
     - Parity ``cell_prod_par_m2``, ``cell_prod_par_p0``
     - M2 (7), P0 (7)
   * - Aligned addend and its residue (``aln_addend_p1``, ``aln_res_p1``)
     - Alignment residue
     - P1 (7)
   * - Alignment side registers: subtract, sign, frame exponent, normal limit,
       NaN, invalid, infinity and its sign, negative zero (``aln_*_p1``)
     - Parity ``aln_par_p1``
     - P1 (7)
   * - Product pair, wrap and residue copies (``aln_mul_*_p1``)
     - Adder residue, top bits zero
     - P2 (8)
   * - Magnitude, top bits and residue (``add_mag_p2``, ``add_mag_top_p2``,
       ``add_res_p2``)
     - Adder residue, top bits zero
     - P2 (8)
   * - Sum sign (``add_sign_p2``)
     - Inverted copy ``add_sign_inv_p2``
     - P2 (8)
   * - Row summary in P2 (``cell_*_p2``)
     - Parity ``cell_sum_par_p2``
     - P2 (8)
   * - Normalized significand and residue (``nrm_sig_p3``, ``nrm_res_p3``)
     - Significand residue
     - P3 (9)
   * - Result exponent, lost and zero bits (``nrm_exp_p3``, ``nrm_lost_p3``,
       ``nrm_zero_p3``)
     - Parity ``nrm_par_p3``
     - P3 (9)
   * - Row summary in P3 (``cell_*_p3``)
     - Parity ``cell_sum_par_p3``
     - P3 (9)
   * - Result and its parity (``rnd_r_out``, ``rnd_rpar_q``)
     - Byte parity
     - Partial parity of the next stage or the drain (4)
   * - Flags (``rnd_flags_out``)
     - Parity ``rnd_fpar_q``
     - Folded into byte 0 of the result parity, so the next stage or the drain
       reports partial parity (4)

No step of the cell follows the flags register, so its parity is not checked
in the cell. A mismatch inverts byte parity 0 of the result instead, and the
row fails the partial parity check of the next stage or the drain.

The residue checks are blind to an error that is a multiple of 3. In the
alignment, normalize and round units this cannot come from one flipped
register bit, and in the adder only through the wrap by 2^168 that the top
bits show. In the multiplier it can: a flipped bit of the registered y
changes the product by x * 2^k, which is a multiple of 3 whenever x is, and a
flipped Booth digit that selects 3y or drops it changes the product by a
multiple of 3y. The multiplier therefore also keeps parity over its M1 and M2
registers.

The unit test (``make unit-cell_dp``) flips every bit of every cell register
listed by ``dv/fault/erm_flops.py`` in the cycle that register holds a live
row, for seven operations, and compares each result with the operation's
fault-free run. A result-altering flip that no cell check catches is printed,
unless its register is waived in ``dv/unit/cell_dp/flip_waivers.txt`` with a
reason. Two of the operations have a small product and a zero partial (a zero
B, and the smallest denormal A), so that clearing a pair bit in P1 wraps the
frame sum, and the test fails unless at least one flip is caught by the
adder with its top bits set. The same test first compares the cell with SoftFloat on the directed
corners and the random vectors of ``gen_cell_dp.py``, and then runs random
operations for which it checks only that no check fires.

.. list-table:: Flip campaign of ``make unit-cell_dp`` (seed 1)
   :header-rows: 1

   * - Outcome
     - Runs
   * - Flips (90 registers, 1,817 bits, seven operations each)
     - 12,719
   * - Result or flags altered
     - 6,050
   * - Altered and caught by a cell check
     - 5,511
   * - Altered, left to the result parity (``rnd_r_out``, ``rnd_rpar_q``,
       ``rnd_flags_out``, ``rnd_fpar_q``)
     - 539
   * - Altered, waived
     - 0
   * - Altered and missed
     - 0
   * - Caught by the adder with its top bits set
     - 323

DP multiplier
^^^^^^^^^^^^^

``erm_mul_dp`` multiplies the two 53-bit significands in the steps M0 to M2.
In M0, ``erm_booth8_enc`` splits x into 18 radix-8 digits, each a sign and a
one-hot magnitude of 1, 2, 3 or 4, and the digits are registered with y and
the triple 3y that the cell forms in the same cycle. In M1, ``erm_booth8_pp``
selects 19 rows of 106 bits (one per digit, plus a row that holds the
sign-extension constant and the negation bits), and ``erm_csa_tree`` compresses
them to four registered rows. M2 compresses those to the pair s and c and
registers the carry out of s + c as ``mul_wrap_p0``. The rows are exact only
modulo 2^106, so the product is s + c - wrap * 2^106 and no carry-propagate
add is needed before the alignment. For example, when s + c is 2^106 + P the
wrap bit is 1 and the product is P.

The product residue is formed in M0 from the operands alone. Two ``erm_mod3``
trees reduce x and y and ``erm_mod3_mul`` multiplies the two residues, so the
prediction never sees the digits, the triple or the rows. It moves with the
step enables and leaves as ``mul_res_p0`` beside the pair. In P0 a single
``erm_mod3`` tree reduces the 212-bit word {c, s}. Because 2^106 mod 3 is 1,
that is r(s) + r(c), and the wrap bit is subtracted with weight 1.

.. list-table:: DP multiplier residue outputs
   :header-rows: 1

   * - Port
     - Step
     - Meaning
   * - ``mul_res_p0``
     - P0
     - (x * y) mod 3, registered through M1 and M2
   * - ``mul_res_err_p0``
     - P0
     - r(s) + r(c) - wrap, mod 3, differs from ``mul_res_p0``, or a parity
       error of the M1 or M2 registers
   * - ``mul_y3_err_m1``
     - M1
     - The registered triple is not a multiple of 3

Both error outputs are combinational and are not qualified by valid. The
multiplier registers have no reset, so either output can be high after reset
until the first operation has passed its step, and the cell must gate them
with its own step valid.

The residue logic is a tree of 2-bit modulo-3 adders beside each step. The
operand trees in M0 and the triple tree in M1 are five levels deep, and the P0
check is seven levels plus the wrap subtraction and a 2-bit compare.

A mod-3 code misses every error that is a multiple of 3. A flip in s, c or the
wrap bit changes the product by a power of two and is always caught, a flip in
the triple raises ``mul_y3_err_m1``, and a flip in a residue register raises
``mul_res_err_p0`` with the product intact. The other registers have escapes
that belong to the code rather than to the implementation:

* A flip of bit k in ``mul_y_m1`` changes the rows that use y by 2^k times the
  part of x held in digits other than 3. The 3y rows are multiples of 3, so
  that part has the residue of x and the flip escapes exactly when x is a
  multiple of 3.
* A flip in a digit register changes one row by a multiple of y, which escapes
  when y is a multiple of 3. A flip of the 3y select, or of the sign of a digit
  of magnitude 3, adds, removes or negates a 3y row and always escapes. A flip
  that sets a second select ORs two multiples of y, and that row has an
  arbitrary residue.
* A flip in ``mul_cut_m2`` or in a top digit row can push the row sum across
  2^106. The product then changes by 2^k - 2^106 (or its negative), which is a
  multiple of 3 for even k. With x and y above 7/8 of 2^53 the product is above
  3 * 2^104 and a flip of bit 104 of a row wraps.

We close these classes with parity. ``mul_par_m1`` is made in M0 over the
digits and y and compared in M1, and ``mul_cut_par_m2`` is made over the rows
in M1 and compared in M2. Both results are registered on to P0
(``mul_reg_err_m2``, ``mul_reg_err_p0``) and ORed into ``mul_res_err_p0``, so
the port contract is unchanged and the cell reports them as type 6 in P0.

The unit test ``tb_mul_dp`` (``make unit-mul_dp``) checks the multiplier
against a 128-bit product in the testbench. The first part runs random
products with the three step enables toggling (full rate, independent random
enables, a valid stream with bubbles, and whole-pipe stalls). Operands are
random, all ones, powers of two, normal significands and zero. Every P0 value
must equal x * y, ``mul_res_p0`` must equal (x * y) mod 3, and both error
outputs must stay low while the testbench's own pipeline marks a step valid.

The second part flips every bit of every multiplier register in turn, in the
step where the register holds a live operation, for 18 operand sets (each
residue pair of x and y, once with normal significands and once with the top
three bits set). The register list comes from a Yosys netlist of
``erm_mul_dp`` after ``proc`` and ``flatten``, and the flips go through VPI.
For every flip the testbench also predicts the faulty value from its own
Booth digits and the flipped bit. The test fails on a flip whose value
differs from that prediction, and on an escape outside the classes above,
which includes every escape from s, c, the wrap bit, the triple and the
residue registers. Each escape is printed with its class in
``build/unit/mul_dp/run.log``. With the parity in place the last run had
none.

.. list-table:: ``make unit-mul_dp`` results
   :header-rows: 1

   * - Part
     - Result
   * - Random products
     - 1,000,028 products, 334,885 held cycles, no error output raised
   * - Flips
     - 15,210 flips of 845 register bits, 14,997 change the product
   * - Detected
     - 14,997 with a changed product, 213 with the product intact
   * - Escapes
     - 0

``make formal-mul8`` proves the encoder and the rows with SymbiYosys, and
``make formal`` runs it after the LP proofs. Both harnesses are
combinational, so depth 1 is a complete proof at each width.

.. list-table:: Radix-8 multiplier proofs
   :header-rows: 1

   * - Proof
     - Widths
     - Property
   * - ``booth8_enc``
     - 5, 6, 8, 12, 53
     - The digits recombine to x, every digit has at most one magnitude
       select, and the top digit is never negative
   * - ``booth8_pp``
     - 5, 6, 8
     - For any digits with at most one select each and y3 = 3y, the rows sum
       to the digits' value times y modulo 2^(2 * WIDTH)

Cover tasks reach the extreme digit values, the -0 pattern (sign set, no
select) and all-ones operands. The rows at 53 bits and the DP tree
configuration (19 rows to four, then to two, at 106 bits) are not proved and
are checked only by the unit test above.

Issue history and checker
-------------------------

The checker keeps the issue history, a shift register of ``ERM_HIST_DEPTH``
entries. Each cycle the row at ``seq_iss_*`` enters h[0], and every entry moves
one place. An entry holds valid, slot, row, ISN, a live bit, a poison bit
(initially ``seq_iss_poison``) and parity over them. Because the array never
stalls, tap h[d] always names the row copy that a check point d cycles after
issue is looking at. The history replaces the row table of 80 entries in the
architecture. It names a row without trusting any field that the row carried,
and it needs no lookup by slot and row.

Every record is matched to its tap. A record whose entry is empty, dead or
already poisoned is ignored. The last case covers the stale rows of a
misframed instruction, which fail parity but leave poisoned anyway, so they
must not cost a replay or count as an uncorrected error. Among the remaining failing live rows of one cycle:

1. The restart candidate is the oldest row (the largest tap) whose slot has not
   been replayed. Live copies are always in command order, so the oldest is the
   one furthest along.
2. Every failing live row older than the candidate is poisoned. With no
   candidate, every failing live row is poisoned.
3. On a restart every entry at the candidate's tap and younger is killed in the
   same cycle, the slot is marked replayed, and ``chk_restart_*`` is
   registered. In the next cycle the entry entering h[0] is killed too, because
   the sequencer had already presented it.

Poisoning sets the poison bit of the history entry, raises ``chk_uncorr_evt``
and produces an error log event with the row, stage, lane, type and the slot's
tag. The replayed bits clear when the slot is allocated again.

A parity error in a history entry at any tap means the row cannot be named. The
checker then kills the whole history and restarts at the drain's expected row
(``drn_exp_*``). The restart is registered one cycle later than a record
restart, because the drain may accept its expected row in the cycle of the
error, and a restart at that row would reissue a row already written (for the
last row of an instruction, of a slot that is being retired). In the cycle
after the error, ``drn_exp_*`` has moved past any such row and nothing more can
be accepted, since the history is empty. The row presented in that cycle enters
dead, like the row presented with a registered restart. If the restart slot was
already replayed the restart carries ``chk_restart_poison``, so the remaining
rows of the instruction leave poisoned rather than restart forever.

When the drain waits for the very row the sequencer will issue next
(``seq_next_valid`` with ``seq_next_slot`` and ``seq_next_row`` equal to
``drn_exp_*``, and no restart registered), no live row copy is in flight.
Every older row is written and no younger row has been issued. The checker
then only clears the history. No row is restarted and the slot keeps its
replay, so an error in an idle gap neither waits for operands that have not
arrived nor costs the instruction its one replay. The cycle counts as a repair
on ``chk_state_fix``. The same test is made again in the cycle of the pending
restart (``chk_pend_idle``), because the drain may have accepted its last issued
row in the cycle of the error. Without it, such an error restarted at a row
that was not yet issued, or in a slot not yet allocated, which cost the slot
its replay and waited for operands.

For example, with eight-row instructions streaming, a flip at any tap while
row 5 of slot 2 is the drain's expected row gives the restart at slot 2 row 5
two cycles later. The row is presented in the third cycle and its beat leaves
42 cycles after the cycle of the flip, against the limit of 48. ``make
unit-seq`` (phase ``histsweep``) measures this over random taps and bits in
traffic with gaps.

A result FIFO parity failure is reported by the drain with the row it belonged
to. The drain poisons that beat itself, and the checker only logs it and
raises ``chk_uncorr_evt``. A parity failure in the protected control state of
the sequencer (command queue) or of the drain (slot table) poisons the
instruction where it is found and reaches the checker on ``ctl_state_err``,
which logs it as check type 15 at stage 9 with slot, row and tag zero.

The checker's own registers outside the history are voted in three copies
(``chk_ctl_a_q``, ``chk_ctl_b_q``, ``chk_ctl_c_q`` of ``erm_chk``) in the same way as the
sequencer's. A lost or invented restart would hang the drain on a killed row
or rewind the sequencer to a wrong row, so the restart register needs the
vote. The replayed bits and the log registers are cheap to add to it, and a
flip there can then not turn into a false uncorrected error or a false
replayed count. A disagreement raises ``chk_state_fix`` for one cycle.

.. list-table:: Checker state
   :header-rows: 1

   * - Registers
     - Protection
   * - Issue history
     - Parity, type 14
   * - Restart outputs, pending history restart, replayed bits
     - Three copies
   * - Error log fields, ``chk_uncorr_evt``, ``chk_log_multi``
     - Three copies
   * - ``chk_state_fix``
     - None. A flip loses or adds one repair count and changes no row.

An upset in a voted control register of the sequencer or the drain does not
reach the checker's decisions. The vote has already repaired the register and
no row was harmed, so software must not see an uncorrected error for it. We OR
``seq_vote_fix``, ``drn_vote_fix`` and ``chk_state_fix`` into
``ctl_vote_fix`` of ``erm_apb_regs``, where it counts in ``CNT_CORR`` and sets
``INT_STATUS.corr`` like an instruction corrected by replay. The error log
and ``CNT_UNCORR`` are not touched. Repairs in several units in the same cycle
count once. A repair and a replay-corrected retire in the same cycle count
twice.

A drain timeout (``drn_hol_err``, see the drain section) is handled like a
history error. The checker kills the whole history in that cycle and one cycle
later restarts at ``drn_exp_*``, which has already moved past the given-up
row, or only clears the history when that row is the sequencer's next one. The
timeout is logged as type 16 with the slot, row and tag of the given-up row
(``drn_hol_slot``, ``drn_hol_row``), and a poisoned restart that follows it is
logged as type 16 too. The voted bit ``chk_pend_hol_q`` remembers which of the
two started the pending restart.

When several uncorrected events meet in one cycle the checker logs the first
in the order FIFO, control state, drain timeout, history, oldest poisoned row,
and raises ``chk_log_multi`` so that the log's overflow bit is set.

Drain
-----

At arrival (tap 36) the drain compares the stage 7 row with the history. When
the history holds a live row and the arriving sideband is invalid, has a parity
error, or names another slot, row or ISN, the drain registers a ``LOST``
record, and the checker restarts or poisons that row like any other detection.
This is the drain's watchdog: a row whose valid bit or identity was lost in
flight is known to be missing in the very cycle it should have arrived.

At acceptance (tap 38) the row is written when the history entry is valid,
live, and is the drain's expected (slot, row), and either the row did not fail
(its ``failed`` bit and the arrival check are clear) or the entry is poisoned. A
poisoned beat has zero data and adds no flags. Anything else is dropped. A row
whose slot was already replayed and which was lost in flight is therefore
written as a poisoned beat in its own place, and the drain moves on.

Accepted rows go to the 64-row result FIFO, which holds data, byte parity and
the TUSER fields, or straight to the output register when the FIFO is empty and
the register is free. Parity is checked at the FIFO read. The drain keeps the
per-slot M and tag from ``seq_alloc_*`` in its slot table, sets TLAST on row
M-1, and retires the slot when the TLAST beat is taken. Credits (64 at reset)
are taken by ``seq_cred_take`` and returned one per beat taken on the result
port.

The slot table holds every entry (last row and tag) three times, and each copy
has its own parity bit. A parity error in any copy, or any difference between
the copies, poisons every row of the instruction accepted from then on and
raises ``drn_state_err`` for each of them, which the checker logs as type 15.
The last row and the tag are taken from the vote of the three copies when
every parity is good, and otherwise from the first copy with good parity, so
the instruction still ends on its own TLAST and every poisoned beat carries
the right tag. We need more than parity because parity only tells that the
entry is wrong. With one copy a flipped last row left the drain waiting for a
row that was never issued, or ended the instruction early and dropped its
remaining rows. For example, if bit 1 of the last row of a four-row
instruction (3) flips after row 0 is accepted, rows 1 to 3 leave poisoned, row
3 carries TLAST and the slot retires poisoned, where a single copy would have
put TLAST on row 1. The third copy covers two flips in one entry. Two flips in
one copy keep its parity but are outvoted, and one flip in each of two copies
leaves the third copy with good parity. Three flips in one entry are not
covered.

The FIFO holds each row's own flags, which are zero for a row poisoned at
acceptance. The instruction's flags are accumulated only as beats enter the
output register, after the FIFO read check, so a beat poisoned at the read
adds nothing to the beats after it. For example, if only row 1 of a four-row
instruction raised inexact and its beat fails parity at the FIFO read, beats 1
to 3 leave with inexact clear. The accumulation sits beside the zeroing of the
data at the read, so the output register keeps its timing and the port still
takes one beat per cycle.

The drain's control registers are voted in three copies (``drn_ctl_a_q`` to
``drn_ctl_c_q``) in the same way as the sequencer's. The word also holds the
valid and failed bits of A1 and A2, the arrival record, the flags accumulator
and the FIFO and slot table error reports, so a flip in any of them is
repaired at the next edge and changes no beat and no report. A disagreement
raises ``drn_vote_fix`` for one cycle and is counted as corrected.
``drn_state_err`` reports only a slot table parity error on an accepted row.

.. list-table:: Drain control state
   :header-rows: 1

   * - Registers
     - Protection
   * - Expected slot and row, flags accumulator
     - Three copies
   * - Valid and failed bits of A1 and A2, arrival record
     - Three copies
   * - FIFO write and read pointers, count, read valid, output valid
     - Three copies
   * - Credit count, retire poison accumulator
     - Three copies
   * - Wait counter, timeout report with its slot and row
     - Three copies
   * - FIFO error report with its slot and row, ``drn_state_err``
     - Three copies
   * - Slot table
     - Three copies with parity each, the beats leave poisoned
   * - Sideband delay to the partial
     - Sideband parity, a ``LOST`` record
   * - Data, parity and flags of A1 and A2
     - Byte and flags parity, checked at the FIFO write and read
   * - Output register data and TUSER
     - None, as for the result port register
   * - ``drn_vote_fix``
     - None. A flip adds or loses one corrected count and changes no beat.

Bounded wait
~~~~~~~~~~~~

The drain must never wait for ever, and the order of the beats must hold even
when a row copy vanishes without any check seeing it. This takes two upsets
(for example the live and the parity bit of one history entry, or the same bit
in two voted copies), so it is outside the single-upset model, but a stopped
block is the worst outcome we can give the execution unit.

The drain counts in ``drn_wait_cnt`` the cycles in which it waits for an
expected row that the sequencer has already issued, which is every cycle in
which the row is not accepted and ``seq_next_*`` does not name it. The count
clears on every acceptance and whenever the expected row is the sequencer's
next row, so waiting for operands, credits or the result port never counts.
The pointer is compared without ``seq_next_valid``. With all ten slots issued
the pointer wraps onto the oldest slot, and while the result port stalls the
drain waits there for a row that is not issued yet. Gating the compare with
``seq_next_valid`` would count that wait, give up a good row after 88 cycles
of port stall and write a beat that has no credit. The price is that a row
copy lost in row 0 of the oldest slot while all ten slots are issued is not
given up.
When the count reaches ``ERM_DRN_WAIT`` - 1 without an acceptance,
``drn_hol_fire`` writes the expected row as a poisoned beat through the normal
acceptance path (zero data, no flags, tag and TLAST from the slot table) and
moves the expected row on. ``drn_hol_err`` reports it in the next cycle, and
the checker flushes and restarts from the next row as described in the
checker section. Rows of the younger instructions that went by in the meantime
were dropped, and they come again in order after the restart.

The limit is 88 cycles, the history depth plus the replay budget. With one
fault the longest wait is a replay from the last check point or a history
error at the acceptance tap, both about two trips from issue to acceptance
(2 x 38 cycles plus the restart delay in LP). ``make unit-drain_wait``
measures these cases (see below). A timeout with an unknown cause does not
repair everything. A double flip of the drain's expected row can repeat beats
of the instruction before the restart realigns the sequencer and the drain,
and three flips in one slot table entry can still give an instruction the
wrong number of beats. In both cases the block goes on.

The output register drives the result port and is the known gap of the
interface document (533 bits in LP, 512 of data and 21 of TUSER, TLAST and
slot). We studied two ways of closing it and kept neither. The port is driven
straight from flops so that the consumer has the whole cycle, and we do not put
a 64-byte parity tree between the register and TVALID or TUSER. Any check of
the register therefore answers one cycle after the flip at the earliest. With
the port ready every beat stays exactly one cycle in the register, so a flip
there leaves with its beat before any check can answer. Parity kept beside the
register would help only a beat that waits on a stalled port. Poisoning that
beat would change TDATA and TUSER while TVALID is high, which AXI4-Stream
forbids, and repairing it would need a second 533-bit copy. A second output
entry with the check between the two entries moves the unchecked bits into the
second entry without removing them, and it adds a cycle of replay latency. Only
byte parity carried out to the consumer on the port would close the gap, and
that changes the interface.

Drain unit test
~~~~~~~~~~~~~~~

The drain testbench (``make unit-drain``) plays the sequencer and the checker
around the drain with its own model of the issue history, and compares every
beat, retire, record and credit count with that model. Besides the arrival
checks, drops, bypass, full FIFO, stalls and reset, it forces flips by name.
Every bit of the voted control word is flipped twice in one random copy, and a
bit of the status, record, flags or report fields waits up to 300 cycles for a
cycle in which its field is in use. Then every bit of every slot table entry is
flipped once, each on a different instruction that still has rows to accept,
in traffic with the port ready 60% of the time and a fault planned in one
instruction of six. The sweep is then repeated with two flips in the entry.

.. list-table:: Drain flips (``make unit-drain``, default seed)
   :header-rows: 1

   * - Flips
     - Outcome
   * - Voted control word, 73 bits twice
     - 146 repairs reported, one per flip, every beat exact
   * - Of these, while the field was in use
     - Status 8 of 8, records 10 of 10, flags 8 of 8, reports 18 of 18
   * - Slot table, 10 entries of 36 bits once each, then again with a second
       flip in the same entry (the same bit of the next copy, or the next bit
       of the same copy)
     - No hang and no missing, extra or reordered beat. 3,327 rows poisoned
       with the right tag and TLAST, one ``drn_state_err`` each, and every
       flipped instruction retired poisoned
   * - ``drn_vote_fix``, 2 flips from 0 to 1
     - One extra repair reported for each, every beat exact

The testbench ties ``seq_next_*`` to the drain's own expected row, so the wait
counter never runs there. A failed row that arrives live and unpoisoned must
get a ``LOST`` record, and the run fails if any such row is dropped.

The bounded wait is tested in ``make unit-drain_wait``, which connects the
sequencer, the checker, the drain and the registers as in ``erm_dpas``. The
staging answers every fill pointer at once, and the stage array is a delay
line that brings each row copy to the drain at its taps with data made from
its tag and row. The testbench forces faults on chosen row copies: a stage
record with the failed bit, the failed bit alone (a lost record), a history
flip at the acceptance tap, and a lost copy, whose history entry loses its
live and parity bits together so that no check sees it. Every beat is compared
in order, and the error log, counters and interrupt are read over APB after
each phase.

.. list-table:: Bounded wait (``make unit-drain_wait``, LP)
   :header-rows: 1

   * - Phase
     - Outcome
   * - Failed row without its record, slot not replayed
     - Drain record, one replay, every beat exact, ``CNT_CORR`` 1, no log
   * - Single faults at the last record tap and the acceptance tap
     - One replay each, every beat exact, longest wait 79 cycles against the
       limit of 88
   * - Failed row without its record after a replay of its slot
     - Row poisoned, logged as type 12 at stage 8, interrupt raised
   * - Lost copy of row 2 of eight, port ready 100% and 60%
     - Row poisoned after 88 cycles, logged as type 16 with its slot, row and
       tag, ``CNT_UNCORR`` 1, interrupt raised, rows 3 to 7 reissued, every
       other beat exact and in order
   * - Lost last row, and lost last row of the last instruction
     - The same, and the drain moves on to the next instruction

With the timeout removed from a copy of the drain, the lost-copy phases hang
and fail. With the drain record removed, the bound checker fails at the first
lost record (``a_orphan_record``).

Budgets
-------

.. list-table:: Replay latency, LP
   :header-rows: 1

   * - Step
     - Cycles
   * - Check fires, record registered
     - 1
   * - Checker decision, restart registered
     - 1
   * - Sequencer presents the restart row
     - 1
   * - Hold RAM read to stage 0
     - 2
   * - Multiplier ahead of the partial (M_LAT)
     - 2
   * - Eight stages (8L)
     - 32
   * - Arrival to acceptance
     - 2
   * - Output register
     - 1
   * - Total, requirement 48
     - 42

.. list-table:: Slot lifetime at repeat count 8, LP
   :header-rows: 1

   * - Step
     - Cycles
   * - Operand arrival
     - 8
   * - Allocation and issue decision
     - 2
   * - Issue of eight rows
     - 8
   * - Issue to last beat
     - 39
   * - Retire and reallocation
     - 2
   * - Total, ten slots cover 80
     - 59

The result FIFO of 64 rows covers the 39 cycles from issue to output plus a
full instruction, so issue never waits for credit while the result port is
ready.

Registers and reset
-------------------

The registers are specified in the interface document, section "Registers".
The reset synchronizer ``erm_rst_sync`` releases the internal reset two edges
after ``rst_n`` rises. It contains three two-flop chains and a majority vote,
so an upset in one flop neither resets the block in traffic nor holds it in
reset. The chains are cleared asynchronously by ``rst_n``, so the vote output
still asserts the internal reset at once. The vote is an AND-OR majority. It
cannot glitch when only one chain changes, nor when all three rise together at
release. Every control register is reset. Datapath registers are
not, because their contents are ignored until a valid row loads them. The ready
outputs are gated by a registered out-of-reset flag, so they stay low in the
cycle the internal reset is released.

Synthesis
---------

``make synth`` synthesizes the three parts of the block that are laid out
separately and times each one before placement at 400 MHz. Every part runs the
stock OpenROAD flow for ASAP7 (Yosys synthesis, then an OpenROAD timing run of
``syn/sta.tcl``) from the one configuration ``syn/config.mk``, with the part
named by ``ERM_PART`` and its results in ``build/synth/PART``. ``make
synth-PART`` runs one part. After each part ``syn/report.py`` prints the cells
and flops per module, the largest register groups, the macros, the worst slack,
the ten worst paths, the named port paths and the count of the voted copies
(see "Voted copies" below). It fails when a report or one of its sections is
missing, when a line cannot be parsed, when any endpoint misses 2.5 ns, when a
named port path misses hold, and when a voted copy has lost a flop.

.. list-table:: Synthesis parts
   :header-rows: 1

   * - Part
     - Top and parameters
     - Contents
   * - ``lp_stage``
     - ``erm_syn_stage``, VARIANT 0, LANES 4
     - ``erm_stage`` with four LP cells and the stage's ``erm_bhold``
   * - ``dp_stage``
     - ``erm_syn_stage``, VARIANT 1, LANES 1
     - ``erm_stage`` with one DP cell and the stage's ``erm_bhold``
   * - ``ctl``
     - ``erm_syn_ctl``, VARIANT 0, LANES 16
     - ``erm_seq``, ``erm_stage_buf`` with its hold RAMs, ``erm_chk``,
       ``erm_drain`` with its result FIFO, ``erm_apb_regs``

Both wrappers are in ``syn/`` and are used by synthesis only. ``erm_syn_ctl`` is
``erm_dpas`` without the reset synchronizer and the stage array, with the ends
of the stage chain as ports (stage 0 inputs, stage 7 outputs, held B write and
detection records). It is a copy of the top's wiring, so a change to the
connections in ``erm_dpas`` must be made in ``erm_syn_ctl`` too. Its ``rst_n``
is the synchronized reset.

Flow settings
~~~~~~~~~~~~~

The flow reads the RTL with slang and synthesizes hierarchically. Modules below
1,000 NAND2 equivalents are merged into their parent (the platform default),
except in ``dp_stage``, where the limit is 100 so that the 3B adder
(``erm_fma_dp_triple``) stays a module of its own and can be counted. Note that
a kept module is optimized on its own, so constants and unused outputs do not
cross its ports. A lower limit therefore gives a higher count. With the limit
at 100, ``make synth-lp_stage`` gave 80,465 cells for the LP stage instead of
75,858.

``SYNTH_ARGS = -noabc`` only removes the generic ABC pass inside the Yosys
``synth`` script. The flow still maps every module with its own ABC speed
script against the slow-corner library at the SDC clock period, and adders
still get the flow's Kogge-Stone carry map. We keep the option because the
generic pass has been reported to turn that carry logic into ripple chains. We
have not compared the two settings ourselves. ``ADDER_MAP_FILE`` is empty, so
full adders are not mapped to the library's slow FA cells. Synthesis and timing
use the slow corner (``CORNER = WC``), and the fast corner is loaded for later
hold checks.

Every array over 4,096 bits is built from ASAP7 register-file macros by
``erm_ram_1r1w`` when ``ERM_RAM_MACRO`` is defined, which the configuration
does. The wrapper picks the smallest macro deep enough and places copies side by
side to cover the width. Smaller arrays, and the held B store (two arrays of
2,880 bits per stage), stay in flops. The macros register their read data on
the read clock, exactly as the behavioral array does.

.. list-table:: Macros
   :header-rows: 1

   * - Array
     - LP rows x bits
     - DP rows x bits
     - Macro
     - LP copies
   * - A hold RAM
     - 80 x 288
     - 80 x 576
     - ``fakeregfile_128x64``
     - 5
   * - C hold RAM
     - 80 x 576
     - 80 x 288
     - ``fakeregfile_128x64``
     - 9
   * - Result FIFO
     - 64 x 598
     - 64 x 598
     - ``fakeregfile_64x64``
     - 10

``syn/models`` holds simulation models of the three ASAP7 register files,
written from their Liberty views, since the PDK's own models do not match the
Liberty pins. ``make synth-ram-sim`` runs the staging unit testbench with the
hold RAMs built from these models.

Constraints
~~~~~~~~~~~

``syn/erm_syn.sdc`` is shared by all parts. Times are in ps. The clock is ideal
and there are no wire loads, because nothing is placed yet. The interface
specification gives no port timing, so the port delays below are our own
budget, and the same numbers serve the block ports and the cut between parts.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2,500
     - 400 MHz
   * - Input delay, max and min
     - 500 and 50
     - Clock to output of the driving flop and the wire, a fifth of the cycle
   * - Output delay, max and min
     - 500 and 0
     - Wire and setup of the receiving flop
   * - False path from ``rst_n``
     -
     - The reset net is not buffered before placement. Recovery and removal
       are timed once the reset tree is built.

Every other input has both delays and every output has both, so ``check_setup``
in ``syn/sta.tcl`` finds no unconstrained endpoint, and the report fails if it
does. For ``ctl`` the timing run also reports the worst setup path (slow
corner) and the worst hold path (fast corner) from each operand port's inputs
through its ``sbuf_Xdone`` and ``sbuf_Xbad`` nets into a register. The pairs
are listed in ``ERM_STA_PORTS`` in ``syn/config.mk``. We go through the driver
pin of each net, because ``-through`` on the net itself crashes the OpenROAD
build we use.

Results
~~~~~~~

All figures below are at the slow corner before placement, and each part's row
comes from its own ``make synth-PART`` run. The ``lp_stage`` row was measured
before the voted control state was added, which does not touch the stage. Every
part meets 2.5 ns.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - Failing endpoints
   * - ``lp_stage``
     - 132,885
     - 7,927
     - 0
     - 426
     - 0
   * - ``dp_stage``
     - 60,392
     - 5,299
     - 0
     - 650
     - 0
   * - ``ctl``
     - 32,054
     - 7,096
     - 24
     - 1,117
     - 0

The residue checks set the worst paths of both stage parts:

* ``lp_stage``: the adder's magnitude register (``add_mag_p3``) through
  normalize, round, the rounding residue check and the stage's detection logic
  into the flags parity, 2,036 ps with 44 levels. Until the rounding residue
  was reduced once per shift direction (``make synth-lp_stage``), the path
  started at ``add_below_p3`` and took 2,234 ps with 51 levels. Before the
  residue checks the worst path was the bank select into the M1 compressor rows
  at 1,590 ps.
* ``dp_stage``: the row's bank select (``stg_sb_in[24]``) through the B unpack
  and the operand residue into ``mul_res_m1``, 1,831 ps with 29 levels. The
  datapath's own worst path, the incoming partial through the alignment
  shifter into ``aln_res_p1``, is 1,811 ps. Between registers the worst is
  ``cell_limit_p2`` through the normalize shift into ``nrm_res_p3``, 1,778 ps
  with 37 levels.
* ``ctl``: an A port TID bit through the tag compare of the framing, the done
  pulse and the slot records' fill pointer pick into the sequencer's voted
  control state (``seq_ctl_a_q[99]``), 1,342 ps with 18 levels including the
  500 ps input delay. This is the operand port path described below. The worst
  path through the block is ``paddr`` through the APB read multiplexer to
  ``prdata``, 872 ps. Between registers the worst is the sequencer's voted
  control state into itself, 1,021 ps with 21 levels.

The same RTL without its keep attributes (``make synth-keep-check``) gives
30,067 cells and 5,965 flops for ``ctl``, so the kept copies cost 1,987 cells
and 1,131 flops.

At 16 lanes the LP record tree is two levels deeper than in the 4-lane part, so
the LP P3 check is the path to watch after placement.

Voted copies
~~~~~~~~~~~~

Yosys merges flops that have the same clock, reset and input, so the three
copies of a voted register would become one set of flops, and every vote would
pass with nothing behind it. Every block that loads voted copies therefore
carries the ``keep`` attribute, and the report counts the copies after every
synthesis run.

The count takes the RTL that synthesis started from (the flow's canonical
``1_1_yosys_canonicalize.rtlil``), runs ``proc`` on it and lists every register
with its width. A voted register is found by its name: three registers in the
same instance named ``X_a_Y``, ``X_b_Y`` and ``X_c_Y`` (``seq_ctl_a_q``,
``slt_rec_b_q``, ``vote_c_q``). For each of them the report then looks in the mapped
netlist (``1_2_yosys.v``) for a flop of every bit index of every copy, by its
full instance path. The part fails if one flop is missing from any copy, and
``ctl`` also fails if no voted register is found at all. A bit that synthesis
removed as constant would fail the count as well, which we accept, because a
voted bit should never be constant.

.. list-table:: Voted registers of ``ctl`` (``make synth-ctl``)
   :header-rows: 1

   * - Register
     - Bits
     - Flops per copy
   * - ``u_seq.ctl_X_q``
     - 143
     - 143
   * - ``u_seq.u_slots.rec_X_q``
     - 250
     - 250
   * - ``u_chk.ctl_X_q``
     - 50
     - 50
   * - ``u_drain.drn_ctl_X_q``
     - 58
     - 58
   * - ``u_stage_buf`` framing, three ports (``u_frame.u_vote.vote_X_q``)
     - 6 each
     - 6 each
   * - ``u_stage_buf`` slice address, three ports (``u_skid.u_vote.vote_X_q``)
     - 8 each
     - 8 each
   * - ``u_stage_buf.u_rd_vote.vote_X_q``
     - 20
     - 20
   * - ``u_stage_buf.u_run_vote.vote_X_q``
     - 1
     - 1

That is 12 registers of 564 bits, so 1,692 flops, and every copy is whole. The
stage parts have no voted register and print that they have none.

``make synth-keep-check`` shows that the count can fail. It copies ``rtl/`` and
``syn/`` to ``build/synth/nokeep``, deletes every ``(* keep *)`` line from the
copy, synthesizes ``ctl`` from it and passes only if the report fails on merged
copies. In its run, synthesis dropped two of the three copies of every voted
register, and 26 of the 36 copies lost flops. The product RTL is never changed
by this target.

The reset synchronizer (``erm_rst_sync``, three voted two-flop chains) is in
no synthesis part, so its chains are not counted. The stage's failed bits and
the DP adder's sum sign are held with their complement rather than voted, and
the count does not cover them. In the ``dp_stage`` netlist we found by hand
both flops of each ``stg_fail_m_q`` step and both ``add_sign_p2`` and
``add_sign_inv_p2``. The ``lp_stage`` netlist was not searched.

Operand port path
~~~~~~~~~~~~~~~~~

An operand port frames every beat in the cycle it is taken, and the done or bad
pulse of the framing sets the slot record and moves the fill pointer at the
same edge. The port inputs (``s_X_tvalid``, ``s_X_tlast``, ``s_X_tid``)
therefore reach the sequencer's voted state in one cycle. ``make synth-ctl``
times this path from the inputs, with the 500 ps maximum and 50 ps minimum
input delays, through each ``sbuf_Xdone`` and ``sbuf_Xbad`` net into any
register.

.. list-table:: Port paths of ``ctl`` (``make synth-ctl``)
   :header-rows: 1

   * - Through
     - Setup slack (ps)
     - Arrival (ps)
     - Levels
     - Endpoint
     - Hold slack (ps)
   * - ``sbuf_adone``
     - 1,117
     - 1,342
     - 18
     - ``u_seq.seq_ctl_a_q[99]``
     - 134
   * - ``sbuf_abad``
     - 1,508
     - 956
     - 13
     - ``u_seq.u_slots.slt_rec_a_q[120]``
     - 144
   * - ``sbuf_bdone``
     - 1,160
     - 1,300
     - 17
     - ``u_seq.seq_ctl_a_q[86]``
     - 115
   * - ``sbuf_bbad``
     - 1,550
     - 913
     - 10
     - ``u_seq.u_slots.slt_rec_a_q[245]``
     - 134
   * - ``sbuf_cdone``
     - 1,143
     - 1,316
     - 18
     - ``u_seq.seq_ctl_a_q[69]``
     - 132
   * - ``sbuf_cbad``
     - 1,510
     - 954
     - 12
     - ``u_seq.u_slots.slt_rec_a_q[120]``
     - 139

The A done path is the worst path of the whole part. It starts at a TID bit,
goes through the tag compare and the done pulse, and then through the oldest
slot pick of the fill pointer into the voted state. The hold paths start at
TLAST and are only the set of the done bit in a record. Hold is timed with an
ideal clock here, so these figures do not stand for hold after clock tree
synthesis.

Where an LP lane's cells go
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The architecture plans about 8,000 cells per LP cell. With the residue checks
``lp_stage`` measures 32,573 cells per lane: alignment 7,040, the four slices
5,098, adder 3,866, rounding 2,331, unpack 844, the mod-3 trees of every check
9,488, and the stage's own logic and held B store the rest. The table below is
the run before the residue checks, at 18,964 cells per lane, of which 15,264
were in the cell's own modules. It divides the 4-lane part by four.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells per lane
     - Flops per lane
     - Largest registers
   * - ``erm_align_lp``
     - 4,949
     - 463
     - aligned terms at P2 (245), products at P1 (136)
   * - ``erm_mul_slice`` (four)
     - 4,012
     - 424
     - carry-save cut at M1 (248), sum and carry at P0 (176)
   * - ``erm_add_lp``
     - 3,727
     - 90
     - magnitude at P3 (51)
   * - ``erm_round_lp``
     - 1,732
     - 40
     -
   * - ``erm_unpack_lp``
     - 844
     - 0
     -
   * - ``erm_stage`` share (cell glue, bank select, A skew, controls)
     - 1,679
     - 436
     - A skew (192, the 256-bit beat over four lanes), product exponents at
       M1 and P0 (80)
   * - ``erm_bhold`` share
     - 2,021
     - 472
     - held B store (360), banks, tags and preload register (112)
   * - Total
     - 18,964
     - 1,925
     -

The plan cannot be met by the staging or the stage wrapper. The arithmetic
alone is 15,264 cells, about twice the plan, and three of its parts each come
close to half of it: the five-addend alignment into the 48-bit window with one
sticky bit per addend, the four 12x12 Booth slices with their compressor trees,
and the 52-bit five-term adder. The held B store is 360 flops per lane because
it keeps B for all ten slots. At 16 lanes the A skew and the stage controls are
shared by four times as many lanes, so the stage share per lane will be lower,
while the cell and held B figures stay. The residue checks that are being added
to the cells will raise these numbers.

The DP cell is in the same position. Its own modules in ``dp_stage`` come to
29,541 cells against a plan of about 15,000. The largest are the normalization
(6,072), the eighteen ``erm_csa_32`` compressor blocks (5,928), the radix-8
partial products (4,716) and the 106-bit add (3,461). The 1-lane part also
carries the whole 512-bit A skew (1,536 flops), which the full-size stage
shares between four lanes.

Flops removed from the staging
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The one-entry register slices and the late C read (see "Operand staging") were
measured by ``make synth-ctl`` on the previous staging RTL and on the current
one.

.. list-table::
   :header-rows: 1

   * - Part of ``ctl``
     - Cells before
     - Cells after
     - Flops before
     - Flops after
   * - Staging (``erm_stage_buf`` with its ports, slices and framing)
     - 23,150
     - 12,095
     - 5,575
     - 2,969
   * - Whole ``ctl`` part
     - 43,706
     - 32,597
     - 9,200
     - 6,594

The skid entries held 1,470 flops (A 297, B 585 and C 585 bits of data with
parity, TLAST and TID, and three valid bits). The C data pipe of M_LAT + 1 rows
(1,728 flops in LP) became one registered row of 576 flops and a pipe of 20
flops for the address, the C = 0 bit and the valid bit. The slack of ``ctl``
did not change.

The 3B multiple of the DP multiplier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``erm_fma_dp_triple`` forms 3B from the unpacked B significand at M0 for every
row, and the multiplier registers it at M1 (``mul_y3_m1``). In ``dp_stage`` it
is 637 cells, and the worst path through it (bank select, B unpack, the 55-bit
add, into ``mul_y3_m1``) arrives at 1,566 ps with 925 ps of slack, so it is not
near the critical path. We keep it in the cell. Moving it to the bank preload
would save about 500 cells per lane (the adder less two 55-bit bank
extensions) and nothing in timing. It would also need the instruction's format
and input flush mode at preload, because 3B is formed from the unpacked
significand, and the preload mark does not carry them. The adder's inputs only
change when the bank in use or the instruction changes, so it costs little
power where it is.

Limits of these figures
~~~~~~~~~~~~~~~~~~~~~~~

The timing is before placement, with an ideal clock and no wire loads, so the
slack will shrink after placement. The stage parts have 4 lanes (LP) and 1
lane (DP), so nets that span all lanes, such as the bank select, have a quarter
of their full-size fanout. Only setup is reported, apart from the hold figures
of the operand port paths with an ideal clock. Hold is checked after clock
tree synthesis. The cell counts include the ASAP7 tie and buffer cells that
Yosys inserts, and no filler or tap cells.
