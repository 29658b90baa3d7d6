Ermine-DPAS interface
=====================

Ermine-DPAS computes R = A*B + C for one instruction of M rows, where M is
1 to 8. B is held in an array of 8 stages by 16 lanes (4 lanes in the binary64
build), rows of A stream through the stages, and every row of R leaves as one
512-bit beat on the result port. The arithmetic of one stage is in the design
document, section "Arithmetic".

The top module is ``erm_dpas``, built in two variants from one source.

=============  ========  ========  ===================================================
Parameter      LP build  DP build  Meaning
=============  ========  ========  ===================================================
``VARIANT``    0         1         Low-precision array or binary64 array
``LANES``      16        4         Lanes per stage (columns of R)
``STAGES``     8         8         Stages (K-slices of B)
``A_W``        256       512       A data width, derived from ``VARIANT``, never set
``C_W``        512       256       C data width, derived from ``VARIANT``, never set
=============  ========  ========  ===================================================

``LANES`` and ``STAGES`` take smaller values only for proofs and layout. Port
widths and beat counts do not change with them. Lane fields beyond the last
lane are ignored on input and driven to zero on output, and A fields beyond the
last stage are ignored.

Clock and reset
---------------

The block has one clock, ``clk``, and one active-low asynchronous reset,
``rst_n``. Reset is released inside the block through a voted synchronizer,
so one upset flop neither asserts nor holds the internal reset. Counting the rising edges of ``clk`` at which ``rst_n`` is
high, the internal reset ends at the second edge, and every unit leaves reset
at the third. The cycle after that third edge is the first cycle out of reset.

Reset discards every instruction and operand in flight, the queues, the
counters and the registers. While ``rst_n`` is low, and until the first cycle
out of reset, every ready output (``s_cmd_ready``, ``s_a_tready``,
``s_b_tready``, ``s_c_tready``, ``pready``), ``m_r_tvalid`` and ``irq`` are
low. In the first cycle out of reset ``s_cmd_ready`` and ``pready`` are high,
and a command or APB access presented in that cycle is accepted. An operand
port's ``TREADY`` rises as in normal operation once a command needs it. The
execution unit must resend every instruction whose last result beat it had not
received before the reset.

``m_r_tuser`` and ``m_r_tlast`` are zero from reset until the first result
beat. ``m_r_tdata`` is not reset and has no meaning while ``m_r_tvalid`` is
low.

Ports
-----

==========  ===============================================  =====  =====  ============================================
Interface   Ports (direction)                                LP     DP     Protocol
==========  ===============================================  =====  =====  ============================================
Clock       ``clk``, ``rst_n`` (in)                          1      1      Clock, active-low asynchronous reset
Command     ``s_cmd_valid``, ``s_cmd_data`` (in),            64     64     Valid/ready, one command per transfer
            ``s_cmd_ready`` (out)
A           ``s_a_tvalid``, ``s_a_tdata``, ``s_a_tlast``,    256,   512,   AXI4-Stream slave, M beats per instruction
            ``s_a_tid``, ``s_a_tuser`` (in),                 16     16
            ``s_a_tready`` (out)
B           ``s_b_tvalid``, ``s_b_tdata``, ``s_b_tlast``,    512,   512,   AXI4-Stream slave, 8 beats (LP) or 4 beats
            ``s_b_tid``, ``s_b_tuser`` (in),                 32     32     (DP) per instruction
            ``s_b_tready`` (out)
C           ``s_c_tvalid``, ``s_c_tdata``, ``s_c_tlast``,    512    256    AXI4-Stream slave, M beats per instruction,
            ``s_c_tid`` (in), ``s_c_tready`` (out)                         none when C = 0
R           ``m_r_tvalid``, ``m_r_tdata``, ``m_r_tuser``,    512,   512,   AXI4-Stream master, M beats per
            ``m_r_tlast`` (out), ``m_r_tready`` (in)         81     81     instruction, in command order
APB         ``psel``, ``penable``, ``pwrite``, ``paddr``,    32     32     APB4 completer, 12-bit address
            ``pwdata``, ``pstrb``, ``pprot`` (in),
            ``prdata``, ``pready``, ``pslverr`` (out)
Interrupt   ``irq`` (out)                                    1      1      Level, active high
==========  ===============================================  =====  =====  ============================================

The widths are those of the data signals (``TDATA``, and ``TUSER`` for A, B
and R). ``s_a_tuser`` and ``s_b_tuser`` carry the block scales of section
"Block scales". They are taken with their beat, and the DP build and every
instruction without ``mx`` ignore them.
``TID`` on the operand ports is 8 bits wide and carries the tag of the command
the packet belongs to. The streams have no ``TKEEP`` or ``TSTRB``, and every
beat is full.

Command word
------------

=======  ==============  ======================================================================
Bits     Field           Meaning
=======  ==============  ======================================================================
3:0      ``fmt``         0 BF16, 1 FP16, 2 E4M3, 3 E5M2, 4 INT8, 5 INT4, 6 E2M1, 7 E2M3,
                         10 E3M2 (LP build), 8 binary64, 9 binary32 (DP build). Any other
                         value is illegal.
6:4      ``rep``         Repeat count minus one, so M = ``rep`` + 1
7        reserved        Must be zero
8        ``in_flush``    Denormal A, B, C and incoming partial values are read as zero of the
                         same sign
9        ``out_flush``   A stage result that is denormal after rounding is written as zero of
                         the same sign
10       ``a_signed``    INT8 and INT4. A elements are signed (1) or unsigned (0)
11       ``b_signed``    INT8 and INT4. B elements are signed (1) or unsigned (0)
12       ``c_zero``      C is zero and no C packet is sent
13       ``sr``          LP build: round the floating formats stochastically. Reserved in
                         the DP build
14       ``bt``          The B packet is lane-major (section "Transposed B load")
15       ``mx``          LP build: apply the block scales of the A and B streams. Legal with
                         ``fmt`` 2, 3, 4, 6, 7 and 10. Reserved in the DP build
23:16    ``tag``         Returned in the result TUSER and expected in operand TID
39:24    ``seed``        LP build: seed of stochastic rounding, ignored while ``sr`` is clear.
                         Reserved in the DP build
63:40    reserved        Must be zero
=======  ==============  ======================================================================

A command is illegal if a reserved bit is set, ``fmt`` names a format that the
build does not have, or ``mx`` is set with ``fmt`` 0, 1 or 5. In the DP build
bits 13, 15 and 39:24 are reserved, so a DP command with any of them set is
illegal, and bit 14 (``bt``) runs in both builds. Bits 14 and 15 were reserved
before release 1.2. In the LP build a
command with bit 13 or any of bits 39:24 set was illegal in release 1.0 and now
runs. The INT8
and INT4 modes are ignored for the floating formats, and the denormal modes and
``sr`` are ignored for INT8 without ``mx`` and for INT4.

Stochastic rounding draws its random values from the seed and the position of
each stage result, as the design document states in section "Stochastic
rounding". Instructions with the same seed get the same random values, so the
execution unit must choose a new seed for each instruction whose rounding
should be independent of earlier ones. A replayed instruction rounds exactly as
its first issue would have.

Operand layouts
---------------

Stage s holds K-slice s of B. In the LP build a slice is one 32-bit dword per
lane, which holds two 16-bit elements, four 8-bit elements or eight INT4
elements. Element i of a dword is bits ``16i+15:16i`` (16-bit formats),
``8i+7:8i`` (8-bit formats) or ``4i+3:4i`` (INT4).
E2M1 has eight elements per dword (``4i+3:4i``), and E2M3 and E3M2 four (bits
``8i+5:8i``, with bits ``8i+7:8i+6`` ignored).
In the DP build a slice is one 64-bit value per lane. A binary32 value sits in
the low half, the high half of a binary32 operand is ignored, and the high half
of a binary32 result is zero.

======  ===================  ==============================  ==========================================
Stream  Beat                 LP layout                       DP layout
======  ===================  ==============================  ==========================================
B       beat s, s = 0 to 7   bits ``32l+31:32l`` are lane l  bits ``64l+63:64l`` are lane l of stage 2b,
        (LP), b = 0 to 3     of stage s                      bits ``256+64l+63:256+64l`` lane l of
        (DP)                                                 stage 2b+1
A       beat r is row r      bits ``32s+31:32s`` are the     bits ``64s+63:64s`` are the value of
                             dword of stage s                stage s
C       beat r is row r      bits ``32l+31:32l`` are lane l  bits ``64l+63:64l`` are lane l (binary64
                             (FP32 or INT32)                 or binary32)
R       beat r is row r      bits ``32l+31:32l`` are lane l  bits ``64l+63:64l`` are lane l, bits
                             (FP32 or INT32)                 511:256 zero
======  ===================  ==============================  ==========================================

The B layout above is the stage-major one. With ``bt`` the packet is
lane-major instead, as an N x K weight matrix is stored:

======  ===================  ===========================================  ========================================
Stream  Beat                 LP layout with ``bt``                        DP layout with ``bt``
======  ===================  ===========================================  ========================================
B       beat j, j = 0 to 7   bits ``256h+32s+31:256h+32s`` are lane       bits ``64s+63:64s`` are lane j of
        (LP) or 0 to 3 (DP)  2j+h of stage s (h = 0, 1)                   stage s
======  ===================  ===========================================  ========================================

The element order inside a dword or value is the same in both layouts, and so
are the beat counts, so a lane-major packet lands in the held B store exactly
where the stage-major packet it stands for would. For example, in the LP build
the dword of stage 5, lane 11 is bits ``32*11+31:32*11`` of beat 5 without
``bt``, and bits ``256+32*5+31:256+32*5`` of beat 5 with it (j = 5, h = 1).
Where ``LANES`` is reduced, the fields of missing lanes are ignored and their
beats are still sent and counted. A replay reads the held B store, so it needs
no new packet.

For row r and lane l the result is the chain of eight stage operations in
stage order::

    p(-1) = C[r][l]            (+0 when c_zero)
    p(s)  = stage_s(p(s-1), A[r].slice(s), B.slice(s)[l])
    R[r][l] = p(7)

In the LP build ``stage_s`` is the fused DPn.5 of the design document, section
"Arithmetic", with n = 2 for BF16 and FP16, n = 4 for E4M3, E5M2, E2M3, E3M2
and INT8, and n = 8 for INT4 and E2M1. In
the DP build it is one fused multiply-add, ``fma(a, b, p)``.

Block scales
------------

Formats 6, 7 and 10 are ``float4_e2m1fn``, ``float6_e2m3fn`` and
``float6_e3m2fn`` as ml-dtypes defines them. They have no infinity or NaN and
run with or without ``mx``. An instruction with ``mx`` multiplies every product
of stage s by 2^(XA + XB - 254), where XA is the A scale of the row and XB the B
scale of the lane for the stage's block g = s / 4. A scale is an E8M0 byte
(``float8_e8m0fnu``): X stands for 2^(X - 127), and 255 is NaN. With ``mx``,
INT8 is MXINT8: each element is its signed value times 2^-6, ``a_signed`` and
``b_signed`` are ignored, and the result is FP32 with flags like every ``mx``
format. MXINT8 rounds as ``sr`` selects and takes both denormal modes, and
since its elements are integers, input flush acts on the partial alone. The
arithmetic, the NaN scale and the flags are in the design document, section
"Block scaling".

==========  ===============================  ======================================
Port        Bits                             Scale
==========  ===============================  ======================================
A TUSER     ``8g+7:8g`` of beat r            XA of row r for block g (g = 0, 1)
B TUSER     ``16h+8g+7:16h+8g`` of beat j    XB of lane 2j+h for block g, in both B
                                             layouts
==========  ===============================  ======================================

A block of an 8-bit or 6-bit format is therefore 16 elements of A and of B, and
one of E2M1 is 32. An OCP block of 32 elements of an 8-bit format is sent as
two equal scales. In the DP build bit 15 is reserved and both TUSER ports are
ignored.

Result TUSER
------------

=======  ============  ==================================================================
Bits     Field         Meaning
=======  ============  ==================================================================
0        ``poison``    The beat's data must not be used. Its data bits are zero.
1        ``nv``        Invalid operation
2        ``of``        Overflow
3        ``uf``        Underflow
4        ``nx``        Inexact
7:5      ``row``       Row index r of the beat
15:8     ``tag``       The command's tag
16       ``upar``      Even parity over bits 15:0 and ``m_r_tlast``
80:17    ``dpar``      Even parity of each data byte, bit 17 + i over ``m_r_tdata[8i+7:8i]``
=======  ============  ==================================================================

The flags of beat r are the OR of the flags of rows 0 to r of the instruction
over every lane and stage, so the TLAST beat holds the flags of the whole
instruction. A poisoned row adds no flags, whether it was poisoned in the array
or at the result FIFO read, and INT8 rows raise no flags. ``m_r_tlast`` is set
on the beat of row M-1.

The parity bits let the writeback check every beat end to end, and the
receiver must treat a beat whose parity does not match as poisoned. The data
byte parity is the parity that the last stage generated when it packed the row,
carried through the result FIFO and the output register and never generated
again. ``upar`` is generated in the cycle of the drain's last check of the
beat, from the metadata and TLAST that the beat leaves with, so it covers the
poison bit that this check may set. A poisoned beat and the upper 256 data bits
in the DP build are zero, and so are their parity bits.

Operand flow and ordering
-------------------------

The block accepts up to four commands ahead of the ten instruction slots, so up
to fourteen commands may be accepted before any result leaves. A command owns a
slot from its allocation until its last result beat is taken. Commands leave
the queue in order, one per clock edge, each at the first edge after its
acceptance at which a slot is free. Each operand port fills the oldest slot
that still lacks that operand, in command order, and holds ``TREADY`` low while
no slot needs it. The ports are independent, so A, B and C
for one instruction may arrive in any order relative to each other, and the
operands of a later instruction may arrive before a result of an earlier one
leaves. Results leave in command order.

Each packet is checked against the slot it fills:

* The ``TID`` of the first beat must equal the slot's tag. A packet whose first
  beat has another ``TID`` is a stray. It is discarded up to and including its
  TLAST beat, and the slot keeps waiting. Commands in flight must therefore
  have tags that differ from those of their neighbours.
* A packet whose TLAST comes before the command's beat count (M for A and C, 8
  or 4 for B) is short. It closes the operand, the missing rows hold stale data,
  and every row of the instruction leaves poisoned.
* A packet with more beats than the count is long. The extra beats are
  discarded up to and including TLAST, and every row of the instruction leaves
  poisoned. The slot lacks the operand until that TLAST, so ``TREADY`` stays
  high for the extra beats.

Stray, short and long packets set the port's bit in ``PROTO_STATUS``. A stray
bit is set one clock edge after the edge that takes the packet's first beat. A
short or long bit is set one edge after the edge that takes the packet's TLAST
beat. Later instructions are not affected, because each port realigns on TLAST.

An illegal command is allocated a slot and consumes its operands by the beat
counts above (C only when ``c_zero`` is clear). Every row of it leaves poisoned,
and ``PROTO_STATUS.illegal`` is set one edge after the command is allocated its
slot. A C packet sent for a ``c_zero`` command is taken by the next command that
needs C, or discarded as a stray when the tags differ.

Errors, replay and poison
-------------------------

Parity and residue checks cover the datapath from the ports to the result FIFO.
When a check fails on a row, the row and every row issued after it are
reissued from the held operands. An instruction is replayed at most once. A
failure in an instruction that has already been replayed, or in storage that
replay cannot correct, poisons the failing row, which leaves with TUSER poison
set and zero data. The first such event is captured in the error log,
``CNT_UNCORR`` counts it, and ``INT_STATUS.uncorr`` is set.

An instruction that was replayed and retires with no poisoned row counts as
corrected. So does a cycle in which voted control state was repaired, once per
cycle however many bits of the sequencer, the checker, the drain and the
operand staging were repaired in it. A repair is not logged, is not a type 15
event and leaves ``CNT_UNCORR`` unchanged.

.. list-table::
   :header-rows: 1

   * - Storage
     - Protection
     - A transient flip ends as
   * - Pipeline registers of the array, sideband, skew registers, B banks
     - Parity, residue, slot tag
     - Corrected by one replay
   * - ``sr`` (bit 33) and ``seed`` (bits 49:34) of the row sideband, in the
       sequencer's issue registers, the skew registers of every stage and the
       drain's sideband delay (LP)
     - Sideband parity
     - Type 5 at the input of the next stage (stage 0 for the sequencer), or
       type 12 at the drain, corrected by one replay
   * - Random value unit of each LP lane cell in P2 (``sr_en_p2``,
       ``sr_mix_p2``, ``sr_par_p2``)
     - Parity over ``sr`` and the partly hashed word
     - Type 7 in P2, corrected by one replay
   * - Random value unit of each LP lane cell in P3 (``sr_en_p3``,
       ``sr_rand_p3``, ``sr_par_p3``)
     - Parity over ``sr`` and the random value
     - Type 9 in P3, corrected by one replay
   * - INT4 dot unit of each LP lane cell (``dot_cut_m1``, ``dot_res_m1``,
       ``dot_s_q``, ``dot_c_q``, ``dot_res_q``)
     - Mod-3 residue of the dot sum
     - Type 6 in P0, corrected by one replay
   * - Issue history
     - Parity
     - Corrected by one replay of the oldest row not yet written, or with no
       row in flight cleared and counted in ``CNT_CORR`` without a replay
   * - A and C hold RAMs, held B store, the A scales beside each A row and the
       B scales in each held B entry (LP)
     - Byte parity, one parity bit per scale byte
     - Poisoned, because the replay rereads the same data
   * - A scales in the skew registers of every stage and B scales in the banks
       (LP)
     - Parity per scale byte, the bank tag
     - Type 1 (A) or 2 (B) at the cell's unpack of an ``mx`` row, corrected by
       one replay
   * - Scale sum, NaN-scale bit and widened exponents of each LP lane cell
     - Parity or residue of the step's registers
     - Types 7 to 9 as for the other exponent registers, corrected by one
       replay
   * - ``bt`` of the B write in the operand staging
     - Three copies, voted with the slot and beat
     - Corrected in place, counted in ``CNT_CORR``
   * - Result FIFO
     - Byte parity
     - Poisoned, the beat leaves with poison set
   * - Voted control state (listed below)
     - Three copies, voted
     - Corrected in place, counted in ``CNT_CORR``, not logged
   * - Reset synchronizer
     - Three chains, voted
     - Outvoted, not counted
   * - Other bits of the commands queued in the sequencer, ``sr`` and ``seed``
       included
     - Parity
     - Every row of the instruction poisoned, type 15. Its packets are still
       taken by its own tag and beat counts, so no protocol error is raised
       and later instructions are not affected.
   * - Slot table of the drain
     - Three copies with parity each
     - Remaining rows of the instruction poisoned, type 15
   * - Result port register (data, TUSER, TLAST)
     - Byte parity and ``upar`` in TUSER
     - Detected by the receiver's check of the beat, not by the block
   * - A row copy that no check can see, after two upsets
     - Drain wait limit
     - Poisoned, type 16

The voted control state is: the control registers of the sequencer and the
drain (pointers, counters, credits, issue outputs), ``tag``, ``rep`` and
``c_zero`` of the commands queued in the sequencer, the slot records of the
sequencer (with ``bt`` in both builds and ``sr``, ``seed`` and ``mx`` in the
LP build), the restart, replayed
and error log registers of the checker, the framing, B routing (slot, beat and
``bt`` of the B write) and read pipeline registers of the operand staging, and the retire valid and retire
slot beside the result port register.

Fault model
~~~~~~~~~~~

The protection is built for one upset at a time. One flop changes state in a
cycle, and the block has recovered from it (a replay has ended, or a voted
register has been rewritten from its vote at the next edge) before the next
one. Under this model every result beat is exact, poisoned and logged, or
flagged to the receiver by its own parity, and the block never stops. With the
result port ready, a replayed row's beat leaves within 48 cycles of the cycle
the check fired.

The state that stochastic rounding and INT4 add follows the same model, with
the outcomes in the table above. A replay takes ``sr`` and ``seed`` from the
voted slot record and computes the random value again, so a replayed
stochastic row leaves with the beat its first issue would have given. A flip
of ``sr`` or ``seed`` in a stage's skew register after that stage's cells have
read them (step P1) does not change the row, but the next stage or the drain
still sees the sideband parity error and the row is replayed. The random value
unit checks every valid row, so a flip there is replayed on a round-to-nearest
or integer row too. The dot unit loads and checks only INT4 rows, and a flip
while no INT4 row is in its step is overwritten before it is read.

The transposed B load and block scaling follow the same model. A flip of one
copy of the B write's ``bt`` is outvoted, so a beat is never written with the
layout of the next packet. A scale is held like the operand it travels with:
a flip in the A hold RAM or a held B entry is poisoned, logged and counted in
``CNT_UNCORR``, and a flip in a skew register, a bank or a lane cell is
replayed, and the row leaves with the beat its first issue would have given.
Scales are checked only on ``mx`` rows, so a flip on a row without ``mx``
changes nothing and is not reported.

The output register follows the last check of the block, so a flip there while
a beat waits on the port is seen only by the receiver, through the beat's
``dpar`` or ``upar``. When the waiting beat carries TLAST, the retire reads the
same poison and flag bits. A flag bit flipped from 0 to 1 is then added to
``FLAGS``, and one flipped from 1 to 0 is left out of it. A poison bit flipped
from 0 to 1 keeps a replayed instruction out of ``CNT_CORR``. One flipped from
1 to 0 counts it there when the TLAST row was its only poisoned row, and leaves
it out when an earlier row of the instruction left poisoned, because the retire
also sees the poison of the instruction's earlier beats. Neither changes
``FLAGS``. Nothing is logged. The
beat, its slot and the other instructions are not changed. A receiver that sees
a parity error on an instruction's beat must therefore treat that instruction's
contribution to ``FLAGS`` and ``CNT_CORR`` as unknown.

The drain waits a bounded time for every issued row. It counts the cycles in
which its expected row is neither accepted nor the next row the sequencer will
issue, and the count restarts whenever the expected row changes. In the 88th
such cycle in a row (``ERM_DRN_WAIT``) the row is given up. It leaves as a
poisoned beat in its own place, with its own tag and with TLAST if it is the
last row, and it is logged as type 16 at stage 8 with its slot, row and tag and
counted in ``CNT_UNCORR``. Every row copy in flight is then discarded and the
rows after the given-up row are issued again in command order, poisoned if
their instruction had already been replayed. A row with at most one upset in
the block is never given up.

The following lie beyond the model. The block goes on in every case, but the
outcome is not guaranteed.

* The same bit of two copies of a voted register flips in one cycle. The two
  copies outvote the good one, and the wrong value is taken as repaired and is
  not detected. A double flip of the drain's expected row, for example, can
  repeat beats of an instruction before a restart realigns the sequencer and
  the drain.
* Three copies of one entry of the drain's slot table flip. The instruction can
  leave with a wrong number of beats.
* The live and parity bits of one issue history entry flip, or any pair that
  hides a row copy from every check. The drain's wait limit gives the row up as
  a poisoned beat (type 16).
* A second upset hits a row that is being replayed. The row is poisoned and
  logged, which is the designed outcome and not a gap.
* Combinational logic glitches into a register. This is seen as the register
  flip it causes, and the residue and parity checks of the datapath cover it.
  The fault campaigns flip registers only.

Registers
---------

The APB completer has zero wait states. An access to an unmapped address
completes with ``PSLVERR`` high, a read returns zero, and a write has no effect.
An address that is not a multiple of 4 is unmapped. Writes ignore ``PSTRB`` and
``PPROT``, and reserved bits read as zero.

======  ================  ==========  ==========  ==========================================================
Offset  Name              Access      Reset       Fields
======  ================  ==========  ==========  ==========================================================
0x000   ``ID``            RO          0x44504153  Block identifier
0x004   ``VERSION``       RO          0x00010001  Major 31:16, minor 15:0
0x008   ``CONFIG``        RO          build       ``variant`` 1:0, ``lanes`` 12:8, ``stages`` 19:16,
                                                  ``slots`` 27:24, ``sr`` 28 and ``int4`` 29 (1 in the
                                                  LP build: stochastic rounding and INT4),
                                                  ``bt`` 30 (1 in both builds), ``mx`` 31
                                                  (1 in the LP build: block scaling)
0x010   ``CTRL``          RW          0x1         ``enable`` 0. While clear, no command is accepted.
                                                  Instructions already accepted complete.
0x014   ``STATUS``        RO          0x1         ``idle`` 0 (no command queued, no slot in use, no result
                                                  beat pending), ``slots`` 11:8 (slots in use)
0x018   ``INT_STATUS``    W1C         0x0         ``uncorr`` 0, ``proto`` 1, ``corr`` 2
0x01C   ``INT_ENABLE``    RW          0x0         Same bits as ``INT_STATUS``
0x020   ``PROTO_STATUS``  W1C         0x0         ``illegal`` 0, ``a_short`` 1, ``a_long`` 2, ``a_stray`` 3,
                                                  ``b_short`` 4, ``b_long`` 5, ``b_stray`` 6, ``c_short`` 7,
                                                  ``c_long`` 8, ``c_stray`` 9
0x024   ``FLAGS``         W1C         0x0         Sticky IEEE flags of retired instructions: ``nv`` 0, ``of``
                                                  1, ``uf`` 2, ``nx`` 3
0x030   ``ERRLOG0``       RO, W1C on  0x0         ``valid`` 0, ``overflow`` 1, ``type`` 12:8, ``slot`` 19:16,
                          bit 0                   ``row`` 22:20, ``tag`` 31:24
0x034   ``ERRLOG1``       RO          0x0         ``stage`` 3:0 (8 drain, 9 control), ``lane`` 11:8
0x040   ``CNT_CORR``      RO, write   0x0         Instructions corrected by replay plus cycles with a
                          clears                  repaired control register, saturating at 0xFFFFFFFF
0x044   ``CNT_UNCORR``    RO, write   0x0         Cycles with one or more uncorrected events (each event
                          clears                  that the error log can capture), saturating
0x048   ``CNT_RETIRED``   RO, write   0x0         Instructions retired, saturating
                          clears
======  ================  ==========  ==========  ==========================================================

An instruction retires at the clock edge that takes its TLAST beat, and
``FLAGS`` and ``CNT_RETIRED`` take it at that edge.

``INT_STATUS.proto`` is set by each event that sets a bit of ``PROTO_STATUS``,
and ``INT_STATUS.corr`` by each event that ``CNT_CORR`` counts, also once the
counter has saturated. A bit cleared by software
stays clear until the next such event. ``irq`` is high while
``INT_STATUS & INT_ENABLE`` is non-zero.

The error log holds the first uncorrected event. While ``valid`` is set a later
event only sets ``overflow``. Writing 1 to bit 0 of ``ERRLOG0`` clears
``valid`` and ``overflow`` together. The other fields of ``ERRLOG0`` and
``ERRLOG1`` keep their values until the next event is captured.

====  ==============================================================================
Type  Check
====  ==============================================================================
1     A parity
2     B bank parity
3     B bank slot tag
4     Partial or C parity
5     Row sideband parity
6     Multiplier residue: the carry-save product against the product of the input
      residues, the INT4 dot unit's pair against the sum of its element product
      residues, and the DP triple of B
7     Alignment residue: every aligned addend against the residue predicted from
      its unshifted value and the bits shifted out, the parity of the
      exponent, shift and sign registers of the alignment steps, and the parity
      of ``sr`` and the partly hashed word in P2
8     Adder residue: the sum against the sum of the term residues, and the parity
      of the registers beside the adder
9     Rounding residue: the rounded significand against the residue predicted from
      the sum, the normalization shift and the increment, the parity of the
      exponent, special-value and flag registers of the rounding step, and the
      parity of ``sr`` and the random value in P3
10    Stage control parity
11    Flags parity
12    Row lost before the drain, or a live, unpoisoned row that reaches the drain
      failed without the record of its check
13    Result FIFO parity, logged at stage 8 and lane 0 with the slot and row read
      with the word and that slot's tag
14    Issue history parity
15    Control state parity, of a command queue entry or the drain's slot table,
      logged at stage 9 with slot, row and tag zero
16    Drain wait timeout, an issued row not accepted within ``ERM_DRN_WAIT``
      cycles
====  ==============================================================================

Same-cycle outcomes
-------------------

Where a hardware update and an APB write meet on one register in one cycle, the
outcome is fixed as follows.

==============================================  ==================  ==================  ============================
Register                                        Hardware update     APB write           Outcome
==============================================  ==================  ==================  ============================
``INT_STATUS``, ``PROTO_STATUS``, ``FLAGS``     Sets a bit          Writes 1 to the     The bit stays set
                                                                    same bit
``ERRLOG0``                                     A new uncorrected   Writes 1 to bit 0   The log is cleared and then
                                                event                                   captures the new event
                                                                                        (``valid`` set,
                                                                                        ``overflow`` clear)
``CNT_*``                                       Counts one          Any write           The counter reads 1
                                                                                        afterwards
``CNT_CORR``                                    A control register  None                The counter adds 2 and
                                                repair and a                            saturates at 0xFFFFFFFF
                                                replay-corrected                        (0xFFFFFFFE reads
                                                retire                                  0xFFFFFFFF afterwards)
``CNT_CORR``                                    The same two        Any write           The counter reads 2
                                                                                        afterwards
``CTRL.enable``                                 A command is        Writes 0            The command in that cycle
                                                accepted                                is accepted, later ones
                                                                                        are not
==============================================  ==================  ==================  ============================

A read in the same cycle as a hardware update returns the value before the
update. When several uncorrected events meet in one cycle, the error log
captures the first in the order result FIFO parity, control state parity,
drain timeout, issue history, oldest poisoned row, and sets ``overflow``.

Software sees these registers through the C header ``rtl/erm_dpas_regs.h``.
