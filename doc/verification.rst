Ermine-DPAS verification
========================

Every expected result comes from the Python reference model in ``dv/model``.
The top-level testbench drives ``erm_dpas`` through its ports only, replays a
vector file written by the model and compares every result beat bit for bit,
and its receiver model checks the parity of every beat as a real writeback
would. Unit testbenches take each control unit and each lane cell alone and
flip every register. SymbiYosys proves the multipliers, the operand port, the
drain, the sequencer and the symmetry of the array, and a fault campaign
measures how many register flips are caught before writeback. The bound
checkers of ``rtl/sva`` are compiled into every simulation, so a failing
assertion ends the run.

The rules the tests rely on (cycle numbering, sideband layout, arithmetic,
check points, replay and poison, the drain's wait) are in the design document,
"Ermine-DPAS design", and the ports, registers and register outcomes in the
interface document, "Ermine-DPAS interface". What has been run, with its
figures and the make target of each, is in the README's "Measured results"
table, and open items are in its "Known issues".

The replay limit is 48 cycles with the result port ready, counted from the
cycle the first check record fires (the cycle before the restart for an issue
history error) to the cycle the replayed beat is taken.

Reference model
---------------

``erm_model.py`` is a transaction model of the block over the arithmetic of
``erm_fp.py``, and ``erm_gen.py`` writes the vector files from it. ``make
model-check`` runs ``check_model.py``, which checks the model on fixed seeds
against arithmetic of its own, and a group with a failure or with no check
fails. It compares E4M3 and E5M2 products over every operand pair, BF16 and
FP16 products over 200,000 random pairs, the edge codes and every denormal
(operands decoded with ml_dtypes), INT8 chains with NumPy int32, single
addends, exact sums and DP chains with SoftFloat, framing and TUSER on
hand-built streams, and directed and cell cases with results worked by hand.
Every stage result of the LP top-level vector sets is checked in exact
rational arithmetic with the 48-bit window, and every row of the DP sets with
SoftFloat and our own flush rule.

Every row of the cell vector sets is checked too, and the BF16 and mixed sets
must reach every corner bin of their formats at least five times: zero, kept
and flushed denormal, infinity, quiet and signaling NaN inputs, infinity times
zero, exact cancellation, overflow, denormal and flushed results, a gap beyond
the window, a sticky-only addend, a negative zero result and correct rounding,
and for INT8 the extremes and the INT32 wrap. Overflow is not required of FP16,
E4M3 and E5M2, nor infinity times zero of E4M3, which has no infinity.

Running the tests
-----------------

``make test`` runs every test in one make graph. Each test has a result target
``build/results/<test>.status`` that depends on its binary and inputs
(``TEST_NEEDS_<test>``), logs to ``build/results/<test>.log`` and prints
``PASS`` or ``FAIL`` with the run time. Each top-level binary is built once,
and a test whose binary failed to build counts as failed ("not run"). Tests
listed in ``dv/known_failures.txt`` are reported but do not fail the target,
and the summary ends with ``test: N passed, N failed``. ``TEST_JOBS`` is the
smaller of ``JOBS`` and one job per 3 GB of memory, to leave room for the LP
Verilator step.

``make ci`` runs the two top-level binaries, the tests, lint, elaboration, the
proofs and the mutants in one graph with ``-k``, reads coverage when the test
runs are done, prints the test summary last, and fails if any part fails. The
elaboration waits for both Verilator steps and the Verilator lint for both
binaries, because each reads the whole LP build in several GB. The proofs and
mutants run under ``nice -n 10`` to give way to the builds and tests, and the
mutants start ``MUT_JOBS`` builds outside the job server. The LP chain (flop
list, Verilator step, C++ compile and campaign) is the longest, so in ``make
ci`` it runs at ``nice -n -5`` when run as root, its C++ compile runs
``JOBS`` jobs of its own instead of waiting for job server slots, and the test
results start with the longest runs (``TEST_FIRST``, which must be kept by
hand when a long test is added). Both Verilator steps write their C++ in
``JOBS`` threads (``--verilate-jobs``), which gives the same files as one
thread. ``.ci/run`` installs
the tools, fails if an EDA tool that ``make ci`` calls is missing from the
PATH, and calls ``make ci``.

=============================  =============================================================================
Target                         Runs
=============================  =============================================================================
``make test``                  ``model-check``, every unit test and top-level test, the short campaigns
``make ci``                    The above with lint, elaboration, the proofs, the mutants and coverage
``make soak``                  Full sweeps of ``cell_lp``, ``cell_dp``, ``mul_lp`` and ``mul_dp``
``make faults``                Full fault campaigns of both builds
``make formal``                Every proof, the symmetry proofs included
``make coverage``              Coverage report from the runs of ``make test``
``make mutants``               Mutation campaign
``make probes``                Check-point probes
``make gate-reset``            Reset of the control part netlist from an unknown state
``make gate-ctl``              DP control part netlist beside its RTL at the top level (``gate-ctl-lp`` for LP)
``make gate-rows``             Stage 0 rows of the control netlist beside its RTL in Icarus (``gate-rows-lp``)
``make lint``, ``make elab``   Lint of both builds, elaboration checks
=============================  =============================================================================

Top-level testbench
-------------------

One testbench in ``dv/tb`` serves both builds. Its top, ``erm_tb_top``, passes
``VARIANT`` and ``LANES`` to the block and the fault injector
(``erm_tb_fault.sv``), and holds the port feeders (``erm_tb_feeder.sv``), the
result sink (``erm_tb_sink.sv``), the scoreboard (``erm_tb_scoreboard.sv``),
an APB4 requester that checks ``PSLVERR`` and zero wait states
(``erm_tb_apb.sv``) and the watchdog. The vector reader is in
``erm_tb_pkg.sv`` and the review tests in ``erm_tb_review.svh``. The LP tests
share one Verilator binary and the DP tests (``dp_*``) another, and differ only
in plusargs and vector file.

The four feeders run independently in their own port's file order, and an
operand port can run ahead of the command port as an execution unit may. A
feeder holds TVALID and the beat until TREADY and inserts a gap cycle with the
probability ``+stall``, and the sink drops TREADY with the probability
``+rstall``. Each port has its own xorshift generator seeded from ``+seed``, so
one port's stalls do not shift another's. An idle feeder inverts its data and
TID every cycle to expose a beat taken without TVALID.

The scoreboard compares the 512 data bits, TUSER bits 15:0 and TLAST of every
beat taken in command order, and data above the last lane must be zero. The
sink checks every beat taken as the receiver must (interface document, section
"Result TUSER"): ``upar`` against the parity of TUSER bits 15:0 and TLAST, and
each ``dpar`` bit against its data byte. A run ends with a summary of beat,
cover and error counts and a last line of ``TEST PASSED`` or ``TEST FAILED``. A
missing or malformed vector file, an unknown mode and the watchdog fail the
test. The watchdog fires when no beat is taken for ``+idlecycles`` cycles while
beats are outstanding, and when the run passes ``+maxcycles``.

==========================  ===================  ==========================================================
Plusarg                     Default              Meaning
==========================  ===================  ==========================================================
``+vec=<path>``             none                 Vector file
``+mode=<name>``            ``stream``           ``stream``, ``proto``, ``reset``, ``apb``, ``rate``,
                                                 ``fault``, ``review`` or ``campaign``
``+seed=<n>``               1                    Seed of the stall generators
``+stall``, ``+rstall``     0, 0                 Percent of gap cycles on each input port and of TREADY
                                                 low on the result port
``+idlecycles``,            4,000, 2,000,000     Watchdog, cycles without a beat and cycles of the run
``+maxcycles``
``+reset1``, ``+reset2``    a third, two thirds  Reset points of the reset test, in completed instructions
``+instrs=<n>``             6                    Instructions of the register test
``+fault=<name>``           ``transient``        ``transient``, ``double``, ``hold``, ``cell`` or
                                                 ``cell_double``
``+review=<name>``          none                 Review test
``+passes=<n>``             1                    Replays of the vector file
``+gapmin``, ``+gapmax``    100, 300             Fewest and most cycles between two faults
==========================  ===================  ==========================================================

``make top-build-lp`` and ``make top-build-dp`` build
``$(BUILD)/top/obj/erm_tb_top`` and ``$(BUILD)/top_dp/obj/erm_tb_top`` (with
``-GVARIANT=1 -GLANES=4``). ``make top-run-<test>`` runs one test with
``+verilator+rand+reset+2`` in ``$(BUILD)/top/<test>/`` or
``$(BUILD)/top_dp/<test>/``, keeps ``run.log`` there, and fails unless the run
exits with status 0 and its last testbench line is ``TEST PASSED``.

Vector files
~~~~~~~~~~~~

``erm_gen.py top`` writes one text file per vector set to
``<build>/vectors/<name>.vec``, with fields separated by white space, hex
without ``0x`` and ``#`` starting a comment line.

============================  ==========================================================================
Line                          Fields
============================  ==========================================================================
``T <name>``                  Test name, the first line
``I <cmd>``                   16 hex digits, starts an instruction block
``A <tlast> <tid> <data>``    One A beat, 64 (LP) or 128 (DP) hex digits
``B <tlast> <tid> <data>``    One B beat, 128 hex digits
``C <tlast> <tid> <data>``    One C beat, 128 (LP) or 64 (DP) hex digits
``R <tlast> <tuser> <data>``  One expected result beat, TUSER bits 15:0 in 4 hex digits, 128 of data
============================  ==========================================================================

Malformed packets are simply the beats listed, and a C packet sent with a
``c_zero`` command is listed in that command's block. Expected beats are
exact. A poisoned beat has zero data and TUSER ``poison`` set, keeps its row
and tag, and its row's flags are not accumulated. Before a run the testbench
frames each operand stream itself (interface document, section "Operand flow
and ordering") to work out the ``PROTO_STATUS`` the block must end with, which
also catches a packet that no instruction would take.

Top-level tests
---------------

Every LP test except ``review_fifo`` has a DP twin on binary64 and binary32
vectors, named with the prefix ``dp_``. The DP fault tests replay their
vectors six times (cell tests twelve), because ``dp_random`` has fewer rows.

=================  ====================================  =====================================================
Test (LP)          Mode, vectors, stalls                 Stimulus
=================  ====================================  =====================================================
``bf16_directed``  ``stream``, ``bf16_directed``, 10%    ``dv/tests/cases/bf16_directed.txt``: infinity
                                                         times zero, cancellation, denormals with both flush
                                                         modes, overflow, NaNs and the sign of zero
``bf16_random``    ``stream``, ``bf16_random``, 10%      BF16 instructions of 1 to 8 rows, some with C = 0
``fmt_random``     ``stream``, ``fmt_random``, 10%       BF16, FP16, E4M3, E5M2 and INT8 with random modes
``bf16_stall``     ``stream``, ``bf16_stall``, 30%       Back-pressure on every port at once
``proto_errors``   ``proto``, ``proto_errors``, 10%      Illegal commands, short and long packets on every
                                                         port, strays with a wrong TID, C packets sent with
                                                         ``c_zero`` commands
``reset_mid``      ``reset``, ``reset_traffic``, 10%     Two resets in traffic, then the resend
``apb``            ``apb``, ``bf16_directed`` (6)        Registers, unmapped accesses, interrupt, counters,
                                                         ``CTRL.enable``
``rate``           ``rate``, ``rate``, none              1,000 back-to-back repeat-8 BF16 instructions
``fault_*``        ``fault``, ``bf16_random`` four       See "Fault tests"
                   times (cell tests ``fmt_random``
                   eight times), port ready
``review_*``       ``review``, ``bf16_random`` or        See "Review tests"
                   ``review_fifo``
=================  ====================================  =====================================================

``dp_directed`` (``dv/tests/cases/dp_directed.txt``) adds the overflow and
underflow thresholds of both formats, binary32 with junk in the high halves,
and products far below the denormal range with a zero partial
(``dp_far_below_grid``). Random DP operands come from one of three exponent
windows per instruction, to keep a chain of eight FMAs interesting: most near
1, a fifth with products near the bottom of the normal range and a fifth near
overflow. A few values are zeros and denormals, a quarter of the instructions
also draw infinities, NaNs and the largest value, and the high half of every
binary32 operand is random. The corner cases of the requirements are placed as
follows.

=====================================  ===========================================================================
Corner case                            Instructions (LP, DP)
=====================================  ===========================================================================
Infinity times zero inside one dword   ``inf_times_zero``, ``inf_times_flushed_zero``, ``dp_inf_times_zero``,
                                       ``dp_inf_times_flushed_zero``
Total cancellation across one stage    ``cancel_products``, ``cancel_products_czero``, ``dp_cancel_exact``,
                                       ``dp_cancel_across_stages``
Denormal results under flush mode      ``denormal_out_flush``, ``denormal_rounding_flush``,
                                       ``dp_denormal_out_flush``, ``dp_denormal_out_flush_to_normal``,
                                       ``dp_fp32_denormal_modes``
A second fault during a replay         ``fault_double``, ``dp_fault_double``
Reset with every port stalled          ``reset_mid``, ``dp_reset_mid``
=====================================  ===========================================================================

Checks of the traffic tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream, proto, reset and rate modes compare every result beat, wait 64
cycles after the traffic for stray beats and read the registers. ``STATUS``
must read 0x1, ``CNT_RETIRED`` the instructions since the last reset,
``FLAGS`` the OR of the flags of every TLAST beat since then, and
``PROTO_STATUS`` the worked-out value (zero for clean tests).
``INT_STATUS.proto`` must be set exactly when ``PROTO_STATUS`` is non-zero,
and ``ERRLOG0``, ``CNT_CORR`` and ``CNT_UNCORR`` must read 0.

In every test the sink also requires ``m_r_tuser`` and ``m_r_tlast`` at zero
from each reset to the first beat with ``m_r_tvalid`` high (interface
document, section "Clock and reset"), so a register without reset shows up
under ``+verilator+rand+reset+2``, and a stalled beat must not change. Its
three counts (``reset_value_errors``, ``parity_errors``, ``changed_beats``)
each fail the run unless the test clears ``parity_fatal``. Only the fault
campaign and ``review_out_last`` clear it, because there a flip of the output
register must show up this way.

In ``proto`` mode the stimulus is checked first. Its ``PROTO_STATUS`` must
include ``illegal``, ``a_short``, ``a_long``, ``b_short``, ``b_long``,
``c_short``, ``c_long``, ``c_stray`` and the stray bit of A or B, or the test
fails because it would not cover what it claims. At the end ``PROTO_STATUS``
must equal the worked-out value bit for bit, and at least one poisoned beat
must have been seen.

Reset in traffic
~~~~~~~~~~~~~~~~

At each reset point the test looks for a moment when every port is stalled in
the middle of an instruction: a command waits for ``s_cmd_ready``, the A, B
and C packets are open, and an instruction's result beats are cut in two.
After 400 cycles it drops the waiting command, after 800 it settles for one
open operand packet and cut results, and after 1,200 for one open operand
packet. Every feeder and the sink then stop for four cycles, and ``rst_n`` is
driven low for six cycles at a falling edge, at every second reset (the first
included) in the access phase of an APB write of 0x7 to ``INT_ENABLE``. One
reset must find all three operand packets open and one every port stalled.

Every ready output, ``m_r_tvalid`` and ``irq`` must be low just after
``rst_n`` falls, at every falling edge while it is low, and between the first
and second rising edges after it. The first cycle out of reset is the one
after the third edge (interface document, section "Clock and reset"). Every
ready output must still be low in the cycle before it, the command must be
taken in exactly that cycle, and the APB access must complete there with no
wait state. After a cut write ``ID`` must read 0x44504153 and ``INT_ENABLE``
0, and after the other resets a first-cycle write of 0x5 to ``INT_ENABLE``
must read back. The A and B beats, and C when the command has it, must be
taken within 16 cycles. Every instruction whose TLAST beat was not taken is
then resent from the start, and the scoreboard rewinds to its first row.

Registers and rate
~~~~~~~~~~~~~~~~~~

The ``apb`` test runs these steps in order.

1. Every register reads its reset value, ``CONFIG`` reads 0x0A081000 (LP) or
   0x0A080401 (DP), and ``irq`` is low.
2. ``INT_ENABLE`` and ``CTRL`` written with all ones, single fields and zero
   read back with reserved bits as zero. A write with ``PSTRB`` = 0 and
   ``PPROT`` = 7 still takes effect.
3. Writes to the read-only registers change nothing, and ones written to each
   clearable register at zero leave it at zero.
4. Reads and writes of 13 unmapped addresses (gaps, aliases above 0x0FF, a
   misaligned address) complete with ``PSLVERR``, reads return zero, and
   ``INT_ENABLE`` and ``CTRL`` are unchanged.
5. With ``CTRL.enable`` clear no command or operand beat is taken for 32
   cycles and ``STATUS`` stays idle. Once it is set, ``STATUS.idle`` is low
   while results are outstanding.
6. After six instructions ``CNT_RETIRED`` and ``FLAGS`` match the vectors,
   ``FLAGS`` clears on W1C, and every counter reads zero after any write.
7. An illegal command (reserved bit 7, two rows, C = 0, tag 0xA5) with its A
   and B packets returns two poisoned beats, sets ``PROTO_STATUS.illegal`` and
   ``INT_STATUS.proto``, and retires. ``irq`` follows ``INT_STATUS &
   INT_ENABLE`` over four enable settings within two cycles of the end of a
   register write, and drops once both status registers are cleared.

The ``rate`` test forces both stall plusargs to zero, fails on any gap or
result stall, and needs at least 1,000 instructions, all BF16 with M = 8. The
span runs from the cycle of the first command handshake to the cycle of the
last result beat, both included, and::

    rate = rows * 16 * 8 * 2 / (256 * span)

with rows the number of result beats. It prints ``MAC rate: X% of peak (256
MACs/cycle)`` and fails below 97.0%. ``dp_rate`` runs 1,000 binary64
instructions of M = 8, counts rows over span (a row per cycle is 32 FMAs),
prints ``FMA rate: X% of peak (32 FMAs/cycle)`` and fails below 97.0%.

Cover points
~~~~~~~~~~~~

Every run prints the testbench's own cover counts: back-pressure cycles of each
port, result stalls, TLAST and poisoned beats, beats with each flag and of each
row index, and for the reset test the resets with an open packet on each port,
with a cut result instruction, a waiting command, a waiting result beat and
every port stalled. The review tests add counts of their own.
``dv/coverage/cover_points.txt`` gives the shape of every cover line, and every
count is required in both builds unless a ``zero`` line there gives the reason
it stays at zero.

Every ``cover property`` of the bound checkers must be hit in some run of
either build or of the unit tests. Many watch a check that only a flip sets
off and count because the covers run on around the flips (see "Fault tests").
Two have a test phase of their own, and one is waived.

- ``erm_seq_sva.c_restart_unissued``, a restart at the very slot and row that
  the issue pointer holds. It needs all ten slots issued, the pointer wrapped
  onto row 0 of the oldest slot, and that row failing. The ``wraprestart``
  phase of ``unit-seq`` issues ten one-row instructions with their operands in
  place and fails the first at the last step of stage 7, and its pointer
  reference must show the restart onto the wrapped pointer exactly once.
- ``erm_seq_sva.c_retire_realloc``, a retire with all ten slots in use and the
  freed slot allocated in the next cycle. The ``realloc`` phase of
  ``unit-seq`` keeps the table full with one-row commands and requires, at
  least 20 times, that a command queued before the retire of its slot's last
  owner is announced at most two cycles after that retire.
- ``erm_drain_sva.c_failed_dropped``, a live, unpoisoned row refused at
  acceptance because it failed, is waived with its reason in
  ``cover_points.txt``, and a hit fails the report. The checker kills or
  poisons a failed row's entry at the drain record's tap, before the
  acceptance tap, and the record and fail bits are voted, so the drop needs two
  upsets in one register or a checker fault. The drain's unit testbench, which
  models the checker, does not present it either.

Fault tests
-----------

The fault tests replay their vectors with the result port always ready and
flip one bit every 100 to 300 cycles in a register that holds a live row, by a
hierarchical write in the middle of a cycle that is read back. The injector
names the hit row from its own log of ``seq_iss_*`` and the cycle numbering of
the design document, and fails when the design's valid bit or sideband
disagrees. The expected beats stay the model's, except where a row must be
poisoned.

======================  ==========================================================================================
Test                    Flips and checks
======================  ==========================================================================================
``fault_transient``     A skew, sideband field, valid and slot bits, cell result, B bank in use, flags and failed
                        path. Every beat exact, restart at the hit row, ``CNT_CORR`` per fault,
                        ``INT_STATUS.corr``, replay within the limit.
``fault_double``        A first flip, then a second in the replay of the same instruction. Poisoned beats (zero
                        data, tag, row, flags of the rows before), ``ERRLOG0``, ``ERRLOG1``,
                        ``INT_STATUS.uncorr``, ``irq``, ``CNT_UNCORR``.
``fault_hold``          A or C hold RAM row, or held B entry, of a slot waiting to issue. Every row that reads it
                        is poisoned, later instructions are exact.
``fault_cell``          A register inside a lane cell. A detected flip is checked as in ``fault_transient``, an
                        undetected one must leave the beat exact.
``fault_cell_double``   A first flip of the ``fault_double`` rotation, then a cell flip in the replayed copy.
                        As ``fault_double``, with any of the types 6 to 9 in ``ERRLOG0`` and the flip's stage
                        and lane in ``ERRLOG1``.
======================  ==========================================================================================

In the DP build the injector uses the DP widths, B beat b written to stages 2b
and 2b+1, and P3 at step 6. The DP cell's result register is not named in the
injector, so the DP tests rotate over the six other live-row targets. A
sideband flip travels with its row copy, so the injector skips that copy for
the next target. A single-row second failure is aimed only at a row whose
removal leaves the vector flags known.

``dv/fault/erm_cell_targets.py`` sorts the flop list's registers of stage 0
lane 0 into the classes multiplier, aligner, adder and rounder by path and step
suffix into include files in ``$(BUILD)/top/cell`` (DP:
``$(BUILD)/top_dp/cell``), and stops the build when a class matches no register
or a step cannot be read from a name. A register ending in ``_p1`` is flipped
at X + 4s + P1 for stage s and the LP carry-save product (``slice_s_q``,
``slice_c_q``) at P0. The stage partial and its parity stay out of the classes,
because the stage partial target flips them. Each flip hits a random bit of a
register of the class in a random lane and stage, and the classes take turns. A
check record detects a cell flip only when it belongs to the flipped row copy.
A record of stage s at step k firing in cycle t belongs to the copy issued in
cycle t - (2 + 4s + k), a drain record to the copy issued 36 cycles earlier
(DP: 37), and the flipped copy's issue cycle and the one after it are accepted.
The double tests accept any residue type in the log, and type 4 with the next
stage in ``ERRLOG1`` for a register held at the stage output.

The bound checkers' assertions are off from each flip until 64 cycles after its
instruction has left, switched by ``$assertcontrol(4, 255, 5)`` (off, every
assertion type, assert and assume directives) and control 3. Verilator applies
this to the whole model and ignores a scope, but leaves the cover directives
running, and the covers count what the flips set off. ``$assertoff`` would stop
the covers too. For the same reason the scoped pause of ``a_cnt_corr_step`` in
``unit-apb_regs`` pauses every assertion of that testbench for two cycles.

Review tests
------------

The review tests aim at the design review cases and at register outcomes of the
interface document that ordinary traffic reaches only by chance. They run in
mode ``review`` with ``+review=<name>`` and take their widths from the top's
ports, and the same tasks serve the DP twins ``dp_review_*``.

=======================  ==========================================================================================
Test                     Stimulus and checks
=======================  ==========================================================================================
``review_stage7``        Flips in the step control of the last stage at P3 (its parity, a format or mode bit, its
                         valid). The first record is that stage's P3 record, and the replayed beat is exact
                         within the replay limit.
``review_preload``       Flips of the preload fields in the skew registers and of the bank tag a live row uses.
                         Every beat exact, every restart within the replay limit, at least one tag and one
                         preload flip replayed.
``review_slot_poison``   Short A packets and illegal commands, and an ISN flip of a clean row while a poisoned one
                         is in flight. The poisoned rows stay poisoned after the replay, at least once per kind.
``review_enable``        ``CTRL.enable`` cleared at random points. No command taken after the write's cycle, one
                         taken in that cycle at least once, no operand beat of an unaccepted command.
``review_regs``          Writes aimed at hardware updates and resets in APB phases, see below.
``review_fifo``          A FIFO data bit of a row with flags flipped while the port is held. The row leaves
                         poisoned, later rows have no flags, ``ERRLOG0`` holds type 13 with ``ERRLOG1`` stage 8.
``review_ctl_state``     Every bit of the voted control words of the sequencer and the drain flipped in one copy.
                         Every beat exact, ``CNT_CORR`` counts each flip, no log.
``review_out_last``      TLAST of the output register flipped while its beat waits on the held port, alternately
                         on a TLAST beat and a middle beat, 40 flips, see below.
``review_retire``        Every bit of the three voted copies that hold the retire valid, retire slot and
                         last-beat bit flipped once, see below.
``review_<class>``       One bit of a register of the class every 100 to 300 cycles, see "Control register flips".
=======================  ==========================================================================================

``review_regs`` holds the result port and lets beats go one at a time, so the
cycle of every handshake is known, aims each write at an update, and checks
afterwards that it landed there. Before and after mean one edge before and one
edge after.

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

In ``review_out_last`` the sink is held until a beat of the wanted kind is on
the port, the TLAST bit of the output register is flipped, and ``m_r_tlast``
must follow in the same cycle. The test finds the bit, which the flop list
does not name, by comparing the register with ``m_r_tuser`` 15:0 and
``m_r_tlast`` on every parked beat, and fails unless TLAST is alone or just
above or below the 16 TUSER bits. Two cycles later the port is let go a beat
at a time until the flipped beat is taken. That beat must fail the receiver's
parity check and change while stalled exactly once, and the scoreboard takes
it only when it matches its expected beat but for TLAST. The block logs and
counts nothing, the slot retires on the real TLAST beat, and every other beat
is exact.

The retire fields live in the drain's voted control words (design document,
section "Voted drain state"), whose bits the flop list does not tell apart, so
``review_retire`` flips every bit of ``drn_ctl_a_q`` to ``drn_ctl_c_q`` once.
Bit b of copy c is flipped with a TLAST beat parked when (b + c) mod 3 is 0,
with a middle beat parked at 1 and in free traffic at 2, so each bit meets
every case over its three copies. With a beat parked the feeders are held too,
and after 24 quiet cycles ``STATUS.slots`` must equal the testbench's count of
commands taken less TLAST beats taken (at most ten). The count is read before
and after the flip and after the parked beat is taken, so a slot freed early,
late or not at all fails. The port must not change for four cycles after the
flip, and ``CNT_CORR`` must then read exactly 1 with no log and no
uncorrected count. The run ends with every beat exact and the end registers of
a clean run.

Control register flips
~~~~~~~~~~~~~~~~~~~~~~

These tests flip control state that is protected by parity or voting.
``dv/tb/erm_ctl_targets.py`` sorts the flop list of a one-lane copy of the
block into classes by path and writes ``erm_tb_ctl_targets.svh``. A class that
matches no register still builds, and its test then fails at once. Each class
takes its first matching pattern, so ``retire_voted`` would take registers
named ``drn_ret*`` if the drain kept the fields apart, and takes the voted
words otherwise.

==================  ====================================================================  =============================
Class               Registers                                                             Flipped when
==================  ====================================================================  =============================
``slot_records``    ``u_ctl.u_seq`` command queue and slot records (``seq_cq_*``,         A row 0 issues
                    ``slt_rec_*``)
``drain_table``     ``u_ctl.u_drain.drn_slot_tab``                                        A row of the slot issues
``b_route``         ``u_ctl.u_stage_buf`` B write and B port control                      A B beat is taken, and in
                                                                                          turn a cycle without one
``framing``         Control registers of the three operand ports                          The port's packet is open
``rst_sync``        ``u_ctl.u_rst_sync``                                                  Any cycle
``checker``         ``u_ctl.u_chk``                                                       A row issues
``stage_failed``    ``g_stage[s].u_stage.stg_fail_m_q[k]``, ``stg_pass_m_q[k]``           A live row is at step k of s
``stage_records``   ``g_stage[s].u_stage.stg_rec_det_q``                                  A live row is at the tap
``output_last``     ``u_ctl.u_drain`` TLAST of the output register                        ``review_out_last`` only
``retire_voted``    ``u_ctl.u_drain`` voted retire valid, slot and last-beat bit          ``review_retire`` only
==================  ====================================================================  =============================

After a flip the test waits until every accepted instruction has left, and 16
cycles more, then reads the registers. The scoreboard accepts a poisoned beat
for any expected beat, and fewer flags on the later beats of the instruction,
because the rows a control flip poisons cannot be worked out in advance. A flip
must end logged (``ERRLOG0.valid`` and ``CNT_UNCORR`` non-zero, type 15 at
stage 9 for ``slot_records`` and ``drain_table``, never for ``rst_sync`` and
the stage classes), repaired (``CNT_CORR`` non-zero, no poisoned beat) or
without effect (no poisoned beat, not a stage class). A protocol error is
never allowed, and accepted instructions that do not leave within 3,000 cycles
fail as a hang. At the end ``STATUS`` must be idle, ``CNT_RETIRED`` must count
every instruction, ``PROTO_STATUS`` must be zero and ``FLAGS`` may hold no flag
beyond those of the vectors.

Unit tests
----------

Each unit testbench is ``dv/unit/<unit>/tb_<unit>.sv`` with its file list,
built and run by ``make unit-<unit>``. Flips go through the VPI library
``dv/fault/erm_flip.cpp``, on register lists from ``erm_flops.py``.

==============  ==================================================================================================
Unit            Stimulus and checks
==============  ==================================================================================================
``apb_regs``    Every register, counter, the error log and the interrupt of ``erm_apb_regs``
``seq``         ``erm_seq`` and ``erm_chk`` together, with records injected at chosen history taps. Phases
                ``random``, ``rate``, ``credits``, ``illegal``, ``cmdparity``, ``recflip``, ``disable``,
                ``histidle``, ``restart``, ``replayfail``, ``oldest``, ``pair``, ``allpoison``, ``backtoback``,
                ``lost``, ``histpar``, ``histpoison``, ``ctlflip``, ``chkflip``, ``histsweep``, ``randfault``,
                ``cmdflip``, ``wraprestart`` and ``realloc``. ``cmdflip`` flips each of the 64 command bits and
                the parity bit once in a queued command, and ``histsweep`` flips random history taps and bits in
                traffic with gaps and holds the replay to the limit.
``stage_buf``   ``erm_stage_buf`` and ``erm_bhold``. A beat is only taken while its own fill pointer is current.
                Every bit of every voted copy and of the reset chains flipped in traffic at least twice, with no
                change to any write, read or packet end and one ``sbuf_vote_fix`` pulse per voted-copy flip.
``drain``       ``erm_drain`` against its own model of the issue history, with arrival checks, drops, bypass,
                full FIFO, stalls and reset. Every bit of the voted control word flipped twice, every bit of
                every slot table entry flipped once and then with a second flip in the same entry, with no hang
                and no missing, extra or reordered beat.
``drain_wait``  Sequencer, checker, drain and registers as in ``erm_ctl``, the stage array a delay line. Phases
                ``orphan``, single faults at the last record tap and the acceptance tap (wait within 88
                cycles), ``orphan after replay``, ``lost row`` at 100% and 60% port ready, ``lost last row``,
                ``lost row at the end``, ``lost row 0 with every slot issued`` (given up, logged as type 16,
                the rows after it reissued) and ``port stall with every slot taken`` (ten six-row instructions
                taken whole and a 400-cycle port stall, no timeout). Every beat in order, and the log, counters
                and interrupt read over APB after each phase.
``cell_lp``     Rows with results from the model (random vectors, the corners of
                ``dv/unit/cell_lp/cell_corners.py``, directed cases), then random rows for silence of the
                checks and result parity. Every bit of every register flipped in each of the seven cycles of an
                isolated row for 18 rows, and a result-altering flip must be detected. Then the forced faults.
``cell_dp``     SoftFloat comparison on the directed corners and random vectors of ``gen_cell_dp.py``, then
                silent random operations. Every bit of every register flipped for seven operations. A
                result-altering flip no check catches fails unless waived in ``flip_waivers.txt``, and at
                least one flip must be caught by the adder's top bits. Then the forced faults.
``mul_lp``      All 2^24 operand pairs, every Booth digit pattern and random products with random enables
                against the integer product and its residue. Every flop bit flipped in M1 and P0 with four
                operand sets, and a changed product without an error bit fails.
``mul_dp``      Random products with the step enables toggling against a 128-bit product and its residue.
                Every register bit flipped for 18 operand sets, with the faulty value predicted from the
                testbench's own digits. An escape outside the classes of the design document fails.
``stage``       One DP ``erm_stage`` of 3 lanes at stage 5 driven from its ports, see below.
``sym``         Lane and row symmetry of the LP block, see "Symmetry".
==============  ==================================================================================================

In ``unit-stage`` the record tree has a padded leaf and the A slice is not the
first. ``gen_stage.py`` gives lane 0 the corners and SoftFloat reference of
``gen_cell_dp.py`` and the other lanes random B and C with the same A, over the
directed corners and 3,000 random rows (``+count``). The testbench puts faults
on the ports and predicts what the stage must do with them: sideband parity
(rows and bubbles), a wrong B tag or tag parity, A parity inside and outside
the stage's slice, B parity in the selected bank, partial and flags parity, and
the failed bit coming in. The other bank holds noise with random parity and
tag. Every cycle it compares the sideband, the A skew and the record of every
step (lowest lane, lowest type), and for every row the lane results and their
parity, the flags, the failed bit and the flags parity. The checkers of the
stage and the DP cell are compiled in, and a fault class never injected fails
the run. Nothing inside the stage is flipped, and the control parity check and
the cell's residue checks raise nothing here.

Sampled sweeps
~~~~~~~~~~~~~~

The sweeps of four unit tests are sized by plusargs. ``make test`` samples them
on a fixed seed and ``make soak`` runs them in full, every check made in both.
A sweep point (register, bit, cycle or operand set, and row) runs when a hash
of ``+sample_seed`` and its coordinates falls below ``+sample`` (per mille,
1000 by default), so ``+sample=1000`` is the full sweep and sampling draws
nothing from the testbench's random streams. Each register keeps one fixed
point per row to keep every register in, and the exhaustive pairs of ``mul_lp``
follow ``+sample`` too. A testbench requires every requested row or product to
be checked, a count above zero and a hold floor scaled with the product count,
and fails on a sweep with no flip or a ``+sample`` outside 1 to 1000
(``dv/unit/erm_sample.svh``). The seed is ``+sample_seed=1`` (``SAMPLE_SEED``),
the arguments are in ``dv/unit/unit.mk``, and the other units run in full in
both targets.

==============  =================================================  =================================================
Unit            ``make test`` (``UNIT_ARGS_<unit>``)               ``make soak`` (``SOAK_ARGS_<unit>``)
==============  =================================================  =================================================
``cell_lp``     ``+sample=100 +count=50000 +rand_ops=100000``      ``+sample=1000 +count=100000 +rand_ops=1000000``
``cell_dp``     ``+sample=250 +count=50000 +silent=100000``        ``+sample=1000 +count=200000 +silent=850000``
``mul_lp``      ``+sample=50 +products=100000``                    ``+sample=1000 +products=1000000``
``mul_dp``      ``+sample=100 +products=100000``                   ``+sample=1000 +products=1000000``
==============  =================================================  =================================================

Fault campaign
--------------

The campaign measures how many single-bit register flips are caught before
writeback. It runs in the top-level binary of each build with
``+mode=campaign`` (``dv/fault/erm_campaign.svh``).

``dv/fault/erm_flops.py`` lists every flop and memory word with Yosys
(``read_slang`` with the hierarchy kept, ``proc``), reading the lane cell once
on its own and the rest with the cell as a black box, and names paths as
Verilator does (``u_ctl.u_drain.drn_out_data``). ``dv/fault/erm_targets.py``
sorts the list with ``dv/fault/erm_classes.txt`` into the datapath and control
populations and into classes. Every register must match exactly one pattern
and every pattern of the build a register. A class is ``checked`` when a check
of the interface document covers it, and ``gap`` otherwise, with the reason.
``output_register`` is the result port register (``drn_out_*``, data, TUSER
and TLAST), where the block cannot see a flip, so it is detected only when the
beat fails the sink's parity check. The voted retire fields beside it belong to
``drain_voted``. In the voted classes (``seq_voted``, ``drain_voted``,
``chk_voted``, ``staging_control``, ``reset``) a flip must end as no effect.
``u_ctl.u_chk.sh_t``, a variable local to a clocked block, is in
``block_local`` and never flipped. ``dv/fault/erm_flip_targets.py`` writes the
flip task, and a path missing from the design fails the build. A flip is read
back one time unit later, and a bit that kept its value fails the trial.

Each datapath register has a window of the cycles after t0 in which a row is
in it, widened by one cycle on each side. Stage s starts at t0 + 2 + 4s, a
cell register named for a step holds the row in that step, history entry d
holds the row issued d cycles ago, and the drain follows the arrival at t0 +
34 + M_LAT. Hold RAMs, held B stores, banks, port slices and the result FIFO
are storage and have no window.

A trial resets the block, plays the first six instructions of ``fmt_random``
(LP) or ``dp_random`` (DP) with 10% operand stalls, and flips one bit, from the
control population in 20% of the trials. Three trials in four draw the bit
uniformly over the population and are the only ones in the population figures,
and every fourth draws a class first (``+classevery=4``). A register with a
window is flipped while a row copy is in it, any other at a cycle drawn over
the workload. In trials 2, 6, 10 and so on TREADY is low in half the cycles
(``+stallevery=4 +stallpct=50``), so rows wait in the result FIFO and on the
port, and the cycle is drawn over the stalled workload. These trials take
nothing from the random generator, and the ready trials flip the same bits at
the same cycles as a campaign without stalls. Trial 0 runs without a flip, once
ready and once stalled, and both must be exact. Every beat is compared with the
fault-free beat, the sink checks its parity, and ``CNT_CORR`` and
``CNT_UNCORR`` are read afterwards.

==============  ==========================================================================================
Outcome         Rule
==============  ==========================================================================================
No effect       Every beat exact and no restart
Corrected       Every beat exact after a restart (``chk_restart_valid``)
Poisoned        A beat has TUSER poison set, and every other beat is exact
Received        A beat fails the receiver's parity check, and no beat is wrong with good parity
Silent          A beat with wrong data, TUSER or TLAST, good parity and poison clear, a missing or extra
                beat, TVALID dropped without a handshake, or no beat for 400 cycles
==============  ==========================================================================================

A beat that changes while stalled is not silent, because the receiver takes
and checks a beat only at its handshake, and the trial's detail line counts
such beats. The sink's count of parity errors must equal the campaign's in
every trial. A flip is result-altering unless it had no effect, and detected
when it was corrected, poisoned or received. A population's figure is detected
over result-altering flips with its one-sided 95% Clopper-Pearson lower bound,
and the requirement is met when the datapath lower bound is at least 99%. The
replay limit holds in the ready trials only, and the worst latency of the
stalled trials is printed apart. With the port ready every beat passes the
FIFO on its bypass, so a FIFO flip in a ready trial has no effect.

``dv/fault/erm_report.py`` prints the counts of each population and class, the
figures, the miss list, the worst replay latency, the ready and stalled trials
of ``result_fifo`` and ``output_register`` with their share and outcomes, and
every output register flip that ended other than received or without effect.
It fails when the log is incomplete, a trial line cannot be parsed, the
fault-free trial is not exact, a trial ran with the wrong port setting, or a
flip is refused.

=========================  ===========================  =========================================================
Target                     Trials                       Fails when
=========================  ===========================  =========================================================
``make faults-short``      300 per build, seed 101      A silent flip lands in a checked class, an output register
                                                        flip is not received, a ready replay is over the limit or
                                                        has no latency, or no trial was corrected
``make faults``            3,000 per build, seed 202    As above, or the datapath lower bound is below 99%
``make fault-selftest``    Every bit of a small         A listed bit does not flip, a path or width differs from
                           design, by task and by VPI   the list, a flip is not seen, or a wrong target is accepted
=========================  ===========================  =========================================================

The short campaigns (``top-run-faults_short_lp``, ``top-run-faults_short_dp``)
are part of ``make test``, and ``make faults`` runs ``fault-full-lp`` and
``fault-full-dp``.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, and every task
must end in PASS. An undecided prove task fails, and a cover task fails on any
unreached cover, which also catches a vacuous assumption set. The Makefile
reads each task's ``status`` file. Depth is in cycles, and a bounded proof
holds from reset up to its depth only. The targets are ``make
formal-mul-<proof>`` (four LP multiplier proofs), ``make formal-mul8-<proof>``
(five DP ones), ``make formal-port``, ``make formal-drain``, ``make
formal-seq`` and ``make formal-sym``.

==============  ==============================================  ==============  ================  ===========================  ===========
Proof           Module and size                                 Depth           Engine            Abstracted                   Assumptions
==============  ==============================================  ==============  ================  ===========================  ===========
``booth_enc``   ``erm_booth_enc``, 5, 6, 8, 12 bits             1               smtbmc bitwuzla   Nothing                      None
``booth_pp``    ``erm_booth_pp``, 5, 6, 8 bits                  1               smtbmc bitwuzla   Digits free                  A1
``csa_tree``    ``erm_csa_tree``, LP row counts, 13 to 25 bits  1               smtbmc bitwuzla   Rows free                    None
``mul_slice``   ``erm_mul_slice``, 6 and 8 bits                 5, cover 6      smtbmc bitwuzla   Residue left out at 8 bits   None
``booth8_enc``  ``erm_booth8_enc``, 5, 6, 8, 12, 53 bits        1               smtbmc bitwuzla   Nothing                      None
``booth8_pp``   ``erm_booth8_pp``, 5, 6, 8 bits                 1               smtbmc bitwuzla   Digits free                  A2, A3
``csa_dp``      M2 tree (``erm_csa_tree``, 106 bits, 4 to 2     1               smtbmc bitwuzla   Rows free                    None
                rows) and a counter row (``erm_csa_32``) at
                full width, M1 tree (19 to 4 rows) at 2 and 3
                bits
``pair_dp``     Encoder, rows, both trees, wrap and mod-3       1               smtbmc bitwuzla   Registers of ``erm_mul_dp``  A3
                checks, 6 bits                                                                    left out, glue repeated
``mul_dp``      ``erm_mul_dp``, 53 bits                         2, cover 5      smtbmc bitwuzla   The rows' product            None
``port``        ``erm_stage_buf_port`` with framing, slice and  Unbounded,      abc pdr           Sequencer and source         A4 to A6
                votes, 16-bit beats                             cover 12
``drain``       ``erm_drain``, 1 lane of 8 bits, 3 slots and 4  9 to 12         abc bmc3          Sequencer and checker, ISN   A4, A7 to
                FIFO rows (small) or 10 and 64 (full)                                             0, parity from data          A11
``seq``         ``erm_seq`` with ``erm_seq_slots``, 3 slots     10 to 24        abc bmc3          Drain, staging, checker, no  A4, A12,
                (small) or 10 (full)                                                              restart                      A13
``sym``         Two copies of ``erm_dpas``, LP, 2 lanes, 1 or   30 (1 stage),   abc bmc3, covers  Lane cell replaced by a      S1 to S6
                2 stages, 3 slots, 8-row FIFO, 24-row hold      34 (2 stages)   smtbmc yices      fixed function in both
                RAMs                                                                              copies
==============  ==============================================  ==============  ================  ===========================  ===========

The DP multiplier's width is a localparam, so ``erm_mul_dp`` cannot be
elaborated narrower and is proved in steps: ``booth8_enc`` and ``booth8_pp``
the digits and rows, ``csa_dp`` the compressor trees, ``pair_dp`` the
carry-save result at 6 bits, and ``mul_dp`` the registers and checks at 53
bits. There the P0 pair must sum to the M2 rows modulo 2^106, the wrap must be
the carry out of s + c, the product residue must follow the operands through
M1, M2 and P0, and the parity and triple checks must stay silent. The M1
tree's proof does not finish in useful time from 4 bits up, so it is proved at
2 and 3 bits. It routes whole rows, so a dropped or doubled row shows at 2 bits
already, and every counter row is proved at 106 bits. The pair residue against
the 212-bit ``erm_mod3`` is left to the bound checker (``a_pair_res``).

The drain and sequencer proofs check order and content with a watched item. The
solver picks one accepted beat or command, the harness records its number and
contents, and when that number leaves it must carry the recorded row, slot, tag
and data. The choice is free, and the property therefore holds for every beat.
Together with the beat counts it shows that nothing is lost, duplicated or
reordered. The port proof compares every write with the beat taken in the cycle
before, against a reference framing that numbers the beats of each packet from
zero. With a pointer of three beats and tag 5, for example, a packet of tag 5
and five beats writes beats 0 to 2 to the pointer's slot, drops the other two
and ends with ``port_long``.

Each task's properties are also concurrent assertions (twins) in the bound
checkers, which the unit tests and both top-level builds check as well. The
table gives each task's depth and twins, in ``erm_stage_buf_sva`` for the port,
``erm_drain_sva`` for the drain and ``erm_seq_sva`` for the sequencer. The
tasks ``full_acc``, ``full_count``, ``full_own`` and ``full_order`` repeat the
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
``a_rows``, ``a_pair_offset``, ``a_rows_m1``, ``a_cut_m1``, ``a_pair_m2`` and
``a_wrap``), and the symmetry checker runs unchanged in ``unit-sym``. The order
and progress twins keep a reference pointer at the row after the last one
issued, or at the row of a checker restart, because the proof has no restarts,
and a restart clears the progress count.

The vote twins (``a_vote_agree``, ``a_vote_quiet``) assert that the copies
never disagree and no repair is made, so they hold only without an upset, and
they carry the disable of their checker. ``unit-stage_buf`` and the top-level
fault and review tests switch every checker off around their flips.
``unit-seq``, ``unit-drain`` and ``unit-drain_wait`` upset voted copies with
the checkers on and pass ``+erm_upsets`` (``dv/unit/unit.mk``), which switches
the vote twins alone off, while ``a_vote_fix_exact`` still checks that every
disagreement is repaired in the next cycle.

The drain and sequencer covers reach a full FIFO, a bypass after a taken beat,
a retire of the last slot, a slot wrap and a reallocation, and the port covers
a full eight-beat packet, a long and a stray packet and two kept beats in
consecutive cycles. The bound of 8 cycles in ``small_progress`` comes from the
segment spacing rule and is not shown to be tight. The port twins are checked
by hand with a planted fault on a copy of ``erm_stage_buf_frame.v``, built
with ``tb_stage_buf``, that writes the beats of a long packet past the beat
count. The run must fail on ``g_twin[2].a_twin_events``.

Assumptions
~~~~~~~~~~~

Every assumption on a unit's input is also asserted in the bound checker of the
module whose input it constrains, and covered there, so the simulations check
that the other units keep it. A1 to A3 constrain combinational units without a
clock, so they are asserted in the checker of the clocked module that contains
them.

========  ============================  ====================================  ============================
          Assumption                    Asserted                              Covered (task, checker)
========  ============================  ====================================  ============================
A1        A digit never selects both    ``erm_mul_lp_sva.a_digits``           ``booth_pp`` covers,
          one and two                                                         ``c_negative_zero``
A2        A digit selects at most one   ``erm_mul_dp_sva.a_digits_m1``,       ``booth8_pp`` covers,
          of 1, 2, 3 and 4 times y      ``a_digits_m0``                       ``c_three_row``,
                                                                              ``c_negative_zero``
A3        The triple input is 3y        ``erm_mul_dp_sva.a_y3_triple``        ``pair_dp`` cover,
                                                                              ``c_three_row``
A4        Reset is asserted in the      ``a_reset_first`` in                  Every cover task starts from
          first cycle only              ``erm_stage_buf_sva``,                it, ``c_reset_idle`` in the
                                        ``erm_drain_sva`` and                 same checkers
                                        ``erm_seq_sva``
A5        A valid fill pointer has 1    ``erm_stage_buf_sva.a_a_fill_legal``  ``port`` cover,
          to 8 beats                    and its B and C twins                 ``c_a_exact``
A6        The fill pointer does not     ``erm_stage_buf_sva.a_a_fill_held``   ``port`` cover,
          move while a packet is open   and twins, which hold from any beat   ``c_a_done_back_to_back``
                                        taken until done
A7        Allocation in slot order,     ``erm_drain_sva.a_alloc_order``       ``small_cover``,
          into a free slot                                                    ``c_alloc_last_free``
A8        An allocation has 1 to 8      ``erm_drain_sva.a_alloc_legal``       ``small_cover``,
          rows                                                                ``c_back_to_back``
A9        A credit take is 1 to 8 rows  ``erm_drain_sva.a_cred_take_legal``,  ``small_cover``,
          and no more than available    ``a_cred_take_covered``               ``c_cred_take_all``
A10, A11  The expected row is           ``erm_drain_sva.a_hacc_allocated``    ``small_cover``,
          presented only for an                                               ``c_hacc_last_credit``
          instruction allocated, not
          yet taken, and with credits
          outstanding
A12       Returned credits never        ``erm_seq_sva.a_cred_avail_bound``    ``small_cover``,
          exceed the 64 FIFO rows                                             ``c_cred_full``
A13       The drain retires only the    ``erm_seq_sva.a_retire_oldest``,      ``small_cover``,
          oldest slot, once all its     ``a_retire_issued``                   ``c_retire_realloc``
          rows have issued
S1        Reset in the first cycle      ``a_reset_first`` in the checkers of  Every ``sym`` cover task
          only                          A4 and in ``erm_apb_regs_sva``        starts from it,
                                                                              ``c_reset_idle``
S3        Operand packets are framed    ``erm_stage_buf_sva.g_twin[p]``       ``sym`` covers (a legal
          by the beat counts and        ``.a_sym_framed`` for A, B and C      two-row instruction with C),
          carry the command's tag       (p = 0 to 2)                          ``g_twin[p].c_sym_framed``
========  ============================  ====================================  ============================

The S3 assertion checks the rule through the port's own events. A packet
that ends without ``port_short``, ``port_long`` or ``port_stray`` must have
had exactly the pointer's beat count and the pointer's tag on its first beat,
so a run whose ``PROTO_STATUS`` reads zero at the end (every clean top-level
test checks this) kept S3 on every port. The proof gives every beat the tag,
while the port reads TID on the first beat only, so the assertion checks the
first beat.

The reset assertion ``a_reset_first`` checks that a module sees its reset low
at the first clock edge of a run, and it is never disabled. Every testbench
pulls reset low before that edge, so the assertion holds in every unit and
top-level test that compiles the checker. ``c_reset_idle`` covers the release
of reset with the module idle (no ready, write, valid or owned slot, and the
drain's credits at the 64 FIFO rows).

Inside ``erm_dpas`` the checkers see the output of ``erm_rst_sync``, which the
pin clears at once, so in the top-level runs and in ``unit-sym`` they check the
pin through the synchronizer. Its flops start from random values
(``+verilator+rand+reset+2``), so a run that never pulled the pin low would be
caught only when the vote of the three chains starts high. The proofs also
keep reset high after the first cycle. A reset in traffic is a scope limit of
the proofs and is left to ``top-run-reset_mid`` and ``top-run-dp_reset_mid``.

Some scope limits are not input rules and have no assertion. The drain proof
holds the ISN at zero and builds the arrival parity from the data with single
flip inputs. The sequencer proof builds commands with their reserved bits
clear, ties ``reg_enable`` high and never restarts. The symmetry proof's S2,
S4, S5 and S6 fix one short instruction, the operand bits and the start state.
The unit and top-level tests cover these cases.

Symmetry
~~~~~~~~

The symmetry proof (``dv/formal/sym``) runs two copies of ``erm_dpas`` side by
side from reset with 2 lanes and 1 stage (tasks ``column_*`` and ``row_*``) or
2 stages (``column2_*`` and ``row2_*``). Copy 2 gets the command, handshake
timing and A stream of copy 1, but with lanes 0 and 1 of every B beat and C
row exchanged (column tasks) or rows 0 and 1 of A and C exchanged (row tasks,
a two-row instruction). ``sym_check.sv`` compares the result streams cycle by
cycle, and stops the build on any TUSER layout but its own 81 bits. With two
stages the proof also takes in the A skew and sideband from stage 0 to stage
1, the partial sum and its parity between the stages, and B beats 0 and 1
loaded into the banks of their own stages.

=====================================  ==============================================================================
Property                               Rule
=====================================  ==============================================================================
Ready outputs and ``m_r_tvalid``       Equal in every cycle
TLAST, TUSER poison, row and tag       Equal on every beat
Data                                   Copy 2 is copy 1 with the two lanes (or rows r1 and r2) exchanged
Beat parity                            Each copy's ``dpar`` and ``upar`` match its own data and TUSER bits 15:0
TUSER flags                            Equal on beats before r1 and from r2 on (r1 < r2). On beats r1 to r2-1 copy 2
                                       holds every flag copy 1 had on beat r1-1 and no flag copy 1 lacks on beat r2.
=====================================  ==============================================================================

The flags rule follows from the flags of beat r being the OR over rows 0 to r.
In both copies the lane cell is replaced by ``erm_cell_lp_abs.sv``, with the
same name and ports, which computes ``C + (A ^ {B[15:0], B[31:16]}) +
controls`` and its byte parity with the real cell's timing, flags from the sum
and no check ever set. The cell's arithmetic is left to ``unit-cell_lp`` and
the multiplier proofs.

The APB inputs are not constrained. Both copies read the same free ``psel``,
``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb`` and ``pprot`` in every
cycle from reset, so the symmetry must hold under any register traffic, legal
APB or not. A write to CTRL that clears ``reg_enable`` holds the command back in
both copies alike. The read data, ``pready``, ``pslverr`` and ``irq`` are not
compared.

The covers reach the last beat of an instruction, of a legal unpoisoned two-row
instruction with C, of an instruction in a run with a completed write to CTRL,
and of a beat whose data differs between the copies. With
no stall a one-row instruction leaves its last beat in cycle 28 and a two-row
one in cycle 29 with one stage (32 and 33 with two), so the depths of 30 and
34 take in one whole instruction without stalls. An instruction slowed by
stalls may end past the depth and is checked only up to it. Because of S4 and
S6 a leak of never-written RAM or register contents into a result is not seen,
and because the cell never raises a check, replay, poison and the drain wait
are not exercised.

The two-stage tasks see faults that one stage cannot hold. This is checked by
hand with SymbiYosys on a copy of the RTL, outside ``make formal``. With bit 0
of lane 0's partial into stage 1 XORed with bit 0 of lane 1's,
``column2_prove`` must fail on the data rule.

``unit-sym`` (``dv/unit/sym``) runs the same checker as concurrent assertions
on three copies with their real cells (``LANES`` = 2, ``STAGES`` = 1 by
default). Copy 2 has the two lanes exchanged for the run and copy 3 a random
row pair of every instruction, over 300 random instructions of every LP format
with random stalls.

Symmetry assumptions
~~~~~~~~~~~~~~~~~~~~

The assumptions of the symmetry proof are all in ``fv_sym.sv``.

* S1. ``rst_n`` is low in the first cycle only.
* S2. One command is accepted. Its word is free except ``rep``, which is at
  most 1.
* S3. Operand packets are framed by the beat counts and carry the command's tag.
* S4. Operand bits outside the two lanes and the stages are zero, and inside
  them only bit 0 of every byte is free.
* S5. In the row tasks, rows 0 and 1 lie inside the instruction.
* S6. Registers and RAM rows without reset start at zero in both copies
  (``setundef -init -zero``), so the copies stay alike bit for bit.

S1 and S3 are asserted in the bound checkers (see "Assumptions"). S2, S4, S5
and S6 limit the proof's scope and have no assertion.

Coverage
--------

Coverage is counted by the builds and runs of ``make test``, with the flags of
``dv/coverage/coverage.mk`` added to every build and run, and each run leaves
``coverage.dat`` in its run folder. ``make coverage`` merges them per group
(unit tests, LP top level, DP top level) with ``verilator_coverage --write``,
writes annotated sources to ``$(BUILD)/coverage/annotate`` and the report to
``$(BUILD)/coverage/report.txt``, and the status to
``$(BUILD)/coverage/status``. The unit runs see the sampled sweeps.

We count line and branch points (``--coverage-line``) and ``cover property``
statements (``--coverage-user``). ``coverage.vlt`` switches line coverage off
for ``dv/`` and ``rtl/sva/``, so only ``rtl/*.v`` is measured. The LP top
level also reads ``coverage_top_lp.vlt``, which leaves ``erm_cell_lp.v`` and
every file below it uninstrumented (the shared ``erm_mod3.v``, ``erm_lzc.v``,
``erm_csa_tree.v`` and ``erm_csa_32.v`` included), because with 128
instrumented cells the Verilator step outgrows the build machine. Those files
are counted by ``unit-cell_lp``, ``unit-mul_lp`` and, for the shared ones, the
DP build, and the report marks them "LP top uninstrumented". Points of one
source location are added over instances and builds. Note that a continuous
assignment without ``?:`` has no point, so plain datapath logic is not
measured here.

The report ends with ``COVERAGE TARGET MISSED`` (exit status 1) when:

* any RTL file with points is under 90% of its lines or of its branches,
* a testbench cover count is zero in a build without a ``zero`` line giving the
  reason,
* a ``cover property`` was hit by no run of any group and has no reason.

It ends with ``COVERAGE FAILED`` (exit status 2), as a report that cannot be
made whole, when:

* a run of ``make test`` left no ``coverage.dat`` (a known failure is only
  reported), or its data is older than the run's binary,
* a line of a data file or a ``cover:`` line cannot be parsed, or a point has a
  kind or arm the report does not know,
* an RTL file was compiled into no run,
* an exclusion of ``dv/coverage/exclusions.txt`` names no RTL file, matches no
  point, or one of its points was hit,
* a waived count or a waived ``cover property`` was hit,
* a report section is empty, or the annotation fails.

``make ci`` fails on both, except that a missed target counts as a known
failure when ``coverage`` is listed in ``dv/known_failures.txt``. An exclusion
is ``file | region | reason``, with the region a line range, a ``/pattern/``
or ``function NAME``, and ``arm=else`` limits it to one arm. We exclude only
code that cannot run in simulation, such as a constant function that only a
localparam calls. ``make coverage-rank`` (``dv/coverage/rank.py``) ranks the
top-level runs by the points each adds to the unit runs.

Mutation campaign
-----------------

The unit tests are measured by planted one-line faults listed in
``dv/mutants/mutants.tsv``, applied to a copy of ``rtl/`` and ``dv/`` in the
build folder and never to the product. ``dv/mutants/draw.sh`` draws candidate
lines with ``shuf`` and a fixed seed, and ``dv/mutants/operators.py`` lists the
candidates and picks each line's operator from a hash of the seed, file and
line. A candidate is a logic line with at least one operator that applies.
Comments, declarations, port and parameter lists, instance headers, assertion
lines, reset branches, lines with tabs and named generate blocks are skipped.

==============  ================================================  ==============  ==================================================
Operator        Fault                                             Operator        Fault
==============  ================================================  ==============  ==================================================
``eq_ne``       Swap ``==`` and ``!=``                            ``drop_not``    Drop a ``~`` or ``!``
``and_or``      Swap ``&`` and ``|`` (``&&`` and ``||``)          ``const01``     Swap ``1'b0`` and ``1'b1``
``rel``         Swap ``<`` and ``<=`` (``>`` and ``>=``)          ``off_by_one``  Move an increment or constant by one
``invert``      Wrap a condition in ``!( )``                      ``bitsel``      A right-hand bit-select index becomes its neighbour
==============  ================================================  ==============  ==================================================

Each draw has a seed of its own, named in the header of ``mutants.tsv``, and
only adds rows. The rows cover the control and datapath files (15 lines each
in the seed ``ermine`` draw), the residue lines of the LP cell, the DP cell
files, 4 lines of ``erm_stage.v`` and 4 of ``erm_mul_dp.v``,
``erm_booth8_enc.v``, ``erm_booth8_pp.v`` and ``erm_fma_dp_add.v``.
``erm_dpas.v``, ``erm_ctl.v`` (wiring and instances only) and the RAM and
reset wrappers are not drawn. The ``ermine`` draw cannot be repeated from the
repository, because its script is not in it and the candidate rules differ.
The ``erm_stage.v`` rows run against ``unit-stage``, because the stage is
otherwise reached only by the top-level tests.

``make mutants`` (``dv/mutants/mutate.sh``) builds and runs an unchanged copy
of each unit test in use, then every row, ``MUT_JOBS`` at a time. A row's new
text goes on its line (or the nearest line with the old text) in a copy, which
is built at ``-O0`` and run with the sampled arguments of ``make test``, within
``MUT_BUILD_TIMEOUT`` and ``MUT_RUN_TIMEOUT``. ``make mutants-record`` also
writes the status column.

A mutant is killed when its test prints ``TEST FAILED`` or an assertion fails.
A build error, a time-out or a crash is no kill. The target fails when a killed
row is no longer killed, a row does not build or its line is gone, the
unchanged copy fails, or more mutants survive than are waived. At most two
rows may be waived, each with a reason in the table, and a waiver with an
``.eqy`` file is proved again on every run.

- m18 (``csa_depth + 2`` in ``erm_csa_tree.v``) adds levels that pass their
  rows through, and ``dv/mutants/m18.eqy`` proves ``erm_mul_slice`` with the LP
  parameters equal with and without it.
- m47 (``erm_fma_dp_norm.v``) replaces the saturated right shift of 255 by 0.
  The shift is reached (by the far-below cases of ``gen_cell_dp.py`` and
  ``dp_far_below_grid``), but both distances clear the product from the rounded
  result, the sticky bit and the residue (design document, section "DP residue
  checks"). This is argued and not proved.

To see that ``unit-stage`` catches the stage rows by its own checks and not
only through its bound checkers, ``make mutants MUT_ARGS="m50 m51 m52 m53"`` is
run by hand on a copy of the tree whose file list leaves the checkers out.

Check-point probes
------------------

A probe ties one check point of a lane cell off on a copy of ``rtl/`` and runs
the unit tests of ``make test`` against it. Some test must fail, or the tests
would pass just as well without that check. The probes cover every operand and
partial parity, every residue compare, every parity or duplicate compare of
the side registers and the flags parity of both cells, and run in ``make
probes``, outside ``make ci``. The top-level tests are not run on the copies,
because each copy would need a top-level build of its own.

``dv/probes/probes.txt`` has one row per check point with the file, the
detection term, its replacement and the tests to run. The replacement forces
the term to no error, by ``1'b0 &`` in front of it or by ``1'b0`` in place of
one term of an OR. Every probe runs its cell's unit test, and the multiplier
probes (``lp_mul_res``, ``lp_mul_code``, ``dp_triple``, ``dp_digit_par``,
``dp_row_par``, ``dp_mul_res``) run the multiplier's test first.
``dv/probes/run_probes.py`` builds each copy in ``build/probes/<name>/``
after an unchanged copy of each unit has passed, without coverage counters.

======  ================================================================  ================================================================
Step    LP                                                                DP
======  ================================================================  ================================================================
M0      A and B operand parity (``lp_apar``, ``lp_bpar``)                 A and B operand parity (``dp_apar``, ``dp_bpar``)
M1      Product side parity (``lp_side_m1``), special-value parity        B triple residue (``dp_triple``), product side parity
        (``lp_spec_m1``)                                                  (``dp_side_m1``), multiplier digit parity (``dp_digit_par``)
M2                                                                        Product side parity (``dp_side_m2``), multiplier row parity
                                                                          (``dp_row_par``)
P0      Partial parity (``lp_cpar``), multiplier residue (``lp_mul_res``  Partial parity (``dp_cpar``), multiplier residue
        and its code 3, ``lp_mul_code``), product side and special-value  (``dp_mul_res``), product side parity (``dp_side_p0``)
        parity (``lp_side_p0``, ``lp_spec_p0``)
P1      Product resolve residue (``lp_resolve``), alignment side parity   Alignment residue (``dp_aln_res``) and side parity
        (``lp_aln_par_p1``)                                               (``dp_aln_par``)
P2      Alignment term residue (``lp_aln_res``) and side parity           Adder residue (``dp_add_res``), top bits zero (``dp_add_top``),
        (``lp_aln_par_p2``)                                               sum sign copy compare (``dp_add_sign``), row summary parity
                                                                          (``dp_sum_par_p2``)
P3      Adder magnitude residue (``lp_add_res``) and side parity          Normalization residue (``dp_nrm_res``) and side parity
        (``lp_add_par``), normalization copy compare (``lp_add_copy``),   (``dp_nrm_par``), rounding residue (``dp_rnd_res``), row
        rounding residue (``lp_rnd_res``)                                 summary parity (``dp_sum_par_p3``)
Output  Flags parity (``lp_flags_par``)                                   Flags parity (``dp_flags_par``)
======  ================================================================  ================================================================

A probe is killed when its test prints ``TEST FAILED``, which includes a failed
assertion and the cycle watchdog. A build error, a crash or a time-out is no
kill. ``make probes`` fails on a probe that is not killed, unless its row gives
the reason why no single fault makes its check the only detector. Five rows
give one.

* ``lp_side_m1``, ``lp_spec_m1`` and ``dp_side_m2``. The parity bit is carried
  into the next register with the data, with no logic between, so the same
  parity check one step later sees the flip too, a cycle later.
* ``lp_mul_code``. One flip turns a residue of 1 or 2 into code 3, which
  ``erm_mod3_add`` reads as 0, so the pair compare of the same slice fires as
  well. Only a two-bit fault from 0 to 3 is seen by the code check alone.
* ``dp_add_top``. A flip that wraps the frame sum by 2^168 keeps the residue of
  the 168-bit sum, but the 165-bit magnitude registered at P2 leaves out the
  top bits, which add 7 * 2^165 (2 modulo 3), so the normalization check fails
  in P3, a cycle later.

Forced faults
~~~~~~~~~~~~~

The product resolve, the alignment shifters, the adders, the DP normalizing
shifter and both rounders are combinational, and a wrong value out of one of
them nearly always fails a later residue check too, because the residue beside
the data stays correct. A wrong LP alignment term also fails the adder's check
in P3, for example. A flip sweep then cannot show that the step's own check
works.

So both cell testbenches, after the flip sweep, force one bit of a wire inside
each of these steps on the real RTL. The forced value is the wire's value at
the falling edge with one bit inverted, held until the next falling edge, so
the step's registers load it once (the rounding checks see it in the same
cycle). The check of that step must flag every forced row. Rows and bits are
drawn at random, and the rounding points take rows with a finite normal
result, because only those reach the packed word. The phase is part of every
run, sampled or not. ``+force_rows`` sets the rows per point (16 by default),
and a run with none fails.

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

``make gate-reset`` simulates the ``ctl`` part's synthesis netlist (the one of
``make synth-ctl``) in Icarus with the platform's RVT cell models and the macro
models of ``syn/models`` (``dv/gate/tb_gate_reset.v``). It leaves every
register unknown, holds ``rst_n`` low for 8 cycles with every input idle and
known, and checks every output of ``erm_ctl`` for 32 cycles after
``rst_n_sync`` rises. The control outputs (every ready, ``m_r_tvalid``,
``m_r_tuser``, ``m_r_tlast``, ``prdata``, ``pready``, ``pslverr``, ``irq``,
``rst_n_sync``, ``sbuf_bwr_valid``, ``sbuf_bwr_slot``, ``sbuf_bwr_beat``,
``seq_sb``) must be known in every checked cycle. ``m_r_tuser`` and
``m_r_tlast`` count as control because the interface document (section "Clock
and reset") has them at zero out of reset. The data outputs come from registers
and RAMs without reset, which a valid row or beat always loads before use, so
they must be known only with their valid: ``m_r_tdata`` with ``m_r_tvalid``,
``sbuf_bwr_data`` and ``sbuf_bwr_par`` with ``sbuf_bwr_valid``, and
``sbuf_a_row``, ``sbuf_apar_row``, ``sbuf_c_row`` and ``sbuf_cpar_row`` with
``seq_sb[0]`` (row valid). The target first compares the netlist's output ports
with the testbench's list, and a new port cannot be left out.

``make gate-ctl`` synthesizes the control part of the DP build (VARIANT 1,
LANES 4) and places its netlist beside the RTL ``erm_ctl`` in the DP top-level
testbench (``dv/gate/erm_gate_lockstep.sv``), both with the same inputs in
every cycle. The control outputs must match in every cycle, and a data word
whenever its valid is set. The stage 0 rows are compared in the cycle stage 0
reads them: the A row at M0 (``seq_sb[0]``) and the C row at P0, M_LAT cycles
later (design document, section "Cycle numbering"). Before P0 the C register
still holds the previous row, or its power-up value before the first row,
which differs between the two copies and is never used. Two assertions keep
this compare honest: stage 0 never has ``stg_valid_p0`` high in a cycle that
is not compared, and every A or C row that the stage reads comes from a hold
RAM word that was written, or is the zero row of a C = 0 instruction. The test
is ``dp_directed`` by default (``GATE_TEST``). The platform's Verilog cell
models are UDP tables, which Verilator does not read, so Yosys models the
cells from their Liberty functions for this build. ``make gate-ctl-lp`` does
the same with the LP netlist at 16 lanes in ``bf16_directed``
(``GATE_TEST_LP``). Its Verilator step is as large as the LP top's.

``make gate-rows`` (DP, 4 lanes) and ``make gate-rows-lp`` (LP, 16 lanes) run
the netlist beside the RTL ``erm_ctl`` in Icarus with the platform's cell
models and without the stage array (``dv/gate/tb_gate_rows.v``), over one
instruction with C and one with C = 0. The A rows at M0 and the C rows at P0
must be equal with ``===`` and fully known, and the rows of the C = 0
instruction zero. Icarus starts every register at X, so these checks find a
row that was never loaded in the cycle the stage reads it, which the
Verilator lockstep, with its random start values, could miss.

Scope limits
------------

No test or proof covers these cases.

* Formats other than BF16 beyond ``fmt_random``.
* Reset while ``irq`` is high.
* The drain's bounded wait and its type 16 log at the top level, because no
  single flip at the top can lose a row copy (``unit-drain_wait`` only).
* Combinational faults in the campaigns, and two flips in one cycle.
* The result FIFO's read parity in a campaign. The short workload keeps the
  FIFO nearly empty, so a stalled FIFO flip can land in an unused word.
  ``review_fifo`` tests that parity directly.
* Proofs with restarts, with ``reg_enable`` low or with an upset, and the drain
  and sequencer beyond their bounded depths. The vote properties show only that
  the copies agree without an upset.
