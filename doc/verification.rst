Ermine-DPAS verification
========================

Every expected result comes from the Python reference model in ``dv/model`` or
from an independent implementation, never from the design. The bound checkers
of ``rtl/sva`` are compiled into every simulation, so a failing assertion ends
the run. Measured figures and open items are kept in the README.

A checker is disabled while the reset of its unit is low, but a reset can be
shorter than the history a property reads, and a pulse between two clock edges
is never sampled. Each checker therefore counts the clock edges since its reset
ended (``warm``, saturating at 15 and zero at the start of a run). A property
or cover that looks back N edges through ``$past``, ``$stable``, ``$rose``,
``|=>`` or ``##N`` is judged only at an edge where ``warm`` is at least N. The
checkers' own history registers are cleared by the reset, read only under a
flag or pointer that the reset clears, or read under the same rule. No check
reads a value from before a reset of any length, and a check that looks back N
edges is idle for the first N edges after each reset. Only the checks of the
reset itself (``a_reset_first``, ``c_reset_idle``,
``erm_seq_sva.a_ready_after_reset``, ``erm_drain_sva.a_r_reset_low`` and
``a_r_reset_zero`` and the in-reset checks of ``erm_apb_regs_sva``) look at
edges in reset.

The replay limit is 48 cycles with the result port ready, from the cycle the
first check record fires (for an issue history error, the cycle before the
restart) to the cycle the replayed beat is taken.

Reference model
---------------

``erm_model.py`` is a transaction model of the block over the arithmetic of
``erm_fp.py``, and ``erm_gen.py`` writes the vector files from it. ``make
model-check`` (``check_model.py``) checks the model on fixed seeds against
arithmetic of its own, and a group with a failure or with no check fails. E4M3
and E5M2 products are compared over every operand pair, and BF16 and FP16 over
200,000 random pairs, the edge codes and every denormal, with operands decoded
by ml_dtypes. INT8 chains are checked with NumPy int32, single addends, exact
sums and DP chains with SoftFloat, framing and TUSER on hand-built streams, and
directed and cell cases against results worked by hand. Every stage result of
the LP top-level sets and every row of the cell sets is checked in exact
rational arithmetic with the 48-bit window, and every row of the DP sets with
SoftFloat and our own flush rule.

The BF16 and mixed cell sets must reach every corner bin of their formats at
least five times: zero, kept and flushed denormal, infinity, quiet and
signaling NaN inputs, infinity times zero, exact cancellation, overflow,
denormal and flushed results, a gap beyond the window, a sticky-only addend, a
negative zero result and correct rounding, and for INT8 the extremes and the
INT32 wrap. Overflow is not required of FP16, E4M3 and E5M2, nor infinity times
zero of E4M3.

Block scaling and bt
~~~~~~~~~~~~~~~~~~~~

Every code of E2M1, E2M3 and E3M2 is decoded with and without input flush and
compared with ml_dtypes (``float4_e2m1fn``, ``float6_e2m3fn``,
``float6_e3m2fn``), and every E8M0 code with ``float8_e8m0fnu``. The command
bits, format codes, TUSER widths, CONFIG bits, scale constants and the field
tops of the E2M1 and MXINT8 sums are read from ``rtl/erm_dpas_defs.vh`` and
must equal the model's. The products of every operand pair of the three formats
are compared as for E4M3, and every E2M1 pair once more through the doubled
integer codes the dot unit multiplies (2a times 2b, over 4). The product sums
of 20,000 random MXINT8 and E2M1 dwords, one in seven of them cancelling, must
equal a NumPy int32 dot product before scaling and sit below the field top that
a random scale moves.

Every stage of a new format or with ``mx`` is checked in exact rational
arithmetic. Each product is multiplied by 2^(XA + XB - 254), E2M1 and MXINT8
products enter as one exact sum and the other formats' products one by one,
and every addend is cut at the 48-bit window below the largest field top with
a sticky bit. A scale of 255 acts as a quiet NaN operand. The result and flags
must equal the rounded window sum bit for bit. The result must also lie within
half an ulp (one ulp with ``sr``) of the exact sum plus one window unit per
addend, and may overflow only when the exact sum is that close to the
threshold. The rule checks 15,000 random stages of each ``mx`` format (E4M3,
E5M2, MXINT8, E2M1, E2M3 and E3M2), most of them with ``mx`` and with scales
near 2^0, at both ends and at 255, and the 20,000 rows of each block-scaled
cell set: ``mx`` (the six formats mixed), ``e2m1``, ``e2m3``, ``e3m2`` and
``mxint8``.

Each of these cell sets must reach every corner below at least five times per
format: a NaN scale, alone and beside an invalid operation, a scale of 255
without ``mx``, overflow and underflow caused by the scales, a sticky-only
addend, exact cancellation, a negative zero result, zero products beside a -0
partial, a denormal result, a stochastic result other than the nearest one,
and for E2M3 and E3M2 set bits 7:6 in an element byte. MXINT8 need not reach
a scale of 255 without ``mx``, because INT8 without ``mx`` is the integer path
that these sets leave out, nor a negative zero result, because its zero product
sum is +0.

The transposed B load is checked by a round trip. For both builds, every lane
count and 1, 2, 4 and 8 stages, a random B matrix is packed stage-major and
lane-major with NumPy reshapes, and the model's held B store of either packet
must hold the matrix, with the fields of missing lanes and stages dropped. The
packets that the model builds back from the full matrix must be the same two.
The worked example of the interface document (section "Operand layouts") and
the places of XA and XB in the TUSER words are checked on their own.

Whole ``bt`` and ``mx`` instructions are rebuilt from the port data by a second
implementation: the B matrix from a reshape of the beats (transposed for
``bt``), XB from the B TUSER bytes, and every row stage by stage through the
exact rule above, a plain integer sum (INT8 and INT4 without ``mx``) or
SoftFloat (DP). It runs on random streams of every format of each build, 60
LP instructions, 15 more with 5 lanes and 80 DP, with ``bt`` on half, ``mx``
on most instructions whose format takes it, ``sr`` on some, junk in the
ignored bits 7:6, and random TUSER on half of the instructions without ``mx``.
Each ``bt`` instruction is also sent with its stage-major packet and must give
the same beats. The case file lines of ``bt``, ``mx`` and the scales (section
"Case files") are checked the same way on a small case file, and the place of
a lane-major dword, the scales and the command bits are checked directly.

The review cases MX-1, MX-2 and MX-4 (document "Design review") are one-row
instructions whose results are worked out apart from the model: exact
cancellation beside a tiny or a huge partial in E2M1 and MXINT8, the sign of a
zero product sum in every flush mode, and a NaN scale beside a signaling NaN,
infinity times zero or a quiet NaN, as well as a scale of 255 that must be
ignored without ``mx``. Each case is sent in both B layouts, and every lane
must hold the worked value and flags with poison clear. ``erm_gen.py review``
writes them as a vector file.

The command group checks that ``mx`` is legal only with formats 2, 3, 4, 6, 7
and 10 of the LP build and ``bt`` with every format of both builds, and that
CONFIG reads 0xFA081000 (LP) and 0x4A080401 (DP). The vector file writer and
reader are checked by a round trip, with and without TUSER fields, and the
stream read back must give the same R lines through the model.

Running the tests
-----------------

``make test`` runs every test in one make graph, each into
``build/results/<test>.status`` and ``.log``. A test whose binary failed to
build counts as failed ("not run"), and a test listed in
``dv/known_failures.txt`` is reported but does not fail the target. ``make ci``
adds lint, elaboration, the proofs, the mutants and coverage. The test results
start with the longest runs (``TEST_FIRST``), a list that must be extended by
hand when a long test is added.

Top-level testbench
-------------------

One testbench in ``dv/tb`` serves both builds, with one Verilator binary for
the LP tests and one for the DP tests (``make top-build-lp``, ``make
top-build-dp``). ``make top-run-<test>`` runs one test with
``+verilator+rand+reset+2`` and passes only when the run exits with status 0
and its last testbench line is ``TEST PASSED``.

The four feeders run independently in their own port's file order, so an
operand port can run ahead of the command port. A feeder inserts a gap cycle
with the probability ``+stall`` and the sink drops TREADY with the probability
``+rstall``, each port from its own xorshift generator. An idle feeder inverts
its data and TID every cycle to expose a beat taken without TVALID, and the APB
requester checks ``PSLVERR`` and zero wait states.

The scoreboard compares the 512 data bits, TUSER bits 15:0 and TLAST of every
beat in command order, and data above the last lane must be zero. The sink
checks every beat as the receiver must (interface document, section "Result
TUSER"): ``upar`` against the parity of TUSER bits 15:0 and TLAST, and each
``dpar`` bit against its data byte. A missing or malformed vector file, an
unknown mode and the watchdog fail the test.

==========================  ===================  ============================================================
Plusarg                     Default              Meaning
==========================  ===================  ============================================================
``+vec=<path>``             none                 Vector file
``+mode=<name>``            ``stream``           ``stream``, ``proto``, ``reset``, ``reset_short``, ``apb``,
                                                 ``rate``, ``fault``, ``review`` or ``campaign``
``+seed=<n>``               1                    Seed of the stall generators
``+stall``, ``+rstall``     0, 0                 Percent of gap cycles on each input port and of TREADY low
                                                 on the result port
``+idlecycles``             4,000                Watchdog, cycles without a beat while beats are outstanding
``+maxcycles``              2,000,000            Watchdog, cycles of the run
``+reset1``, ``+reset2``    a third, two thirds  Reset points of the reset test, in completed instructions
``+instrs=<n>``             6                    Instructions of the register test
``+powerup=<n>``            off                  Hold ``clk`` still until ``rst_n`` has been pulsed low at power-up,
                                                 with n rising edges of ``clk`` while it is low (0, 1 or 2)
``+fault=<name>``           ``transient``        ``transient``, ``double``, ``hold``, ``cell`` or
                                                 ``cell_double``
``+review=<name>``          none                 Review test
``+passes=<n>``             1                    Replays of the vector file
``+gapmin``, ``+gapmax``    100, 300             Fewest and most cycles between two faults
``+btearly``                off                  Check that B packets followed each other across a change of
                                                 layout and that every
                                                 instruction issued as early as its B TLAST allows (stream)
``+needbt``                 off                  Require ``bt`` in the stimulus: both layouts (rate), short,
                                                 long and stray B packets of ``bt`` instructions (proto), a
                                                 ``bt`` B packet open at every reset (reset)
==========================  ===================  ============================================================

Vector files
~~~~~~~~~~~~

``erm_gen.py top`` writes one text file per vector set to
``<build>/vectors/<name>.vec``, with white space between fields, hex without
``0x`` and ``#`` starting a comment line.

====================================  ====================================================================
Line                                  Fields
====================================  ====================================================================
``T <name>``                          Test name, the first line
``I <cmd>``                           16 hex digits, starts an instruction block
``A <tlast> <tid> <data> [<tuser>]``  One A beat, 64 (LP) or 128 (DP) hex digits, TUSER in 4 hex digits
``B <tlast> <tid> <data> [<tuser>]``  One B beat, 128 hex digits, TUSER in 8 hex digits
``C <tlast> <tid> <data>``            One C beat, 128 (LP) or 64 (DP) hex digits
``R <tlast> <tuser> <data> [<f>]``    One expected result beat, TUSER bits 15:0 in 4 hex digits, 128 of
                                      data, and in the sets of the fault campaigns the row's own flags in
                                      one hex digit
====================================  ====================================================================

The TUSER field of an A or B line is optional and reads as zero when it is
left out. The generator writes it on every A and B line of a set that holds a
legal ``mx`` command, and elsewhere only where TUSER is not zero, as on the
random scales that a command without ``mx`` must ignore. The testbench takes
exactly 4 (A) or 8 (B) hex digits and fails on a TUSER field on a C line or on
a fifth field, and the model's reader refuses a value wider than its port. The
B data of a ``bt`` instruction is written lane-major, in the order the beats
are sent.

A malformed packet is simply the beats listed, and a C packet sent with a
``c_zero`` command is listed in that command's block. A poisoned beat has zero
data and TUSER ``poison`` set, keeps its row and tag, and its row's flags are
not accumulated. The testbench frames each operand stream itself (interface
document, section "Operand flow and ordering") to work out the ``PROTO_STATUS``
the block must end with.

Case files
~~~~~~~~~~

The directed sets are written from case files in ``dv/tests/cases``. Two
parsers read them. The general one reads ``bf16_directed.txt``,
``int4_directed.txt`` and ``dp_directed.txt``, whose headers describe the
``instr``, ``fill`` and ``set`` lines for elements, and it also takes the modes
``bt`` and ``mx`` and the scale lines ``xa`` and ``xb``. None of these three
files uses them yet, and only the model check's own case file does. The MX
parser reads ``mx_directed.txt`` alone. It takes the same ``instr``, ``fill``
and ``set`` lines for elements, and sets scales and raw dwords with its own
``scale`` and ``word`` lines. It accepts ``xa`` and ``xb`` lines too but never
sends those scales, so a scale in ``mx_directed.txt`` must be given by a
``scale`` line.

==================================================  =========  ====================================================
Line                                                Parser     Meaning
==================================================  =========  ====================================================
``instr <label> fmt=<f> rows=<m> [bt] [mx] ...``    Both       ``bt`` sends the B packet lane-major, ``mx`` sets
                                                               command bit 15
``set xa [row=<r>] [block=<g>] <x>``                General    E8M0 scale of block g of A row r
``set xb [lane=<l>] [block=<g>] <x>``               General    E8M0 scale of block g of lane l
``fill xa <x>``, ``fill xb <x>``                    General    Every A or every B scale
``scale a [row=<r>] [blk=<g>] <x>``                 MX         E8M0 scale of block g of A row r
``scale b [lane=<l>] [blk=<g>] <x>``                MX         E8M0 scale of block g of lane l
``word a [row=<r>] [stage=<s>] <hex>``              MX         Whole A dword of row r and stage s as raw bits
``word b [stage=<s>] [lane=<l>] <hex>``             MX         Whole B dword of stage s and lane l as raw bits
==================================================  =========  ====================================================

An index is a number, a range (``3-6``) or ``*``, which is also the default. A
scale is a byte in decimal or with ``0x``, and the general parser also takes
``random``. Every scale is 127 until it is set. With the general parser an
instruction with ``mx`` or with any scale line sends all its scales on the A
and B TUSER, and any other instruction sends TUSER zero. The MX parser sends
the scales with every instruction, with or without ``mx``. For
example, these lines give lanes 3 to 6 of an E2M1 instruction a B scale of 2^-7
in block 0, which holds stages 0 to 3::

    instr e2m1_scaled fmt=e2m1 rows=2 mx bt
    fill a random
    fill b random
    fill c random
    set xb lane=3-6 block=0 120

Top-level tests
---------------

Every LP test of the table down to ``review_*``, except ``fmt_random`` and
``review_fifo``, has a DP twin on binary64 and binary32 vectors, named with ``dp_`` in front (``dp_apb``) or in
place of ``bf16_`` (``dp_directed``). The DP fault tests replay their vectors
six times (cell tests twelve), because ``dp_random`` has fewer rows.

=================  ========================================  =============================================================================
Test (LP)          Mode, vectors, stalls                     Stimulus
=================  ========================================  =============================================================================
``bf16_directed``  ``stream``, ``bf16_directed``, 10%        ``dv/tests/cases/bf16_directed.txt``: infinity times zero, cancellation,
                                                             denormals with both flush modes, overflow, NaNs and the sign of zero
``bf16_random``    ``stream``, ``bf16_random``, 10%          BF16 instructions of 1 to 8 rows, some with C = 0
``fmt_random``     ``stream``, ``fmt_random``, 10%           BF16, FP16, E4M3, E5M2 and INT8 with random modes
``bf16_stall``     ``stream``, ``bf16_stall``, 30%           Back-pressure on every port at once
``proto_errors``   ``proto``, ``proto_errors``, 10%          Illegal commands, short and long packets on every port, strays with a wrong
                                                             TID, C packets sent with ``c_zero`` commands
``reset_mid``      ``reset``, ``reset_traffic``, 10%         Two resets in traffic, then the resend
``reset_short``    ``reset_short``, ``reset_short``, 30%     A power-up pulse before the clock starts, then 24 pulses of ``rst_n``
                                                             with no, one or two clock edges while low, C = 0 on half the
                                                             commands. See "Short resets"
``apb``            ``apb``, ``bf16_directed`` (6)            Registers, unmapped accesses, interrupt, counters, ``CTRL.enable``
``rate``           ``rate``, ``rate``, none                  1,000 back-to-back repeat-8 BF16 instructions
``fault_*``        ``fault``, ``bf16_random`` four times     See "Fault tests"
                   (cell tests ``fmt_random`` eight times),
                   port ready
``review_*``       ``review``, ``bf16_random`` or            See "Review tests"
                   ``review_fifo``
``sr_directed``    ``stream``, ``sr_directed``, 10%          83 one-stage stochastic cases, each at a random row, stage and lane with the
                                                             seed from the model's inverse of H (below)
``int4_directed``  ``stream``, ``int4_directed``, 10%        ``dv/tests/cases/int4_directed.txt``: -8 times -8 wrapping past 2^31 - 1, 15
                                                             times 15 unsigned, the four signedness mixes, element order, zero A, B and C,
                                                             ignored modes, and INT4, INT8, BF16 and FP16 back to back on alternating banks
``mix_stall``      ``stream``, ``mix_stall``, 30%            Every LP format with stochastic and nearest-even instructions mixed, every
                                                             command with a seed
``rate_sr_int4``   ``rate``, ``rate_sr_int4``, none          1,000 back-to-back repeat-8 instructions of every LP format, stochastic and
                                                             INT4 among them (``+ratemix``)
``fault_sr_int4``  ``fault``, ``fault_sr_int4``, port ready  As ``fault_transient``, with sideband flips on ``sr`` and the seed
                                                             (``+sbseed``), 12 passes, at least one corrected stochastic and one
                                                             corrected INT4 row (``+needsrint4``)
``fault_cell_``    ``fault``, ``fault_sr_int4``, port ready  As ``fault_cell``, 16 passes, with the same ``+needsrint4`` rule
``sr_int4``
=================  ========================================  =============================================================================

``sr_directed`` gives every floating format D = 0 and D = 0xFFFF at r = 0 and
r = 0xFFFF, D = 1, 0x8000 and 0x0200 at the r where the round-up starts, a
negative sum, a round-up into the exponent, total cancellation and an exact
denormal under output flush. BF16 adds the design document's two examples, the
sticky carry of the design review, a round-up to infinity, a sum at 2^128, the
denormal grid and a round-up to the smallest normal under output flush. The
other formats cannot place bits in D at those magnitudes beside an FP32
partial. The generator checks every case against the model at r = 0 and r =
0xFFFF and stops if one does not have the D it was built for. Random streams
give commands without ``sr`` a seed too, which must change nothing.

``dp_directed`` adds the overflow and underflow thresholds of both formats,
binary32 with junk in the high halves, and products far below the denormal
range with a zero partial (``dp_far_below_grid``). Random DP operands come from
one of three exponent windows per instruction (most near 1, a fifth with
products near the bottom of the normal range, a fifth near overflow), with a
few zeros and denormals, infinities, NaNs and the largest value in a quarter of
the instructions, and a random high half in every binary32 operand.

=====================================  =================================================================================================
Corner case                            Instructions (LP, DP)
=====================================  =================================================================================================
Infinity times zero inside one dword   ``inf_times_zero``, ``inf_times_flushed_zero``, ``dp_inf_times_zero``,
                                       ``dp_inf_times_flushed_zero``
Total cancellation across one stage    ``cancel_products``, ``cancel_products_czero``, ``dp_cancel_exact``, ``dp_cancel_across_stages``
Denormal results under flush mode      ``denormal_out_flush``, ``denormal_rounding_flush``, ``dp_denormal_out_flush``,
                                       ``dp_denormal_out_flush_to_normal``, ``dp_fp32_denormal_modes``
A second fault during a replay         ``fault_double``, ``dp_fault_double``
Reset with every port stalled          ``reset_mid``, ``dp_reset_mid``
Stochastic r and D at 0 and 0xFFFF     ``sr_directed``
=====================================  =================================================================================================

Checks of the traffic tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream, proto, reset and rate modes compare every result beat, wait 64
cycles for stray beats and then read the registers. ``STATUS`` must read 0x1,
``CNT_RETIRED`` the instructions since the last reset, ``FLAGS`` the OR of the
flags of every TLAST beat since then, ``PROTO_STATUS`` the worked-out value
(zero for clean tests), and ``ERRLOG0``, ``CNT_CORR`` and ``CNT_UNCORR`` 0.
``INT_STATUS.proto`` must be set exactly when ``PROTO_STATUS`` is non-zero.

In every test the sink requires ``m_r_tuser`` and ``m_r_tlast`` at zero from
each reset to the first valid beat, and a stalled beat must not change. Its
counts of these errors and of parity errors fail the run unless the test clears
``parity_fatal``, as only the fault campaign and ``review_out_last`` do.

The ``proto`` test first checks that the ``PROTO_STATUS`` of its stimulus
includes ``illegal``, ``a_short``, ``a_long``, ``b_short``, ``b_long``,
``c_short``, ``c_long``, ``c_stray`` and the stray bit of A or B. At the end
``PROTO_STATUS`` must equal the worked-out value, and at least one poisoned
beat must have been seen.

Reset in traffic
~~~~~~~~~~~~~~~~

At each reset point the test waits for a command waiting on ``s_cmd_ready``,
open A, B and C packets and an instruction's result beats cut in two. After 400
cycles it drops the waiting command, after 800 it settles for one open operand
packet and cut results, and after 1,200 for one open operand packet. Every
feeder and the sink then stop for four cycles, and ``rst_n`` is driven low for
six cycles from a falling edge, every second time (the first included) in the
access phase of an APB write of 0x7 to ``INT_ENABLE``. One reset must find all
three operand packets open, and one every port stalled.

Every ready output, ``m_r_tvalid`` and ``irq`` must be low just after ``rst_n``
falls, at every falling edge while it is low, and up to the second rising edge
after it. In the first cycle out of reset, the one after the third edge, the
command must be taken and the APB access must complete with no wait state.
After a cut write ``ID`` must read 0x44504153 and ``INT_ENABLE`` 0, and after
the other resets a first-cycle write of 0x5 to ``INT_ENABLE`` must read back.
The A and B beats, and C when the command has it, must be taken within 16
cycles. Every instruction whose TLAST beat was not taken is then resent.

Short resets
~~~~~~~~~~~~

The interface document sets no least length for ``rst_n``, so ``reset_short``
and ``dp_reset_short`` pulse it for less than a cycle up to about three
cycles. Their vector sets hold 150 random instructions of 1 to 8 rows in every
format of the build, half of them with C = 0, and every port stalls 30% of the
time.

The run starts with ``+powerup=0``. ``clk`` is held low, ``rst_n`` falls at
time 1 and rises at time 3, and the clock starts at time 4, so its first
rising edge is at time 9 (the clock period is 10). The first cycle out of
reset is then checked as in "Reset in traffic", with an APB read of ``ID``.
With ``+powerup=1`` or ``+powerup=2`` the clock starts at time 2 while
``rst_n`` is low instead, and ``rst_n`` rises 2 units after the first or
second rising edge.

The outputs are not checked before the first rising edge at power-up, and the
sink skips that edge. The block's flops on its synchronized reset start at
random values in simulation, and when that reset happens to start low they
never see it fall, so they keep their random values up to the first edge. This
is a limit of the simulation. In traffic, where that reset starts high, the
outputs are low one unit after ``rst_n`` falls in every pulse, with no clock
edge in between.

Twenty-four pulses follow, spread over the traffic by completed instructions,
eight with no rising edge of ``clk`` while ``rst_n`` is low, eight with one
and eight with two, in an order set by the seed. Each pulse is aimed at a
C-carrying instruction followed by a ``c_zero`` one, as seen from the ports.
The test waits for the edge at which the command and B packet of the second,
the C packet of the first, the A packet of the first and one A row of the
second have all been taken, while a result of the first is still to come.
Every port takes its packets in order, so the instructions before the pair
then have their beats too, and the rows of the pair are the next to issue. The
C port can run ahead of the others, so the pair is looked for below the newest
instruction with its command, first A row and B packet taken. The test settles
for any ``c_zero`` and C-carrying instructions in flight after 150 cycles, and
for any result still to come after 300.

``rst_n`` falls 1 to 34 units after the falling edge of ``clk`` that follows
the reset point, never in the 3 units before a rising edge. A pulse with no
edge lasts 2 to 8 units, and one over edges rises 2 to 8 units after the last
of them. The feeders and the sink stop when ``rst_n`` falls, so the ports are
not stalled on purpose at the reset.

Each pulse is checked like the resets of "Reset in traffic", from the fall to
the first cycle out of reset, with an APB write and an APB read in the first
cycle taking turns, and every instruction whose TLAST beat was not taken is
resent. A monitor counts the rising edges of ``clk`` at which ``rst_n`` is
low, and a pulse that saw another number of edges than it was meant to fails
the test. The run prints a line per pulse, and for an aimed pulse the pair,
the ports whose beats completed it and the time from that edge to the fall. At
the end it prints the pulses of each kind and how many of them were aimed. It
fails if a kind has no pulse or no aimed pulse, or if the power-up pulse saw
another number of edges than ``+powerup`` asks for.

Registers and rate
~~~~~~~~~~~~~~~~~~

The ``apb`` test first reads every register at its reset value, ``CONFIG`` at
0xFA081000 (LP) or 0x4A080401 (DP), and ``irq`` low. ``INT_ENABLE`` and
``CTRL`` written with all ones, single fields and zero must read back with
reserved bits as zero, and a write with ``PSTRB`` = 0 and ``PPROT`` = 7 takes
effect. Writes to the read-only registers change nothing, and ones written to a
clearable register at zero leave it at zero. Reads and writes of 13 unmapped
addresses (gaps, aliases above 0x0FF, a misaligned address) complete with
``PSLVERR``, reads return zero, and ``INT_ENABLE`` and ``CTRL`` do not change.
With ``CTRL.enable`` clear no beat is taken for 32 cycles and ``STATUS`` stays
idle, and once it is set ``STATUS.idle`` is low while results are outstanding.
After six instructions ``CNT_RETIRED`` and ``FLAGS`` match the vectors,
``FLAGS`` clears on W1C, and every counter reads zero after any write. Last, an
illegal command (reserved bit 7, two rows, C = 0, tag 0xA5) with its A and B
packets returns two poisoned beats, sets ``PROTO_STATUS.illegal`` and
``INT_STATUS.proto``, and retires. ``irq`` must follow ``INT_STATUS &
INT_ENABLE`` over four enable settings within two cycles of the end of a
register write, and drop once both status registers are cleared.

The ``rate`` test forces both stall plusargs to zero, fails on any gap or
result stall, and needs at least 1,000 BF16 instructions of M = 8. The span
runs from the first command handshake to the last result beat, both included,
and the rate is the result beats over the span, because a BF16 row is the 256
MACs of peak. It prints ``MAC rate: X% of peak (256 MACs/cycle)`` and fails
below 97.0%. ``dp_rate`` runs 1,000 binary64 instructions of M = 8 and prints
``FMA rate: X% of peak (32 FMAs/cycle)``, with the same limit.

Cover points
~~~~~~~~~~~~

Every run prints the cover counts of the testbench (back-pressure cycles, TLAST
and poisoned beats, beats with each flag and row index, the states each reset
found, and counts of the review tests). Every count is required in both builds
unless a ``zero`` line of ``dv/coverage/cover_points.txt`` gives the reason it
stays at zero. Every ``cover property`` of the bound checkers must be hit in
some run, many of them around the flips of the fault tests. Two need a phase of
their own in ``unit-seq``. ``erm_seq_sva.c_restart_unissued``, a restart at the
slot and row the wrapped issue pointer holds, is reached by ``wraprestart``,
which issues ten one-row instructions and fails the first at the last step of
stage 7. ``erm_seq_sva.c_retire_realloc``, a retire with all ten slots in use
and the freed slot allocated in the next cycle, is reached by ``realloc``,
which keeps the table full with one-row commands and requires, at least 20
times, that a command is announced at most two cycles after the retire.

``erm_drain_sva.c_failed_dropped`` (a live, unpoisoned row refused at
acceptance because it failed) needs two upsets in one register or a checker
fault, and is waived with that reason in ``cover_points.txt``, so a hit fails
the report.

The transposed B load and block scaling add these ``cover property``
statements.

=====================================================  ===============================================================
Cover                                                  Reached when
=====================================================  ===============================================================
``erm_bhold_sva.c_write_bt``                           A lane-major B write enables lanes of the held B store
``erm_bhold_sva.c_write_bt_after_stage_major``         A lane-major write follows a stage-major one in the next cycle
``erm_bhold_sva.c_write_stage_major_after_bt``         The same the other way round
``erm_bhold_sva.c_pre_bt_entry``                       A preload reads an entry last written lane-major
``erm_stage_buf_sva.c_bwr_bt_pointer_moved``           A B write leaves with a layout other than the one the fill
                                                       pointer names by then (design review, BT-1)
``erm_seq_sva.c_bfill_bt``                             A B packet of a ``bt`` slot ends
``erm_seq_sva.c_mx_row``                               A valid row leaves the sequencer with ``mx`` on its sideband
``erm_seq_sva.c_mx_restart``                           The row issued right after a restart belongs to an ``mx`` slot
``erm_stage_sva.c_mx_row``                             A valid row with ``mx`` enters a stage
=====================================================  ===============================================================

Some unit tests require their own count of the same event. ``unit-stage_buf``
needs lane-major writes, stage-major writes and writes with the pointer already
on the other layout, and ``unit-seq`` needs ``bt`` B packets, ``mx`` rows and
``mx`` rows of a replayed instruction on the sideband. ``unit-stage`` gives its
DP rows a random ``mx`` bit, which the DP cell must ignore. The layout changes
between consecutive writes and the preload of a lane-major entry are left to
the top-level ``bt`` tests, ``bt_b2b`` above all.

The testbench prints these counts of its own:

=====================================================  ===============================================================
Counts                                                 Printed by
=====================================================  ===============================================================
Short, long and stray B packets of ``bt`` commands     Proto mode with ``+needbt`` (``bt_proto``, ``dp_bt_proto``)
Layout changes each way between B packets              ``+btearly`` (``bt_b2b``, ``dp_bt_b2b``)
Resets with a ``bt`` B packet open, and with every     Reset mode with ``+needbt`` (``bt_reset``, ``dp_bt_reset``)
port stalled as well
Short reset pulses with no, one and two edges, and     ``reset_short``, ``dp_reset_short``
those aimed at ``c_zero`` rows due after C rows
``bt`` vote flips, with each layout in the slice       ``review_bt_vote``, ``dp_review_bt_vote``
Flips and replays of the A scale skew, bank scale      ``fault_mx``, first phase, one line per kind
and cell scale kinds
Stored flips of A and B scales, with and without       ``fault_mx``, second phase
``mx``
=====================================================  ===============================================================

Each of these tests also fails by itself when one of its counts is zero.

Fault tests
-----------

The fault tests replay their vectors with the result port always ready and flip
one bit every 100 to 300 cycles in a register that holds a live row, by a
hierarchical write in mid-cycle that is read back. The injector names the hit
row from its own log of ``seq_iss_*`` and fails when the valid bit or sideband
of the design disagrees. The expected beats stay the model's, except where a
row must be poisoned.

=====================  =================================================================================================================
Test                   Flips and checks
=====================  =================================================================================================================
``fault_transient``    A skew, sideband field, valid and slot bits, cell result, B bank in use, flags and failed path. Every beat exact,
                       restart at the hit row, ``CNT_CORR`` per fault, ``INT_STATUS.corr``, replay within the limit.
``fault_double``       A first flip, then a second in the replay of the same instruction. Poisoned beats (zero data, tag, row, flags of
                       the rows before), ``ERRLOG0``, ``ERRLOG1``, ``INT_STATUS.uncorr``, ``irq``, ``CNT_UNCORR``.
``fault_hold``         A or C hold RAM row, or held B entry, of a slot waiting to issue. Every row that reads it is poisoned, later
                       instructions are exact.
``fault_cell``         A register inside a lane cell. A detected flip is checked as in ``fault_transient``, an undetected one must leave
                       the beat exact.
``fault_cell_double``  A first flip of the ``fault_double`` rotation, then a cell flip in the replayed copy. As ``fault_double``, with
                       any of the types 6 to 9 in ``ERRLOG0`` and the flip's stage and lane in ``ERRLOG1``.
=====================  =================================================================================================================

In the DP build the injector writes B beat b to stages 2b and 2b+1 and puts P3
at step 6. It does not name the DP cell's result register, so the DP tests
rotate over the six other live-row targets. A single-row second failure is
aimed only at a row whose removal leaves the vector flags known.

``dv/fault/erm_cell_targets.py`` sorts the registers of a lane cell into the
classes multiplier, aligner, adder and rounder by path and step suffix, and
stops the build when a class matches no register, a step cannot be read from
a name or a register falls in no class. The random value registers join the
adder class (``u_sr.sr_en_p2``, ``sr_mix_p2``, ``sr_par_p2``) and the rounder
class (``u_sr.sr_en_p3``, ``sr_rand_p3``, ``sr_par_p3``) by the step they are
read in, and the dot unit registers join the multiplier class
(``u_mul.u_dot.dot_cut_m1`` and ``dot_res_m1`` at M1, ``dot_s_q``, ``dot_c_q``
and ``dot_res_q`` at P0). The stage partial and its parity stay out, because
the stage partial target flips them. The classes take turns, and each flip hits
a random bit of a register of the class in a random lane and stage, in the
step its suffix names, with the LP carry-save product (``slice_s_q``,
``slice_c_q``) at P0.

A check record detects a cell flip only when it belongs to the flipped copy. A
record of stage s at step k firing in cycle t belongs to the copy issued in
cycle t - (2 + 4s + k), a drain record to the copy issued 36 cycles earlier
(DP: 37), and the issue cycle of the flipped copy and the one after it are
accepted. The double tests accept any residue type in the log, and type 4 with
the next stage in ``ERRLOG1`` for a register held at the stage output.

The assertions of the bound checkers are off from each flip until 64 cycles
after its instruction has left, by ``$assertcontrol(4, 255, 5)`` and control
3. Verilator applies this to the whole model but leaves the covers running, so
they count what the flips set off (``$assertoff`` would stop them too). For the
same reason the scoped pause of ``a_cnt_corr_step`` in ``unit-apb_regs``
pauses every assertion of that testbench for two cycles.

Stochastic rounding and INT4 state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the tests that flip each register that stochastic rounding or
INT4 added to the LP build, or that now carries ``sr`` and ``seed``. The
outcome of each flip is the one in the interface document's table of protected
state. Cell registers are under ``g_stage[s].u_stage.g_lp.g_lane[l].u_cell``.
A sweep flips every bit, and the other tests draw bits at random. ``fault_cell``
runs on ``fmt_random``, which has no stochastic or INT4 row, so only
``fault_cell_sr_int4`` flips the cell registers on rows that use them.

=====================================================  ================================================================================
Registers                                              Flipped by
=====================================================  ================================================================================
``u_ctl.u_seq.seq_cq_data_q``, ``seq_cq_par_q``        ``unit-seq`` phase ``cmdflip`` (every command bit once), ``review_slot_records``,
                                                       campaign class ``seq_queue``
``u_ctl.u_seq.u_slots.slt_rec_a_q`` to                 ``unit-seq`` phase ``recflip`` (every bit of every copy),
``slt_rec_c_q``                                        ``review_slot_records``, campaign class ``seq_voted``
``u_ctl.u_seq.seq_iss_mode_t0``, ``seq_iss_mpar_t0``,  ``faults_directed_lp`` group ``sequencer_modes``, campaign class ``seq_sideband``
``seq_sb_t1``, ``seq_sb_par_t1``
``u_ctl.u_seq.seq_sb_t2``, bits 49:33                  ``faults_directed_lp`` group ``sequencer_sb``, campaign class ``seq_sideband``
``g_stage[s].u_stage.stg_sb_skew_q``, bits 33 and      ``fault_sr_int4`` (``+sbseed``), ``faults_directed_lp`` groups ``sideband_sr``
49:34                                                  and ``sideband_seed``, ``unit-stage_lp`` (sampled), campaign class
                                                       ``sideband_skew``
``u_ctl.u_drain.drn_sb_dly``, bits 49:33               Campaign class ``drain_sideband`` only
``u_sr.sr_en_p2``, ``sr_mix_p2``, ``sr_par_p2``        ``unit-cell_lp`` and ``unit-stage_lp`` (every bit), ``fault_cell_sr_int4`` and
                                                       ``fault_cell`` (adder class), ``faults_directed_lp`` groups ``sr_hash_word``
                                                       and ``sr_enable``, campaign class ``sr_hash``
``u_sr.sr_en_p3``, ``sr_rand_p3``, ``sr_par_p3``       ``unit-cell_lp`` and ``unit-stage_lp`` (every bit), ``fault_cell_sr_int4`` and
                                                       ``fault_cell`` (rounder class), ``faults_directed_lp`` groups
                                                       ``sr_random_value`` and ``sr_enable``, campaign class ``sr_random``
``u_mul.u_dot.dot_cut_m1``, ``dot_res_m1``             ``unit-mul_lp``, ``unit-cell_lp`` and ``unit-stage_lp`` (every bit),
                                                       ``fault_cell_sr_int4`` and ``fault_cell`` (multiplier class),
                                                       ``faults_directed_lp`` group ``dot4_rows``, campaign class ``dot_product``
``u_mul.u_dot.dot_s_q``, ``dot_c_q``, ``dot_res_q``    As the row above, with group ``dot4_pair``
=====================================================  ================================================================================

Transposed B load and scale state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the tests that flip each register that the transposed B load
and block scaling added, or that now carries ``bt`` or ``mx``. The outcome of
each flip is the one in the interface document's table of protected state,
and the names are those of the flop list of ``erm_flops.py``.

=========================================================  ====================================================================================
Registers                                                  Flipped by
=========================================================  ====================================================================================
``u_ctl.u_stage_buf.u_b_port.u_skid.u_vote.vote_a_q``      ``review_bt_vote`` and ``dp_review_bt_vote`` (every bit of every copy, with a beat of
to ``vote_c_q`` (write bit, slot, beat and ``bt`` of       each layout in the slice), ``unit-stage_buf`` (every bit of every voted copy, at
the B write)                                               least twice), campaign class ``staging_control``
Per-lane data and scale write enables of the held B        None. The checker asserts that they follow the B write inputs in the same cycle
store (``bh_wr_data_we``, ``bh_wr_scale_we``)              (``a_wr_data_lanes``, ``a_wr_scale_lanes``), so they hold no state of their own,
                                                           and a fault reaches them through the voted address above
Scale bytes and parity in the A hold RAM                   ``fault_mx`` second phase (A side), campaign class ``a_hold``. ``fault_hold`` flips
(``u_ctl.u_stage_buf.u_a_ram.ram_mem``, 306 bits)          data and parity bits only
Scale bytes and parity in the held B entries               ``fault_mx`` second phase (B side), campaign class ``held_b_store``. ``fault_hold``
(``g_stage[s].u_bhold.g_half[h].g_slot[k].bh_entry_q``)    flips data and parity bits only
A scale skew (``g_stage[s].u_stage.g_ascale.g_group[g]``   ``unit-stage_lp`` flip sweep (group "A scale skew", flagged by the scale parity at
``.g_keep.stg_ascale_skew_q``, ``stg_aspar_skew_q``)       the stage output), ``fault_mx`` first phase (kind ``a_scale_skew``)
Bank scales (``g_stage[s].u_bhold.g_scale``                ``fault_mx`` first phase (kind ``bank_scale``)
``.bh_bank0_scale_q``, ``bh_bank0_spar_q``, bank 1
twins)
Preload read of the scales (``g_stage[s].u_bhold``         None
``.g_scale.bh_rd_scale_q``, ``bh_rd_spar_q``)
Scale sum, NaN-scale bit and widened exponents of the      ``fault_mx`` first phase (kind ``cell_scale``), ``fault_cell_mx``. The sweep of
lane cells                                                 ``unit-cell_lp`` flips every cell register, but all its rows run without ``mx``
                                                           and with scales of 127
Scale bytes and parity in the A and B port slices          Campaign class ``port_skid`` only
(``u_ctl.u_stage_buf.u_a_port.u_skid.skid_data_q``,
B twin)
``bt`` and ``mx`` in the slot records                      ``unit-seq`` phase ``recflip`` (every bit of every copy), ``review_slot_records``,
(``u_ctl.u_seq.u_slots.slt_rec_a_q`` to ``slt_rec_c_q``)   campaign class ``seq_voted``
``mx`` (bit 50) and parity (bit 51) of the row             Flip sweeps of ``unit-stage`` and ``unit-stage_lp`` (sampled), campaign classes
sideband in the sequencer, the skew registers and          ``seq_sideband``, ``sideband_skew`` and ``drain_sideband``. ``fault_transient`` and
the drain                                                  ``fault_sr_int4`` do not aim at them
=========================================================  ====================================================================================

``fault_mx``, ``fault_cell_mx``, ``review_bt_vote`` and ``dp_review_bt_vote``
are listed in ``dv/known_failures.txt`` (section "Block-scaled formats").

Review tests
------------

The review tests aim at the design review cases and at register outcomes that
ordinary traffic reaches only by chance. They run in mode ``review`` with
``+review=<name>``, and the same tasks serve the DP twins ``dp_review_*``.

======================  ================================================================================================================
Test                    Stimulus and checks
======================  ================================================================================================================
``review_stage7``       Flips in the step control of the last stage at P3 (its parity, a format or mode bit, its valid). The first
                        record is that stage's P3 record, and the replayed beat is exact within the replay limit.
``review_preload``      Flips of the preload fields in the skew registers and of the bank tag a live row uses. Every beat exact, every
                        restart within the replay limit, at least one tag and one preload flip replayed.
``review_slot_poison``  Short A packets and illegal commands, and an ISN flip of a clean row while a poisoned one is in flight. The
                        poisoned rows stay poisoned after the replay, at least once per kind.
``review_enable``       ``CTRL.enable`` cleared at random points. No command taken after the write's cycle, one taken in that cycle at
                        least once, no operand beat of an unaccepted command.
``review_regs``         Writes aimed at hardware updates and resets in APB phases, see below.
``review_fifo``         A FIFO data bit of a row with flags flipped while the port is held. The row leaves poisoned, later rows have no
                        flags, ``ERRLOG0`` holds type 13 with ``ERRLOG1`` stage 8.
``review_ctl_state``    Every bit of the voted control words of the sequencer and the drain flipped in one copy. Every beat exact,
                        ``CNT_CORR`` counts each flip, no log.
``review_out_last``     TLAST of the output register flipped while its beat waits on the held port, alternately on a TLAST beat and a
                        middle beat, 40 flips, see below.
``review_retire``       Every bit of the three voted copies of the retire valid, slot and last-beat bit flipped once, see below.
``review_fifo_live``    The port is held until the FIFO holds 6 to 32 words, or until it stops growing for 100 cycles. One bit of a
                        written and unread word is flipped, in data or in its parity and TUSER bits, one instruction at a time. The
                        beat leaves poisoned, ``ERRLOG0`` holds type 13 with its row and tag and ``ERRLOG1`` stage 8, and
                        ``CNT_UNCORR`` counts it with no replay. At least 24 flips must land in live words.
``review_out_retire``   Poison and flag bits of the output register flipped with a TLAST beat parked, on plain and on just replayed
                        instructions, each flag both ways on a plain one. Each flip gives one receiver parity error and one retire with
                        no log, a flag flipped to 1 is added to ``FLAGS``, and ``CNT_CORR`` changes only for a poison flip of a
                        replayed instruction.
``review_out_poison``   Poison bit of the output register flipped from 1 to 0 with a poisoned TLAST beat parked, 12 flips. A second
                        upset in the replay poisons the last row alone on even turns, and on odd turns a B bank flip poisons an
                        earlier row and every row after it. Each flip gives one receiver parity error and one retire with no log,
                        and ``FLAGS`` and ``CNT_UNCORR`` are left unchanged by it, see below.
``review_<class>``      One bit of a register of the class every 100 to 300 cycles, see "Control register flips".
======================  ================================================================================================================

``review_regs`` holds the result port and lets beats go one at a time, so the
cycle of every handshake is known, and aims each write one edge before, on or
after an update.

==========================================================  =========================================================
Step                                                        Expected
==========================================================  =========================================================
Write of ``INT_ENABLE`` cut by reset in its access phase    Reads 0 out of reset
Write in the first cycle out of reset                       No wait state, takes effect
``CNT_RETIRED`` written before, on and after its increment  Reads 1, 1 and 0
``ERRLOG0`` bit 0 written before or on a new event          The new event, ``valid`` set, ``overflow`` clear
The same after the event                                    ``valid`` and ``overflow`` clear, old fields kept
``CNT_UNCORR`` written on the edge of its increment         Reads 1
Every counter from 0xFFFFFFFE after two or more counts      0xFFFFFFFF
==========================================================  =========================================================

In ``review_out_last`` the TLAST bit of the output register is flipped while a
beat of the wanted kind is parked on the port, and ``m_r_tlast`` must follow in
the same cycle. The test finds the bit by comparing the register with
``m_r_tuser`` 15:0 and ``m_r_tlast``. The flipped beat must fail the receiver's
parity check, change while stalled exactly once and match its expected beat but
for TLAST. The block logs and counts nothing, and the slot retires on the real
TLAST beat.

``review_retire`` flips every bit of the voted control words ``drn_ctl_a_q`` to
``drn_ctl_c_q``, which hold the retire fields (design document, section "Voted
drain state"). Bit b of copy c is flipped with a TLAST beat parked when (b + c)
mod 3 is 0, with a middle beat parked at 1 and in free traffic at 2, so each
bit meets every case over its three copies. With a beat parked the feeders are
held too, and ``STATUS.slots`` must equal the commands taken less the TLAST
beats taken, read after 24 quiet cycles before and after the flip and after the
parked beat is taken, so a slot freed early, late or not at all fails. The port
must not change for four cycles after the flip, and ``CNT_CORR`` must then read
exactly 1 with no log and no uncorrected count.

In ``review_out_poison`` the poisoned beat must be parked with zero data,
and ``ERRLOG0``, ``ERRLOG1`` and ``CNT_UNCORR`` must show its poisoning. The
log, ``FLAGS`` and ``INT_STATUS`` are cleared before the flip. The flip must
change only the poison bit on the port, and the beat is then taken as the
model's beat with zero data and poison clear. After the retire ``FLAGS`` must
hold the flags of the poisoned beat, ``CNT_UNCORR`` its value before the flip
and ``CNT_RETIRED`` one more, and ``STATUS.slots`` must follow the taken TLAST
beats as in ``review_retire``. When the last row was the only poisoned row
of the replayed instruction, ``CNT_CORR`` must read 1 and ``INT_STATUS.corr``
must be set. With an earlier poisoned row ``CNT_CORR`` must stay at 0 and the
interrupt status clear.

Control register flips
~~~~~~~~~~~~~~~~~~~~~~

These tests flip control state that is protected by parity or voting.
``dv/tb/erm_ctl_targets.py`` sorts the flop list of a one-lane copy of the
block into classes by path and writes ``erm_tb_ctl_targets.svh``. A class that
matches no register still builds, and its test then fails at once.

==================  ================================================================================  ====================================
Class               Registers                                                                         Flipped when
==================  ================================================================================  ====================================
``slot_records``    ``u_ctl.u_seq`` command queue and slot records (``seq_cq_*``, ``slt_rec_*``),     A row 0 issues
                    with ``sr`` and ``seed`` in LP
``drain_table``     ``u_ctl.u_drain.drn_slot_tab``                                                    A row of the slot issues
``b_route``         ``u_ctl.u_stage_buf`` B write and B port control                                  With and without a B beat in turn
``framing``         Control registers of the three operand ports                                      The port's packet is open
``rst_sync``        ``u_ctl.u_rst_sync``                                                              Any cycle
``checker``         ``u_ctl.u_chk``                                                                   A row issues
``stage_failed``    ``g_stage[s].u_stage.stg_fail_m_q[k]`` (the failed bit and its complement)        A live row is at step k of s
``stage_records``   ``g_stage[s].u_stage.stg_rec_det_q``                                              A live row is at the tap
``output_last``     ``u_ctl.u_drain`` TLAST of the output register                                    ``review_out_last`` only
``retire_voted``    ``u_ctl.u_drain`` voted retire valid, slot and last-beat bit                      ``review_retire`` only
==================  ================================================================================  ====================================

After a flip the test waits until every accepted instruction has left, and 16
cycles more. The scoreboard accepts a poisoned beat for any expected beat, and
fewer flags on the later beats of the instruction, because the rows a control
flip poisons cannot be worked out in advance. A flip must end logged
(``ERRLOG0.valid`` and ``CNT_UNCORR`` non-zero, type 15 at stage 9 for
``slot_records`` and ``drain_table``, never for ``rst_sync`` and the stage
classes), repaired (``CNT_CORR`` non-zero, no poisoned beat) or without effect
(no poisoned beat, not a stage class). A protocol error fails, and so does an
instruction that does not leave within 3,000 cycles. At the end ``STATUS`` must
be idle, ``CNT_RETIRED`` must count every instruction, ``PROTO_STATUS`` must be
zero and ``FLAGS`` may hold no flag beyond those of the vectors.

Transposed B load
-----------------

The ``bt`` tests run in both binaries, each LP test with a DP twin named with
``dp_`` in front. They use every format of their build, which is BF16, FP16,
E4M3, E5M2, INT8, INT4, E2M1, E2M3 and E3M2 without ``mx`` in the LP build,
and binary64 and binary32 in the DP build. The generator lays out every lane-major packet from the interface
document's table itself (``transpose_b``), apart from the model, and every beat
is compared with the model's expected beat as in the other traffic tests.
Every test ends with the register checks of "Checks of the traffic tests".

================  ==========================================  ======================================================================
Test              Mode, vectors, stalls                       Stimulus and checks
================  ==========================================  ======================================================================
``bt_equiv``      ``stream``, ``bt_equiv``, 10%               Every format with M = 1 and 8, with and without C, each instruction
                                                              sent twice with the same operands and modes, stage-major and
                                                              lane-major in random order (DP: two pairs per case), ``sr`` on half
                                                              of the LP floating pairs. The generator stops unless both
                                                              instructions of a pair give the same beats but for the tag.
``bt_b2b``        ``stream``, ``bt_b2b``, none, ``+btearly``  160 instructions of one or two rows in random formats, layouts
                                                              starting 0, 0, 1, 1, 0, 1 and random after that, C = 0 on 30%. See
                                                              below.
``rate_bt``       ``rate``, ``rate_bt``, none, ``+needbt``    1,000 back-to-back repeat-8 BF16 (DP: binary64) instructions with C,
                                                              ``bt`` changing with probability one half at each instruction. Rules
                                                              of ``rate`` and ``dp_rate``, and both layouts must be present.
``bt_proto``      ``proto``, ``bt_proto``, 10%, ``+needbt``   The protocol error stream of ``proto_errors`` with ``bt`` on every
                                                              instruction of the B packet errors and on three in four of the
                                                              others. A complete B packet is laid out again lane-major, and a
                                                              malformed one is sent as it is, because its data is never used.
                                                              Short, long and stray B packets of ``bt`` instructions are required.
``bt_reset``      ``reset``, ``bt_reset_traffic``, 10%,       100 random instructions of 1 to 8 rows, ``bt`` on three in four,
                  ``+needbt``                                 random operand TUSER on 30%. Every reset must find a ``bt`` B packet
                                                              open and every port stalled.
``bt_mix_stall``  ``stream``, ``bt_mix_stall``, 30%           150 random instructions of 1 to 8 rows, ``bt`` on half, ``sr`` on
                                                              half of the LP floating instructions and a seed on every LP
                                                              command, C = 0 on 20%, random operand TUSER on 30%
================  ==========================================  ======================================================================

``bt_b2b`` runs with no stall on any port. With ``+btearly`` the test
requires one B packet per instruction, at least one packet of each layout that
starts in the cycle after the TLAST of a packet of the other layout, and that the first result beat of every instruction came
the same number of cycles after its B TLAST, whichever its layout. A slot that
issued late, or a beat written with its neighbour's layout (design review,
BT-1), shows as a different delay or a wrong beat. The run prints the number of
such back-to-back changes each way and the range of delays per layout. The B
stream is gapless in the LP build but not in the DP build, where ten slots do
not cover a 4-beat packet per instruction and the 42 cycles from B TLAST to the
first result.

In ``bt_proto`` the testbench walks the B stream against the commands in
order and counts the short and long B packets of ``bt`` instructions, and the
stray B packets with a wrong TID that arrive while a ``bt`` instruction waits
for its packet. Each count must be at least one, and the generator already
refuses a stream without them.

In ``bt_reset`` the search for a reset point first waits for a ``bt`` B packet
open beside the conditions of "Reset in traffic", and settles for less after
200 cycles. With ``+needbt`` every reset must nevertheless have found a ``bt``
B packet open with the command, the A and C packets and a result beat all
stalled, so a reset taken at a weaker point fails the test.

Block-scaled formats
--------------------

The block-scaled tests run in the LP binary, and the two ``dp_`` tests in the
DP binary. Every test of this section is listed in ``dv/known_failures.txt``,
because it needs the scale ports of the stage and the block scaling of the LP
cell. Their vector sets come from ``erm_gen.py`` like every other set. We
pack the A and B TUSER scales and the lane-major B layout in the generator
itself from the interface document, so a packing error in the model or the RTL
shows up as a mismatch instead of agreeing with itself. Every A and B line of
a set with an ``mx`` command carries its TUSER, and commands without ``mx``
still get random scales, which they must ignore.

==========================  ==================================  ==============================================================
Test                        Mode, vectors, stalls               Stimulus and checks
==========================  ==================================  ==============================================================
``mx_directed``             ``stream``, ``mx_directed``, 10%    ``dv/tests/cases/mx_directed.txt``, every beat bit for bit
``mx_illegal``              ``proto``, ``mx_illegal``, 10%      ``mx`` with BF16, FP16, INT4 and format 11, with and without
                                                                ``bt`` and C, each followed by two legal ``mx`` commands, then
                                                                the LP protocol error stream
``dp_mx_illegal``           ``proto``, ``dp_mx_illegal``, 10%   ``mx`` on binary64 and binary32, formats 6, 7 and 10, format 6
                                                                with ``mx``, legal DP neighbours with and without ``bt``,
                                                                random TUSER on every beat, then the DP protocol error stream
``mx_stall``                ``stream``, ``mx_stall``, 30%       150 instructions of every LP format, ``mx`` on most of those
                                                                that take it, ``sr`` and ``bt`` on half, INT4 among them
``rate_mx``                 ``review`` (``mx_rate``),           1,000 back-to-back repeat-8 E2M1 instructions with ``mx``,
                            ``rate_mx``, none                   ``bt`` in random runs. One row is 1,024 MACs, and the row rate
                                                                must be at least 97% of one per cycle with no stall
``fault_mx``                ``review`` (``mx_scale``),          See below
                            ``fault_mx`` three times
``fault_cell_mx``           ``fault``, ``fault_mx`` four        As ``fault_cell``, on traffic whose cells hold scale sums and
                            times, port ready                   widened exponents
``review_bt_vote``,         ``review`` (``bt_vote``),           Every bit of every copy of the voted B slice address flipped
``dp_review_bt_vote``       ``bt_vote``, ``dp_bt_vote``, 10%    once with a stage-major and once with a lane-major beat in the
                                                                slice, on traffic without ``mx`` (LP formats 0 to 5). Each
                                                                flip must read ``CNT_CORR`` 1, ``CNT_UNCORR`` 0, no log and
                                                                no protocol error, and every beat must be exact
==========================  ==================================  ==============================================================

The directed file is read by the MX parser, with the ``scale`` and ``word``
lines of section "Case files". Elements of E2M1, E2M3 and E3M2 are
given as raw codes or as values the format holds exactly. The cases are:

* the three review cases of block scaling (MX-1, MX-2 and MX-4): products of
  +36 and -36 beside C = 2^-60 and of +0.25 and -0.25 beside C = 2^60, in E2M1
  and MXINT8, eight -0 products with C = -0 in every flush mode, and a scale
  of 255 beside a signaling NaN partial and beside infinity times zero;
* scales 0, 127, 254 and 255 in each operand and block for every ``mx``
  format, a scale sum that overflows and one that puts every product below the
  window or (with scales 60 and 59) into the FP32 denormal range;
* eight products of 6 x 6, four of -128 x -128 and total cancellation;
* denormal elements of each new format under both flush modes, and each new
  format without ``mx``;
* ``mx`` with ``bt`` and with ``sr``, and MXINT8 with ``sr`` and both flush
  modes.

MXINT8 rounds as ``sr`` selects and takes both denormal modes, with input
flush acting on the partial alone, so the MXINT8 cases run with ``sr`` and
with both flush modes.

Scale flips
~~~~~~~~~~~

``fault_mx`` flips scale state in two phases. In the first, one bit of a
random register of the A scale skew, the bank scales or the lane cells is
flipped on traffic, the kinds in turn, 20 to 60 cycles apart. Within 100
cycles the flip must either restart a row, whose beat then leaves exact within
48 cycles of the check, or leave no trace (it hit a row without ``mx`` or a
scale already read). The next flip waits until the replayed instruction has
retired. A kind is done after two replays, and it fails with none in 30 flips.
``CNT_CORR`` must equal the replays.

In the second phase one instruction at a time is sent to the idle block with
its B packet (or its A packet) held back, so it cannot issue. One bit of the
A scales of a row in the A hold RAM, or of a lane's B scale in the held B
entry of a stage, is flipped, and the held packet is then let go. An ``mx``
instruction must leave with at least one poisoned row and log type 1 (A) or 2
(B) with its tag, the row (A) or the stage and lane (B), and count in
``CNT_UNCORR``. An instruction without ``mx`` must leave exact with nothing
reported. Two ``mx`` and one plain flip are needed on each side.

No document places the scales inside a hold RAM row or a held B entry, so the
test finds them by value. It takes the word that holds the packet's data (the
one that changed with the packet when earlier passes left copies), and looks
above the data for the only position of the row's two scale bytes or of the
eight scale bytes of the entry's lanes. An instruction whose place stays
unclear is skipped.

``dv/tb/erm_mx_targets.py`` picks the registers of the first phase and of the
bt vote from the one-lane flop list by these names. Only the voted B slice
address is named in the design document, so the scale patterns follow the port
names, with any generate scope between the unit and the register, and a kind
that matches nothing fails its test at run time.

==================  ====================================================================================
Kind                Registers
==================  ====================================================================================
``bt_vote``         ``u_ctl.u_stage_buf`` B port ``u_skid.u_vote``, or else a B write register with bt
                    in its name
``a_scale_skew``    ``g_stage[s].u_stage.stg_ascale*``, ``stg_aspar*``
``bank_scale``      ``g_stage[s].u_bhold.bh_bank0_scale*``, ``bh_bank0_spar*`` and the bank 1 twins
``cell_scale``      Lane cell registers whose names hold ``scale``, ``xsum`` or ``ssum``
==================  ====================================================================================

Unit tests
----------

Each unit testbench is ``dv/unit/<unit>/tb_<unit>.sv`` with its file list, run
by ``make unit-<unit>``. Flips go through the VPI library
``dv/fault/erm_flip.cpp``, on register lists from ``erm_flops.py``.

==============  ==========================================================================================================================
Unit            Stimulus and checks
==============  ==========================================================================================================================
``apb_regs``    Every register, counter, the error log and the interrupt of ``erm_apb_regs``.
``seq``         ``erm_seq`` and ``erm_chk`` together, with records injected at chosen history taps. Phases ``random``, ``rate``,
                ``credits``, ``illegal``, ``cmdparity``, ``recflip``, ``disable``, ``histidle``, ``pendidle``, ``restart``,
                ``replayfail``, ``oldest``, ``pair``, ``allpoison``, ``backtoback``, ``btmx``, ``lost``, ``histpar``, ``histpoison``,
                ``ctlflip``, ``chkflip``, ``histsweep``, ``randfault``, ``cmdflip``, ``wraprestart`` and ``realloc``. ``cmdflip`` flips
                each of the 64 command bits and the parity bit once in a queued command, and ``histsweep`` flips random history taps and
                bits in traffic with gaps and holds the replay to the limit. ``pendidle`` flips a history bit in the cycle in which the
                drain accepts the last issued row, while the next instruction waits for its A operand, so that the checker only clears the
                history at the pending restart (``c_pend_idle``). Each run writes its flop lists into the folder it was started in.
                ``btmx`` sends ``bt`` and ``mx`` commands of every block-scaled format through restarts and needs a replayed ``mx``
                row. ``make unit-seq-seeds`` runs the bench at every seed in ``SEQ_SEEDS``, each in a folder of its own.
``stage_buf``   ``erm_stage_buf`` and ``erm_bhold``. A beat is only taken while its own fill pointer is current. Every bit of every voted
                copy and of the reset chains flipped in traffic at least twice, with no change to any write, read or packet end and one
                ``sbuf_vote_fix`` pulse per voted-copy flip.
``drain``       ``erm_drain`` against its own model of the issue history, with arrival checks, drops, bypass, full FIFO with flips in the
                stored beats, stalls and reset. Every bit of the voted control word flipped twice. Every retire field bit of each copy
                flipped where a TLAST beat is taken, where it is stalled and where another beat is taken, and the output register's TLAST
                flipped on two stalled beats, each seen by ``upar``. Every bit of every slot table entry flipped once and then with a
                second flip in the same entry. Row 1 of 8, the only row raising ``nv``, poisoned by a flags flip and by a data
                flip at the bypass and by a failed replay, and each time no later beat carries ``nv``. No hang and no missing,
                extra or reordered beat.
``drain_wait``  Sequencer, checker, drain and registers as in ``erm_ctl``, the stage array a delay line. Phases ``orphan``, single faults
                at the last record tap and the acceptance tap (wait within 88 cycles), ``orphan after replay``, ``lost row`` at 100% and
                60% port ready, ``lost last row``, ``lost row at the end``, ``lost row 0 with every slot issued`` (given up, logged as
                type 16, the rows after it reissued), ``port stall with every slot taken`` (ten six-row instructions taken whole and a
                400-cycle port stall, no timeout) and ``retire field flips`` (one ``CNT_CORR`` count each, no log). Every beat in order,
                and the log, counters and interrupt read over APB after each phase.
``cell_lp``     Rows with results from the model (random vectors, the corners of ``dv/unit/cell_lp/cell_corners.py``, directed cases),
                then random rows for silence of the checks and result parity. Stochastic rows of every floating format from
                ``gen_cell_lp.py``: corner rows with a chosen D (0, 0xFFFF, 0xFFFF through a sticky bit, 1, 0x8000, a carry into the
                exponent), each at r = 0, 0xFFFF and either side of its threshold with the seed from the model's inverse of H, the design
                document's examples, the sticky carry, a round-up to infinity and tiny sums with and without output flush, and every stage
                and lane number. Edge rows at both sides of the threshold: a largest denormal partial rounded up into 2^-126 with and
                without output flush, and sums below 2^-129 that the rounding step shifts right. INT4 rows: every value pair at each
                element position in all four signedness mixes, and random rows. Every bit of every register flipped in each of the seven
                cycles of an isolated row, and a result-altering flip must be detected. Flips of the random value registers (``u_sr``)
                must be caught by type 7 in P2 or type 9 in P3, and of the dot unit (``u_mul.u_dot``) by type 6, on rows that use them.
                Then the forced faults.
``cell_dp``     SoftFloat comparison on the directed corners and random vectors of ``gen_cell_dp.py``, then silent random operations.
                Every bit of every register flipped for seven operations. A result-altering flip no check catches fails unless waived in
                ``flip_waivers.txt``, and at least one flip must be caught by the adder's top bits. Then the forced faults.
``mul_lp``      All 2^24 operand pairs, every Booth digit pattern and random products with random enables against the integer product and
                its residue. Every flop bit flipped in M1 and P0 with four operand sets, and a changed product without an error bit fails.
                INT4 dot sums over every element pair (8,192) and random rows against a plain sum of products, with the residue, the
                holds and mixed streams of floating, INT4 and empty rows, and every flop bit of the dot unit flipped.
``mul_dp``      Random products with the step enables toggling against a 128-bit product and its residue. Every register bit flipped for
                18 operand sets, with the faulty value predicted from the testbench's own digits. An escape outside the classes of the
                design document fails.
``stage``       One DP ``erm_stage`` of 3 lanes at stage 5 driven from its ports, then a flip sweep of its registers, see below.
``stage_lp``    The same bench on one LP ``erm_stage`` of 2 lanes at stage 2, with rows of every LP format from the reference model,
                INT4, stochastic and block-scaled rows among them, ``sr``, ``seed``, ``mx`` and the row index in the 52-bit
                sideband, and the row's A scales and every lane's B scale on their ports. The generator
                requires stochastic rows whose result changes with the stage, lane or row, and rows with equal lanes that differ only
                through r.
``sym``         Lane and row symmetry of the LP block with INT4 among the formats and ``sr`` clear, see "Symmetry".
==============  ==========================================================================================================================

In ``unit-stage`` the record tree has a padded leaf and the A slice is not the
first. ``gen_stage.py`` gives lane 0 the corners and SoftFloat reference of
``gen_cell_dp.py`` and the other lanes random B and C with the same A, over the
directed corners and 3,000 random rows (``+count``). The testbench puts faults
on the ports and predicts the stage's answer: sideband parity, a wrong B tag or
tag parity, A parity inside and outside the slice, B parity in the selected
bank, partial and flags parity, and the failed bit coming in. In LP it also
flips the parity of an A scale (the stage's own group or the other) and of a
lane's B scale, which is an A (1) or B (2) parity error on ``mx`` rows and
nothing on other rows, and the DP rows carry a random ``mx`` bit that the cells
must ignore. Every cycle it compares the sideband, the A skew and the A scale
skew, the scales at every LP cell's M0 ports and the record of every step, and
for every row the lane results, flags and failed bit with their parity. A fault
class never injected fails the run. A bubble's flags are the stale lane flags and
are not compared, while the bound checker asserts them in every cycle.

The flip sweep then lists the stage's registers with ``erm_flops.py`` and
flips each kept bit on a live row, STEPS + 1 cycles into a burst of
back-to-back rows, in three bursts. A flip that changes a row's result, flags,
failed bit, sideband or a later A byte or A scale must be flagged by the check
named for its register group. A flip that changes nothing is counted as flagged or as
without effect. A register with no group, a group never flipped, an unparsed
flop list line, or a flip flagged by another check fails the run, except that
a control flip may show the lower type that the lane 0 cell raised in the same
step.

==================================================================  =============================================================
Registers                                                           Check
==================================================================  =============================================================
A skew and its parity                                               A parity (1) of the stage that owns the byte
A scale skew and its parity (LP)                                    A parity (1) of the stage that reads the scale, on ``mx`` rows
Sideband skew                                                       Sideband parity (5) of the next stage
``stg_ctl_q``, ``stg_ctlpar_q``                                     Control parity (10) in the P3 record, lane 0
``stg_fail_m_q``, ``stg_pfailed_q``, ``stg_pflags_q``,              Flags parity (11) of the next stage
``stg_pfpar_q``
Records                                                             None, a record bit only replays the row
Lane result and flags registers                                     Partial parity (4) of the next stage in the same lane
Random value registers (``u_sr``)                                   Type 7 in the P2 or type 9 in the P3 record, same lane
Dot unit (``u_mul.u_dot``)                                          Multiplier residue (6) in the P0 record, same lane
A scale skew (LP, ``g_ascale``)                                     A parity (1) of the stage that reads the scale
==================================================================  =============================================================

Sampled sweeps
~~~~~~~~~~~~~~

The sweeps of six unit tests are sized by plusargs (``dv/unit/unit.mk``).
``make test`` samples them on a fixed seed (``SAMPLE_SEED``, 1) and ``make
soak`` runs them in full, with every check made in both. A sweep point runs
when a hash of ``+sample_seed`` and its coordinates falls below ``+sample``
(per mille), so sampling draws nothing from the random streams of the
testbench. Each register keeps one fixed point per row, and the exhaustive
pairs of ``mul_lp`` are sampled too. A testbench fails unless every requested
row or product is checked, and on a sweep with no flip or a ``+sample`` outside
1 to 1000 (``dv/unit/erm_sample.svh``).

==============  =================================================  =================================================
Unit            ``make test`` (``UNIT_ARGS_<unit>``)               ``make soak`` (``SOAK_ARGS_<unit>``)
==============  =================================================  =================================================
``cell_lp``     ``+sample=60 +count=50000 +rand_ops=100000         ``+sample=1000 +count=100000 +rand_ops=1000000
                +sr_count=10000 +int4_count=2000``                 +sr_count=40000 +int4_count=10000``
``cell_dp``     ``+sample=250 +count=50000 +silent=100000``        ``+sample=1000 +count=200000 +silent=850000``
``mul_lp``      ``+sample=50 +products=100000``                    ``+sample=1000 +products=1000000``
``mul_dp``      ``+sample=100 +products=100000``                   ``+sample=1000 +products=1000000``
``stage``       ``+sample=100``                                    ``+sample=1000``
``stage_lp``    ``+sample=150``                                    ``+sample=1000``
==============  =================================================  =================================================

Fault campaign
--------------

The campaign measures how many single-bit register flips are caught before
writeback. It runs in the top-level binary of each build with
``+mode=campaign``, and the short campaigns (``top-run-faults_short_lp``,
``top-run-faults_short_dp``) are part of ``make test``.

``dv/fault/erm_flops.py`` lists every flop and memory word with Yosys, and
``dv/fault/erm_targets.py`` sorts the list with ``dv/fault/erm_classes.txt``
into the datapath and control populations and into classes. Every register must
match exactly one pattern. A class is ``checked`` when a check of the interface
document covers it, and ``gap`` otherwise, with the reason. A flip of
``output_register`` (``drn_out_*``) is detected only by the sink's parity
check. In the voted classes (``seq_voted``, ``drain_voted``, which holds the
retire fields, ``chk_voted``, ``staging_control``, ``reset``) a flip must end
as no effect. A path missing from the design fails the build, and a flipped bit
that kept its value fails the trial. The LP build has three classes of its own
for stochastic rounding and INT4: ``sr_hash`` (``u_sr.sr_*_p2``), ``sr_random``
(``u_sr.sr_*_p3``) and ``dot_product`` (``u_mul.u_dot.dot_*``). ``sr`` and
``seed`` also ride in registers of the classes ``seq_queue``, ``seq_voted``,
``seq_sideband``, ``sideband_skew`` and ``drain_sideband``.

Each datapath register has a window of the cycles after the issue cycle t0 in
which a row is in it, widened by one cycle on each side. Stage s starts at t0 +
2 + 4s, history entry d holds the row issued d cycles ago, and the drain
follows the arrival at t0 + 34 + M_LAT. Hold RAMs, held B stores, banks, port
slices and the result FIFO are storage and have no window.

A trial resets the block, plays the eight instructions of ``fault_kinds_lp``
or the six of ``fault_kinds_dp`` with 10% operand stalls, and flips one bit,
from the control population in 20% of the trials. The LP set has a block-scaled
row of every MX format (E4M3, E5M2, MXINT8, E2M1, E2M3 and E3M2, with random
E8M0 scales near 2^0 and now and then the ends and the NaN code) beside BF16
with stochastic rounding and INT4, and half of its instructions load B
transposed. The DP set has the formats and row counts of the first six
instructions of ``dp_random``, three of them with ``bt``. Both keep the row
total of the sets used before, so a trial takes about as long. Three trials in four draw the bit
uniformly over the population and are the only ones in the population figures,
and every fourth draws a class first (``+classevery=4``). A register with a
window is flipped while a row copy is in it, any other at a cycle drawn over
the workload. In trials 2, 6, 10 and so on TREADY is low in half the cycles
(``+stallevery=4 +stallpct=50``), so rows wait in the result FIFO. The stalled
trials are picked by number and take the same draws as the others, so every
trial flips the same bit as in a campaign without stalls. Trial 0 runs without
a flip, ready and stalled, and must be exact.

==============  ==============================================================================================================
Outcome         Rule
==============  ==============================================================================================================
No effect       Every beat exact and no restart
Corrected       Every beat exact after a restart (``chk_restart_valid``)
Poisoned        A beat has TUSER poison set, and no beat is wrong
Received        A beat fails the receiver's parity check, and no beat is wrong with good parity
Silent          A wrong beat with good parity, a missing or extra beat, TVALID dropped without a handshake, or no beat for
                400 cycles
==============  ==============================================================================================================

A beat is wrong when its data, TUSER or TLAST differ from the model's beat as
the interface gives it after the rows poisoned so far. A poisoned row adds no
flags (interface document, section "Result TUSER"). A poisoned beat must
therefore have zero data, its own row, tag and TLAST and the flags of the
unpoisoned rows before it, and every later beat of the instruction leaves out
the flags of the poisoned rows. For example, row 1 of the third instruction of
``fault_kinds_dp`` is the only row that raises invalid, so when it leaves
poisoned, rows 2 to 7 must leave without invalid. The campaign works the beats
out from the row flags at the end of the R lines. It stops before trial 0 when
its set lacks them, or when the flags of a beat are not the OR of the row flags
of the unpoisoned rows up to it.

A beat that changes while stalled is not silent. The sink's count of parity
errors must equal the campaign's in every trial. A flip is result-altering
unless it had no effect, and detected when it was corrected, poisoned or
received. The figure of a population is detected over result-altering flips
with its one-sided 95% Clopper-Pearson lower bound, and the requirement is met
when the datapath lower bound is at least 99%. The replay limit holds in the
ready trials only, where every beat passes the FIFO on its bypass, so a FIFO
flip there has no effect.

``dv/fault/erm_report.py`` prints the counts and figures of each population and
class, the misses and the worst replay latency. It fails when the log is
incomplete, a trial line cannot be parsed, the fault-free trial is not exact, a
trial ran with the wrong port setting, or a flip is refused.

The report also sorts the trials by the kind of the row they were aimed at, with
the detected share of each kind. The kind comes from the command word of the
row's instruction in the vector file: nearest FP (formats 0 to 3 with ``sr``
clear), stochastic FP (``sr`` set), MXFP8 E4M3 and MXFP8 E5M2 (formats 2 and 3
with ``mx``, whatever ``sr``), INT8, MXINT8, INT4, E2M1, E2M3, E3M2, binary64 or
binary32. A second table sorts the same trials into rows of ``bt`` and of
``mx`` instructions and rows of neither, where a row with both counts on both
lines. A register without a window is flipped at a drawn cycle and counts as no aimed row. The
directed run names its aimed row and tag in the log. The random campaigns do
not, so the report replays the campaign's draws from the seed, ``+controlpct``
and ``+classevery`` (``FAULT_CONTROL_PERCENT`` and ``FAULT_CLASS_EVERY`` in
``dv/fault/faults.mk``) and fails when a replayed register, bit or storage flip
cycle differs from the trial line. A change to the draws in
``dv/fault/erm_campaign.svh`` must therefore be made in ``replay_aims`` too.

=======================  ===========================  ================================================================================
Target                   Trials                       Fails when
=======================  ===========================  ================================================================================
``make faults-short``    300 per build, seed 101      A silent flip lands in a checked class, an output register flip is not received,
                                                      a ready replay is over the limit or has no latency, or no trial was corrected
``make faults``          3,000 per build, seed 202    As above, or the datapath lower bound is below 99%
                         (``fault-full-lp``,
                         ``fault-full-dp``)
``make fault-selftest``  Every bit of a small         A listed bit does not flip, a path or width differs from the list, a flip is not
                         design, by task and by VPI   seen, or a wrong target is accepted
``top-run-faults_``      54, seed 303, port ready     A flip is not corrected by a restart at the aimed row and tag, or poisoned and
``directed_lp``                                       counted in ``CNT_UNCORR``, within the replay limit
``top-run-faults_``      64, seed 404, port ready     As above, on ``fault_flags_dp``
``flags_dp``
=======================  ===========================  ================================================================================

Random draws reach the registers of stochastic rounding and INT4 too rarely to
count on them (about one trial in 300 lands on an ``sr`` or ``seed`` bit of a
sideband skew register), so ``top-run-faults_directed_lp`` flips them on
purpose. ``dv/fault/erm_directed_lp.txt`` lists the nine register groups below,
and ``erm_directed.py`` gives each register the cycle after issue in which it
holds its row. The groups take turns over 54 trials on ``fault_mix_lp``, and
each flip lands on a live row of its kind (floating rows with ``sr`` set, or
INT4 rows) in that cycle. The test checks the restart at the aimed row, not the
type of the record that caused it. The cell registers in the table sit below
``u_cell`` of every stage and lane, and the skew registers below
``g_stage[s].u_stage``.

===================  ========================================================================  ===========  =======
Group                Registers and bits                                                        Step         Rows
===================  ========================================================================  ===========  =======
``sr_hash_word``     ``u_sr.sr_mix_p2``                                                        P2           ``sr``
``sr_random_value``  ``u_sr.sr_rand_p3``                                                       P3           ``sr``
``sr_enable``        ``u_sr.sr_en_p2``, ``sr_par_p2``, ``sr_en_p3``, ``sr_par_p3``             P2, P3       ``sr``
``sideband_seed``    ``stg_sb_skew_q[0]`` to ``stg_sb_skew_q[3]``, bits 49:34                  M1 to P2     ``sr``
``sideband_sr``      ``stg_sb_skew_q[0]`` to ``stg_sb_skew_q[3]``, bit 33                      M1 to P2     ``sr``
``sequencer_sb``     ``u_ctl.u_seq.seq_sb_t2``, bits 49:33                                     T2           ``sr``
``sequencer_modes``  ``u_ctl.u_seq.seq_iss_mode_t0`` and ``seq_iss_mpar_t0`` (T0),             T0, T1       ``sr``
                     ``seq_sb_t1`` and ``seq_sb_par_t1`` (T1), every bit
``dot4_rows``        ``u_mul.u_dot.dot_cut_m1``, ``dot_res_m1``                                M1           INT4
``dot4_pair``        ``u_mul.u_dot.dot_s_q``, ``dot_c_q``, ``dot_res_q``                       P0           INT4
===================  ========================================================================  ===========  =======

The random campaigns rarely see a row's flags go missing, because most of
their instructions raise the same flag on every row.
``top-run-faults_flags_dp`` runs the same directed mechanism in the DP build
on ``fault_flags_dp``, four instructions of 2 to 8 rows that mix rows raising
invalid or overflow with inexact rows, three of them with a row that raises
nothing. Any row of the set can be the aimed row (row kind ``flags``).
``dv/fault/erm_directed_dp.txt`` lists the drain's arrival and accepted-beat
registers (``drn_*_a1`` at T38, ``drn_*_a2`` at T39), the A and C hold RAM
words of the aimed row at T0, and the flags and lane results of stage 7.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal`` (targets
``formal-mul-<proof>``, ``formal-mul8-<proof>``, ``formal-port``,
``formal-drain``, ``formal-seq``, ``formal-sym``, ``formal-bt`` and ``formal-dot4``), and the
``status`` file
of every task must read PASS. An undecided prove task fails, and a cover task
fails on any unreached cover, which also catches a vacuous set of assumptions.
Depth is in cycles, and a bounded proof holds from reset up to its depth only.

==============  ======================================================  ==============  ==================================  ==============
Proof           Module and size                                         Depth           Abstracted                          Assumptions
==============  ======================================================  ==============  ==================================  ==============
``booth_enc``   ``erm_booth_enc``, 5, 6, 8, 12 bits                     1               Nothing                             None
``booth_pp``    ``erm_booth_pp``, 5, 6, 8 bits                          1               Digits free                         A1
``csa_tree``    ``erm_csa_tree``, LP row counts, 13 to 25 bits          1               Rows free                           None
``mul_slice``   ``erm_mul_slice``, 6 and 8 bits                         5, cover 6      Residue left out at 8 bits          None
``booth8_enc``  ``erm_booth8_enc``, 5, 6, 8, 12, 53 bits                1               Nothing                             None
``booth8_pp``   ``erm_booth8_pp``, 5, 6, 8 bits                         1               Digits free                         A2, A3
``csa_dp``      M2 tree (``erm_csa_tree``, 106 bits, 4 to 2 rows) and   1               Rows free                           None
                a counter row (``erm_csa_32``) at full width, M1 tree
                (19 to 4 rows) at 2 and 3 bits
``pair_dp``     Encoder, rows, both trees, wrap and mod-3 checks, 6     1               Registers of ``erm_mul_dp`` left    A3
                bits                                                                    out, glue repeated
``mul_dp``      ``erm_mul_dp``, 53 bits                                 2, cover 5      The rows' product                   None
``dot4``        ``erm_dot4_lp``, 8 elements of 4 bits, both signedness  4, cover 5      Two element positions free per      None
                modes and E2M1, from a free register state                              pair task, the others zero
``port``        ``erm_stage_buf_port`` with framing, slice and votes,   Unbounded,      Sequencer and source                A4 to A6
                16-bit beats                                            cover 12
``bt``          B port (``erm_stage_buf_port``) into the held B stores  Unbounded,      Sequencer, no preload mark          Fill pointer
                (``erm_bhold``) of all 8 stages, 10 slots, 4 LP lanes   cover 24 (LP)                                       held for its
                or 2 DP lanes                                           and 16 (DP)                                         packet
``drain``       ``erm_drain``, 1 lane of 8 bits, 3 slots and 4 FIFO     9 to 12         Sequencer and checker, ISN 0,       A4, A7 to A11
                rows (small) or 10 and 64 (full)                                        parity from data
``seq``         ``erm_seq`` with ``erm_seq_slots``, 3 slots (small) or  10 to 24        Drain, staging, checker, no         A4, A12, A13
                10 (full)                                                               restart
``sym``         Two copies of ``erm_dpas``, LP, 2 lanes, 1 or 2         30 (1 stage),   Lane cell replaced by a fixed       S1 to S6
                stages, 3 slots, 8-row FIFO, 24-row hold RAMs           34 (2 stages)   function in both copies
==============  ======================================================  ==============  ==================================  ==============

The INT4 dot unit is proved with smtbmc and bitwuzla in BMC from a free
register state. Task ``res`` shows with all 64 operand bits free that
``dot_res_p0`` is the dot sum modulo 3. The tasks ``pair_01``, ``pair_23``,
``pair_45`` and ``pair_67`` leave two element positions free and the others
zero, and show that s + c is the dot sum plus 2^24 exactly, so (s + c) mod 2^24
is the sum's pattern, and that ``dot_res_err_p0`` stays low. With three free
positions a pair task takes over three minutes, and with all eight it was still
undecided after 55 minutes, so a fault that needs three or more non-zero
elements is left to the twins in ``erm_mul_lp_sva`` and the unit tests. Depth 4
adds a held step or a bubble to the two cycles from M0 to P0. A copy with a
dropped carry fails ``pair_01`` and ``pair_67``. The tasks ``e2m1_res``,
``e2m1_pair_*`` and ``e2m1_cover`` repeat them on E2M1 rows, where each element
enters as its doubled value 2v, against a table of 2v written in the proof.

The multiplier proofs run smtbmc with bitwuzla, the port proof abc pdr, and the
drain, sequencer and symmetry proofs abc bmc3, with covers in smtbmc (bitwuzla,
yices for the symmetry). The width of the DP multiplier is a localparam, so
``erm_mul_dp`` is proved in steps. In ``mul_dp`` the P0 pair must sum to the M2
rows modulo 2^106, the wrap must be the carry out of s + c, the product residue
must follow the operands through M1, M2 and P0, and the parity and triple
checks must stay silent. The M1 tree does not finish in useful time from 4 bits
up, but it routes whole rows, so a dropped or doubled row shows at 2 bits
already. The pair residue against the 212-bit ``erm_mod3`` is left to the bound
checker (``a_pair_res``).

The proof ``bt`` (abc pdr, covers in smtbmc) shows that every kept beat of a
B packet writes exactly the lanes and sources that its layout names, with the
``bt`` the fill pointer had when the beat was taken, into its own slot and no
other, and that after the packet's last beat every (stage, lane) entry of that
slot, and in the LP build its scale, has been written exactly once. The covers
reach a packet of each layout whose last beat is written while the pointer
already names the other layout. No preload mark is sent, so the banks are not
part of the proof, and their hold is left to the bound assertions
``a_bank0_hold`` and ``a_bank1_hold``. A copy that reads ``bt`` from the pointer
at write time fails the DP proof at step 2.

The drain and sequencer proofs check order and content with a watched item, a
beat or command the solver picks freely, which must leave with the recorded
row, slot, tag and data. With the beat counts this shows that nothing is lost,
duplicated or reordered. The port proof compares every write with the beat
taken in the cycle before, against a reference framing. With a pointer of three
beats and tag 5, for example, a packet of tag 5 and five beats writes beats 0
to 2 to the pointer's slot, drops the other two and ends with ``port_long``.

Every property of a task is also a concurrent assertion (its twin) in the bound
checker, so the unit tests and both top-level builds check it too. The tasks
``full_acc``, ``full_count``, ``full_own`` and ``full_order`` repeat the
``small_*`` task of the same name at depth 10 with ten slots (and for the drain
64 FIFO rows).

==================  ===============================================================  =====  =========================================
Task                Property                                                         Depth  Twins
==================  ===============================================================  =====  =========================================
``port``            Ready only with a valid pointer and ``port_run``. Every kept     PDR    ``a_a_ready_full`` and its B and C
                    beat written once, next cycle, at its slot and beat, with its           twins, ``g_twin[p].a_twin_write``,
                    data and parity. ``port_done``, ``port_short``, ``port_long``,          ``a_twin_write_fields``,
                    ``port_bad``, ``port_stray`` as the reference. No vote error            ``a_twin_events``, ``a_vote_quiet``
                    without an upset.
``small_acc``       The expected pointer steps through each allocated instruction,   12     ``a_exp_pointer``, ``a_acc_expected``
                    and a row is accepted only from a matching history entry
``small_count``     Beats held equal beats accepted minus taken, and with the        12     ``a_stored_exact``, ``a_cred_sum``,
                    credits out and available add up to the FIFO rows                       ``a_fifo_count``
``small_watch``     The watched beat leaves in place with its own fields and data,   9      ``a_beat_fields``, ``a_beat_slot``,
                    or zero data and poison                                                 ``a_beat_data`` over a reference queue
``small_retire``    A retire comes exactly with the taken TLAST beat                 9      ``a_retire_exact``, ``a_retire_last``
``small_port``      A beat not taken holds, and the three copies agree               12     ``a_r_hold``, ``a_r_stable``,
                                                                                            ``a_vote_quiet``
``small_own``       Allocations in order into free slots with the command's rows     14     ``a_alloc_free``, ``a_alloc_key``,
                    and tag, ``seq_slots_used`` counts the owned slots                      ``a_slots_count``
``small_fill``      Fill pointers name owned slots that lack the operand and hold    14     ``a_afill_hold``, ``a_afill_key`` and
                    until the cycle after done                                              their B and C twins
``small_order``     Rows issue in slot order, credits once per instruction with its  14     ``a_issue_order``, ``a_issue_next_row``,
                    first row                                                               ``a_cred_once``, ``a_cred_first_row``
``small_progress``  The next row with its operands and credits issues within 8       24     ``a_issue_progress``
                    cycles
``small_vote``      The copies of the control state and the slot records agree,      14     ``a_vote_agree``, ``a_vote_quiet``
                    ``seq_vote_fix`` low
==================  ===============================================================  =====  =========================================

The multiplier proofs have their twins in the multiplier checkers (for example
``a_rows``, ``a_pair_offset``, ``a_cut_m1``, ``a_pair_m2`` and ``a_wrap``). The
order and progress twins follow a checker restart, which the proof does not
have, and a restart clears the progress count. The vote twins
(``a_vote_agree``, ``a_vote_quiet``) hold only without an upset, so
``unit-seq``, ``unit-drain`` and ``unit-drain_wait``, which upset voted copies
with the checkers on, pass ``+erm_upsets`` to switch them alone off, and
``a_vote_fix_exact`` still checks that every disagreement is repaired in the
next cycle. Other flip tests switch every checker off around their flips.

The drain and sequencer covers reach a full FIFO, a bypass after a taken beat,
a retire of the last slot, a slot wrap and a reallocation, and the port covers
a full eight-beat packet, a long and a stray packet and two kept beats in
consecutive cycles. The bound of 8 cycles in ``small_progress`` comes from the
segment spacing rule and is not shown to be tight. The port twins are checked
by hand on a copy of ``erm_stage_buf_frame.v`` that writes the beats of a long
packet past the beat count, which must fail ``g_twin[2].a_twin_events`` in
``tb_stage_buf``.

Assumptions
~~~~~~~~~~~

Every assumption on the input of a unit is also asserted and covered in the
bound checker of the module it constrains, so the simulations check that the
other units keep it. A1 to A3 constrain combinational units, so they are
asserted in the checker of the clocked module around them.

========  ==========================================  ============================================  ========================================
          Assumption                                  Asserted                                      Covered (task, checker)
========  ==========================================  ============================================  ========================================
A1        A digit never selects both one and two      ``erm_mul_lp_sva.a_digits``                   ``booth_pp``, ``c_negative_zero``
A2        A digit selects at most one of 1, 2, 3 and  ``erm_mul_dp_sva.a_digits_m1``,               ``booth8_pp``, ``c_three_row``,
          4 times y                                   ``a_digits_m0``                               ``c_negative_zero``
A3        The triple input is 3y                      ``erm_mul_dp_sva.a_y3_triple``                ``pair_dp``, ``c_three_row``
A4        Reset is asserted in the first cycle only   ``a_reset_first`` in ``erm_stage_buf_sva``,   Every cover task, ``c_reset_idle`` in
                                                      ``erm_drain_sva`` and ``erm_seq_sva``         the same checkers
A5        A valid fill pointer has 1 to 8 beats       ``erm_stage_buf_sva.a_a_fill_legal`` and its  ``port``, ``c_a_exact``
                                                      B and C twins
A6        The fill pointer does not move while a      ``erm_stage_buf_sva.a_a_fill_held`` and       ``port``, ``c_a_done_back_to_back``
          packet is open                              twins, from any beat taken until done
A7        Allocation in slot order, into a free slot  ``erm_drain_sva.a_alloc_order``               ``small_cover``, ``c_alloc_last_free``
A8        An allocation has 1 to 8 rows               ``erm_drain_sva.a_alloc_legal``               ``small_cover``, ``c_back_to_back``
A9        A credit take is 1 to 8 rows and no more    ``erm_drain_sva.a_cred_take_legal``,          ``small_cover``, ``c_cred_take_all``
          than available                              ``a_cred_take_covered``
A10, A11  The expected row is presented only for an   ``erm_drain_sva.a_hacc_allocated``            ``small_cover``, ``c_hacc_last_credit``
          instruction allocated, not yet taken, and
          with credits outstanding
A12       Returned credits never exceed the 64 FIFO   ``erm_seq_sva.a_cred_avail_bound``            ``small_cover``, ``c_cred_full``
          rows
A13       The drain retires only the oldest slot,     ``erm_seq_sva.a_retire_oldest``,              ``small_cover``, ``c_retire_realloc``
          once all its rows have issued               ``a_retire_issued``
S1        Reset in the first cycle only               ``a_reset_first`` in the checkers of A4 and   Every ``sym`` cover task,
                                                      in ``erm_apb_regs_sva``                       ``c_reset_idle``
S3        Operand packets are framed by the beat      ``erm_stage_buf_sva.g_twin[p].a_sym_framed``  ``sym`` (a legal two-row instruction
          counts and carry the command's tag          for A, B and C (p = 0 to 2)                   with C), ``g_twin[p].c_sym_framed``
========  ==========================================  ============================================  ========================================

The S3 assertion checks that a packet ending without ``port_short``,
``port_long`` or ``port_stray`` had exactly the pointer's beat count and tag,
so every clean top-level run, whose ``PROTO_STATUS`` must end at zero, kept S3
on every port. ``a_reset_first`` is never disabled. Inside ``erm_dpas`` it sees
the output of ``erm_rst_sync``, whose flops start from random values, so a
top-level run that never pulled the pin low would be caught only when the vote
of the three chains starts high.

Some scope limits of the proofs have no assertion. The proofs keep reset high
after the first cycle. Even so, in every harness with a reset, a register that
a property reads as history is cleared by reset, read only under a valid bit
that reset clears, or read only when reset was high in the cycle before. A
reset later in a trace would then never pair history from before it with a
state after it. The drain proof holds the ISN at zero and builds the
arrival parity from the data with single flip inputs. The sequencer proof
builds commands with their reserved bits clear, ties ``reg_enable`` high and
never restarts. The unit and top-level tests cover these cases.

Symmetry
~~~~~~~~

The symmetry proof (``dv/formal/sym``) runs two LP copies of ``erm_dpas`` side
by side from reset with 2 lanes and 1 stage (tasks ``column_*`` and ``row_*``)
or 2 stages (``column2_*`` and ``row2_*``). Copy 2 gets the command, handshake
timing and A stream of copy 1, but with B lanes 0 and 1 and their scales and
lanes 0 and 1 of every C row exchanged (column tasks), or rows 0 and 1 of A
with their scales and of C exchanged (row tasks). The B lanes are exchanged in
the layout that ``bt`` selects.
``sym_check.sv`` compares the result streams cycle by cycle. With two stages
the proof also covers the A skew, sideband and partial sum between the stages.

=====================================  =================================================================================================
Property                               Rule
=====================================  =================================================================================================
Ready outputs and ``m_r_tvalid``       Equal in every cycle
TLAST, TUSER poison, row and tag       Equal on every beat
Data                                   Copy 2 is copy 1 with the two lanes (or rows r1 and r2) exchanged
Beat parity                            Each copy's ``dpar`` and ``upar`` match its own data and TUSER bits 15:0
TUSER flags                            Equal on beats before r1 and from r2 on (r1 < r2). On beats r1 to r2-1 copy 2 holds every flag
                                       copy 1 had on beat r1-1 and no flag copy 1 lacks on beat r2.
=====================================  =================================================================================================

In both copies the lane cell is replaced by ``erm_cell_lp_abs.sv``, which
computes ``C + (A ^ {B[15:0], B[31:16]}) + controls + scales`` and its byte
parity with the real cell's timing, flags from the sum and no check ever set.
The scale term places the A scale and its parity bit above the B scale and its
parity bit, whether or not ``mx`` is set. It has the
real cell's stage, lane, ``sr``, seed and row ports and mixes them in only when
``sr`` is set.

The assumptions are in ``fv_sym.sv``. S1 (``rst_n`` low in the first cycle
only) and S3 (operand packets framed by the beat counts and carrying the
command's tag) are also asserted. S2 accepts one command whose word is free
except ``rep``, which is at most 1, and ``sr``, which is clear. Stochastic
rounding draws r from the row and lane, so neither symmetry holds for it, and
with ``sr`` free ``column_prove`` fails. The seed, ``bt`` and ``mx`` stay free.
Covers reach a legal INT4 instruction with a non-zero seed and legal
instructions with ``bt`` and with ``mx``. S4 makes operand bits outside the two
lanes and the stages zero and leaves only bit 0 of every byte free inside them.
The scale bytes of the two lanes and of every A row are free in full. S5
puts rows 0 and 1 inside the instruction in the row tasks. S6 starts registers
and RAM rows without reset at zero in both copies (``setundef -init -zero``).
The APB inputs are free and the same in both copies, and the read data,
``pready``, ``pslverr`` and ``irq`` are not compared.

The covers reach the last beat of an instruction, of a legal unpoisoned two-row
instruction with C, of an instruction after a write to CTRL, and of a beat
whose data differs between the copies. With no stall a two-row instruction
leaves its last beat in cycle 29 with one stage and 33 with two, hence the
depths of 30 and 34. Because of S4 and S6 a leak of never-written contents into
a result is not seen, and because the cell never raises a check, replay, poison
and the drain wait are not exercised. A copy of the RTL with bit 0 of lane 0's
partial into stage 1 XORed with bit 0 of lane 1's must fail ``column2_prove``,
which is checked by hand outside ``make formal``. So must a copy whose cells all
take the B scale of lane 0 (``column_prove``) and one whose cells take the A
scale of the previous row (``row_prove``).

``unit-sym`` runs the same checker as concurrent assertions on three copies
with their real cells (``LANES`` = 2, ``STAGES`` = 1 by default). Copy 2 has
the two lanes exchanged and copy 3 a random row pair of every instruction, over
300 random instructions of every LP format with random stalls, ``bt`` and
``mx``, and the scales move with their lanes and rows.

Coverage
--------

Coverage is counted by the builds and runs of ``make test``, and ``make
coverage`` merges the data of every run per group (unit tests, LP top level, DP
top level) into annotated sources, a report and a status in
``$(BUILD)/coverage``. We count line and branch points and ``cover property``
statements in ``rtl/*.v`` only. The LP top level leaves ``erm_cell_lp.v`` and
every file below it uninstrumented (``coverage_top_lp.vlt``), because with 128
instrumented cells its Verilator step outgrows the build machine. Those files
are counted by ``unit-cell_lp``, ``unit-mul_lp`` and, for the shared
``erm_mod3.v``, ``erm_lzc.v``, ``erm_csa_tree.v`` and ``erm_csa_32.v``, the DP
build. Note that a continuous assignment without ``?:`` has no point, so plain
datapath logic is not measured here.

The report ends with ``COVERAGE TARGET MISSED`` (exit status 1) when an RTL
file with points is under 90% of its lines or of its branches, a testbench
cover count is zero without a ``zero`` line, or a ``cover property`` was hit by
no run and has no reason. It ends with ``COVERAGE FAILED`` (exit status 2) when
a run left no ``coverage.dat`` or one older than its binary, a line cannot be
parsed, a point has an unknown kind or arm, an RTL file was compiled into no
run, an exclusion names no RTL file, matches no point or was hit, a waived
count or ``cover property`` was hit, a report section is empty, or the
annotation fails. ``make ci`` fails on both, except that a missed target counts
as a known failure when ``coverage`` is listed in ``dv/known_failures.txt``.

An exclusion in ``dv/coverage/exclusions.txt`` is ``file | region | reason``,
with the region a line range, a ``/pattern/`` or ``function NAME``, and
``arm=else`` limits it to one arm. We exclude only code that cannot run in
simulation, such as a constant function that only a localparam calls.

The cover points of stochastic rounding and INT4 are ``cover property``
statements in ``dv/coverage/erm_lp_covers.sv``, bound into every unit build:
round-up and no round-up at each of the four corners of r and D (0 and
0xFFFF each, where only D = r = 0xFFFF can round up), a stochastic round-up
that carries into the exponent, stochastic rounding of a denormal result, D + r
at exactly 2^16 and at 2^16 - 1, a tiny sum rounded up into 2^-126, a sum on the
rounding step's right-shift path rounded up and kept, the INT4 decode at the
sequencer, an INT4 row through the dot unit, the ends of the
dot sum (1,800 and -960) and a dot pair held behind a bubble. They count like
the checkers' covers. The rounding step and the dot unit have no reset of their
own, so their covers are bound to the cell and the multiplier, whose reset
clears the covers' one-cycle history and their count of edges since reset. A
dot unit sequence counts only when its first edge came after the reset.

Mutation campaign
-----------------

The unit tests are measured by planted one-line faults listed in
``dv/mutants/mutants.tsv``, applied to a copy of ``rtl/`` and ``dv/`` in the
build folder and never to the product. ``dv/mutants/draw.sh`` draws candidate
lines with ``shuf`` and a fixed seed, and ``dv/mutants/operators.py`` picks the
operator of each line from a hash of the seed, file and line. A candidate is a
logic line with at least one operator that applies. Comments, declarations,
port and parameter lists, instance headers, assertion lines, reset branches,
lines with tabs and named generate blocks are skipped.

==============  ================================================  ==============  ==================================================
Operator        Fault                                             Operator        Fault
==============  ================================================  ==============  ==================================================
``eq_ne``       Swap ``==`` and ``!=``                            ``drop_not``    Drop a ``~`` or ``!``
``and_or``      Swap ``&`` and ``|`` (``&&`` and ``||``)          ``const01``     Swap ``1'b0`` and ``1'b1``
``rel``         Swap ``<`` and ``<=`` (``>`` and ``>=``)          ``off_by_one``  Move an increment or constant by one
``invert``      Wrap a condition in ``!( )``                      ``bitsel``      A right-hand bit-select index becomes its neighbour
==============  ================================================  ==============  ==================================================

Each draw has a seed of its own, named in the header of ``mutants.tsv``, and
only adds rows. The rows cover the control and datapath files (15 lines each in
the seed ``ermine`` draw), the residue lines of the LP cell, the DP cell files,
4 lines of ``erm_stage.v`` and 4 of ``erm_mul_dp.v``, ``erm_booth8_enc.v``,
``erm_booth8_pp.v`` and ``erm_fma_dp_add.v``. The seed ``sr-int4`` draw (m58
to m69) takes lines changed for stochastic rounding and INT4: all six control
lines that an operator applies to (five in ``erm_seq.v``, one in
``erm_stage.v``) and six datapath lines of ``erm_round_lp.v``,
``erm_sr_lp.v`` and ``erm_dot4_lp.v``. The seed ``sr-decision`` draw (m70 to
m75) takes six lines of ``erm_round_lp.v`` and ``erm_sr_lp.v`` whose text
names the stochastic decision, the increment, the carry, the hash or its
parity. All six came from ``erm_round_lp.v``, and ``unit-cell_lp`` kills them
all. The seed ``bt-mx-decode`` draw (m76 to m86) takes all eleven candidates
among the lines of ``erm_seq.v`` and ``erm_seq_slots.v`` changed for the
transposed B load and block scaling, which are the format and ``mx`` decode and
``bt`` in the slot record and at the B pointer. ``unit-seq`` kills them all,
and it still does by its own checks on a copy whose file list leaves out
``erm_seq_sva.sv``.
The new decode replaced the lines of m59 and m60, so those rows were removed.
The seed ``bt-mx-staging`` draw (m87 to m97) takes the changed lines that name
``bt``, a write enable, a slot or beat hit or the ``mx`` step control, which
gives the ``mx`` control of ``erm_stage.v`` (against ``unit-stage``) and eleven
lines of ``erm_bhold.v`` (against ``unit-stage_buf``). Both tests kill all of
them through their bound checkers, and ``unit-stage_buf`` also kills its rows
by its own checks on a copy without the checkers. m87 is caught only by the
stage checker, because the DP cell of ``unit-stage`` ignores ``mx``. In
``erm_stage_buf.v`` the captured ``bt`` rides in the voted slice address as a
plain concatenation, which no operator applies to.
The seed ``mx-cell`` draw (m98 to m105) takes eight of the lines of
``erm_unpack_lp.v``, ``erm_align_lp.v`` and ``erm_dot4_lp.v`` that the
block-scaled formats added and whose text names a new format, ``mx``, a scale
or the negative-zero sum. ``unit-cell_lp`` kills the six unpack and alignment
rows and ``unit-mul_lp`` the two dot unit rows. The block-scaled cell kept the
lines of m20, m27 and m64, so those rows stay.
``erm_dpas.v``, ``erm_ctl.v``
(wiring and instances only) and the RAM and reset wrappers are not drawn. The
``erm_stage.v`` rows run against ``unit-stage``, which drives one DP stage from
its ports.

``make mutants`` builds and runs an unchanged copy of each unit test in use,
then every row, ``MUT_JOBS`` at a time. The new text of a row goes on its line
(or the nearest line with the old text) in a copy, built at ``-O0`` and run
with the sampled arguments of ``make test``. ``make mutants-record`` also
writes the status column.

A mutant is killed when its test prints ``TEST FAILED`` or an assertion fails.
A build error, a time-out or a crash is no kill. The target fails when a killed
row is no longer killed, a row does not build or its line is gone, the
unchanged copy fails, or more mutants survive than are waived. A survivor is
waived with a reason in the table, either by an ``.eqy`` proof, which is run
again on every run, or by an argument, and at most two waivers may rest on an
argument alone.

- m18 (``csa_depth + 2`` in ``erm_csa_tree.v``) adds levels that pass their
  rows through, and ``dv/mutants/m18.eqy`` proves ``erm_mul_slice`` with the
  LP parameters equal with and without it.
- m47 (``erm_fma_dp_norm.v``) replaces the saturated right shift of 255 by 0.
  The shift is reached (by the far-below cases of ``gen_cell_dp.py`` and
  ``dp_far_below_grid``), but both distances clear the product from the
  rounded result, the sticky bit and the residue (design document, section "DP
  residue checks"). This is argued and not proved.
- m69 (``erm_dot4_lp.v``) changes a pair bit in a generate branch that is
  built only for a column with no bit left at the last level, and no column of
  the tree is such a column. ``dv/mutants/m69.eqy`` proves the dot unit equal
  with and without it.

To see that ``unit-stage`` kills the stage rows by its own checks and not only
through its bound checkers, ``make mutants MUT_ARGS="m50 m51 m52 m53"`` is run
by hand on a copy of the tree whose file list leaves the checkers out.

Check-point probes
------------------

A probe ties one check point of a lane cell off on a copy of ``rtl/`` and runs
the unit tests of ``make test`` against it, and some test must fail. The probes
cover every operand and partial parity, every residue compare, every parity or
duplicate compare of the side registers and the flags parity of both cells.
They run in ``make probes``, outside ``make ci``, and not against the top-level
tests, because each copy would need a top-level build of its own.

``dv/probes/probes.txt`` has one row per check point with the file, the
detection term, its replacement and the tests to run. The replacement forces
the term to no error, by ``1'b0 &`` in front of it or by ``1'b0`` in place of
one term of an OR. Every probe runs its cell's unit test, the multiplier probes
(``lp_mul_res``, ``lp_mul_code``, ``dp_triple``, ``dp_digit_par``,
``dp_row_par``, ``dp_mul_res``) after the multiplier's, and only once an
unchanged copy of each unit has passed.

======  ================================================================  ================================================================
Step    LP                                                                DP
======  ================================================================  ================================================================
M0      A and B operand parity (``lp_apar``, ``lp_bpar``)                 A and B operand parity (``dp_apar``, ``dp_bpar``)
M1      Product side parity (``lp_side_m1``), special-value parity        B triple residue (``dp_triple``), product side parity
        (``lp_spec_m1``)                                                  (``dp_side_m1``), multiplier digit parity (``dp_digit_par``)
M2                                                                        Product side parity (``dp_side_m2``), multiplier row parity
                                                                          (``dp_row_par``)
P0      Partial parity (``lp_cpar``), multiplier residue (``lp_mul_res``  Partial parity (``dp_cpar``), multiplier residue
        and its code 3, ``lp_mul_code``), dot unit residue                (``dp_mul_res``), product side parity (``dp_side_p0``)
        (``lp_dot_res`` and its code 3, ``lp_dot_code``), product side
        and special-value parity (``lp_side_p0``, ``lp_spec_p0``)
P1      Product resolve residue (``lp_resolve``), alignment side parity   Alignment residue (``dp_aln_res``) and side parity
        (``lp_aln_par_p1``)                                               (``dp_aln_par``)
P2      Alignment term residue (``lp_aln_res``) and side parity           Adder residue (``dp_add_res``), top bits zero (``dp_add_top``),
        (``lp_aln_par_p2``), random value hash parity (``lp_sr_par_p2``)  sum sign copy compare (``dp_add_sign``), row summary parity
                                                                          (``dp_sum_par_p2``)
P3      Adder magnitude residue (``lp_add_res``) and side parity          Normalization residue (``dp_nrm_res``) and side parity
        (``lp_add_par``), normalization copy compare (``lp_add_copy``),   (``dp_nrm_par``), rounding residue (``dp_rnd_res``), row summary
        rounding residue (``lp_rnd_res``), random value parity            parity (``dp_sum_par_p3``)
        (``lp_sr_par_p3``)
Output  Flags parity (``lp_flags_par``)                                   Flags parity (``dp_flags_par``)
======  ================================================================  ================================================================

A probe is killed when its test prints ``TEST FAILED``, which includes a failed
assertion and the cycle watchdog. A build error, a crash or a time-out is no
kill. ``make probes`` fails on a probe that is not killed, unless its row gives
the reason why no single fault makes its check the only detector. Six rows
give one.

* ``lp_side_m1``, ``lp_spec_m1`` and ``dp_side_m2``. The parity bit is carried
  into the next register with the data, with no logic between, so the same
  parity check one step later sees the flip a cycle later.
* ``lp_mul_code`` and ``lp_dot_code``. One flip turns a residue of 1 or 2
  into code 3, which ``erm_mod3_add`` reads as 0, so the pair compare of the
  same slice or of the dot unit fires as well. Only a two-bit fault from 0 to 3 is seen by the code check alone.
* ``dp_add_top``. A flip that wraps the frame sum by 2^168 keeps the residue
  of the 168-bit sum, but the 165-bit magnitude registered at P2 leaves out
  the top bits, which add 7 * 2^165 (2 modulo 3), so the normalization check
  fails in P3, a cycle later.

Forced faults
~~~~~~~~~~~~~

The product resolve, the alignment shifters, the adders, the DP normalizing
shifter and both rounders are combinational, and a wrong value out of one of
them nearly always fails a later residue check as well, so a flip sweep cannot
show that the step's own check works. After the flip sweep both cell
testbenches therefore force one bit of a wire inside each of these steps on the
real RTL. The forced value is the wire's value at the falling edge with one bit
inverted, held until the next falling edge, so the step's registers load it
once (the rounding checks see it in the same cycle). The check of that step
must flag every forced row. Rows and bits are drawn at random, and the rounding
points take rows with a finite normal result, because only those reach the
packed word. The phase is part of every run, sampled or not. ``+force_rows``
sets the rows per point (16 by default), and a run with none fails.

====  ==========================================================  ====  ================================================
Cell  Forced wire                                                 Step  Must be flagged by
====  ==========================================================  ====  ================================================
LP    ``u_align.aln_prod_p0``, slice 0                            P0    ``cell_chk_p1`` type 7, resolve
LP    ``u_align.aln_term_p1``                                     P1    ``cell_chk_p2`` type 7, term residue
LP    ``u_add.add_mag_p2``                                        P2    ``cell_chk_p3`` type 8
LP    ``u_round.rnd_packed_p3``                                   P3    ``cell_chk_p3`` type 9
DP    ``u_align.aln_addend_p0``                                   P0    ``cell_chk_p1`` type 7
DP    ``u_add.add_mag_full_p1``, bits 0 to 164                    P1    ``cell_chk_p2`` type 8
DP    ``u_norm.nrm_left_p2`` or ``nrm_right_p2``, as selected     P2    ``cell_chk_p3`` type 9, significand residue
DP    ``u_round.rnd_rounded_p3``                                  P3    ``cell_chk_p3`` type 9, magnitude residue
====  ==========================================================  ====  ================================================

Gate-level checks
-----------------

``make gate-reset`` simulates the synthesis netlist of the ``ctl`` part (LP, 16
lanes, from ``make synth-ctl``) in Icarus with the platform's RVT cell models
and the macro models of ``syn/models``. It leaves every register unknown, holds
``rst_n`` low for 8 cycles with every input idle and known, and checks every
output of ``erm_ctl`` for 32 cycles after ``rst_n_sync`` rises, after comparing
the netlist's output ports with the testbench's list. Every output must be
known in every checked cycle, except the data outputs, which come from
registers and RAMs without reset and must be known only with their valid:
``m_r_tdata`` with ``m_r_tvalid``, ``sbuf_bwr_data`` and ``sbuf_bwr_par`` with
``sbuf_bwr_valid``, and ``sbuf_a_row``, ``sbuf_apar_row``, ``sbuf_c_row`` and
``sbuf_cpar_row`` with ``seq_sb[0]`` (row valid).

``make gate-ctl`` runs the DP control part's netlist (VARIANT 1, LANES 4)
beside the RTL ``erm_ctl`` in the DP top-level testbench
(``dv/gate/erm_gate_lockstep.sv``) with the same inputs. The control outputs
must match in every cycle, and a data word whenever its valid is set. The A row
is compared at M0 and the C row at P0, in the cycle stage 0 reads them. Two
assertions keep this compare honest: stage 0 never has ``stg_valid_p0`` high in
a cycle that is not compared, and every row it reads comes from a written hold
RAM word or is the zero row of a C = 0 instruction. The test is ``dp_directed``
(``GATE_TEST``). Verilator does not read the UDP tables of the platform's cell
models, so Yosys models the cells from their Liberty functions. ``make
gate-ctl-lp`` does the same with the LP netlist in ``bf16_directed``
(``GATE_TEST_LP``). The lockstep is built with the flags of the top-level
tests, and in addition the width and port connection warnings (``WIDTHEXPAND``,
``WIDTHTRUNC``, ``PINMISSING`` and ``IMPLICIT``) are errors, so a netlist port
whose width differs from the lockstep's wire, or a port left unconnected,
fails the build. The waivers for the generated cell models and for warnings
of the top-level testbench itself are given by rule and file in
``dv/gate/erm_gate_lockstep.vlt``, each with its reason. The compare starts
at the first clock edge with ``rst_n`` low, because in Verilator a
synchronized reset that starts low has no falling edge. The run prints how many rows, beats and held B writes it compared and
fails if any of these is zero. A netlist older than the shared definitions,
the config or the SDC is synthesized again first.

``make gate-rows`` (DP, 4 lanes) and ``make gate-rows-lp`` (LP, 16 lanes) run
the netlist beside the RTL ``erm_ctl`` in Icarus without the stage array
(``dv/gate/tb_gate_rows.v``), over one instruction with C and one with C = 0.
The A rows at M0 and the C rows at P0 must be equal with ``===`` and fully
known, and the rows of the C = 0 instruction zero. Icarus starts every register
at X, so these checks find a row that was never loaded, which the Verilator
lockstep could miss.

Scope limits
------------

No test or proof covers these cases.

* LP formats other than BF16 in the protocol-error, register and review tests
  and in ``fault_double`` and ``fault_hold``, which run BF16 vectors only. Of
  the reset tests, ``bt_reset`` runs every LP format.
* Reset while ``irq`` is high.
* The drain's bounded wait and its type 16 log at the top level, because no
  single flip at the top can lose a row copy (``unit-drain_wait`` only).
* Combinational faults in the campaigns, and two flips in one cycle.
* The result FIFO's read parity in a campaign, because the short workload
  keeps the FIFO nearly empty (``review_fifo`` and ``review_fifo_live`` test
  that parity directly).
