Ermine-DPAS verification
========================

The top-level testbench drives ``erm_dpas`` through its ports only. Every
expected result comes from the reference model, which writes one vector file per
test, and the testbench replays the file's stimulus and compares every result
beat bit for bit. The receiver model in the testbench also checks the parity of
every beat, as a real writeback would. The bound checkers of ``rtl/sva`` are
compiled in, so a failing assertion ends the run. Unit testbenches take each
control unit and each lane cell alone and sweep flips through every register,
SymbiYosys proves the multipliers, the operand port, the drain and the
sequencer, and a fault campaign measures how many flips in the datapath are
caught before writeback.

The rules the tests rely on (cycle numbering, sideband layout, arithmetic,
check points, replay and poison rules, the drain's wait rule) are in the design
document, "Ermine-DPAS design". The ports, registers and register outcomes are
in the interface document, "Ermine-DPAS interface". Measured results are in the
README's results table, each with the make target that measures it.

Running the tests
-----------------

``make test`` runs every test as one make graph. The test binaries are
verilated first and their C++ is compiled by a make of our own (``VBUILD`` in
the Makefile), so the compiler jobs take their slots from the job server. Each
test has a result target ``build/results/<test>.status``, which depends on the
test's binary and inputs (``TEST_NEEDS_<test>``) and runs the test in a make of
its own, with its output in ``build/results/<test>.log`` and a ``PASS`` or
``FAIL`` line on the console. No test builds its own binary, so each top-level
binary is built once. A test whose binary failed to build has no ``.status``
file and is counted as failed ("not run"). Tests listed in
``dv/known_failures.txt`` are reported but do not fail the target, and the
summary ends with ``test: N passed, N failed``. The job count ``TEST_JOBS`` is
the smaller of ``JOBS`` and one job per 3 GB of memory, an estimate from the
peaks of the LP flop list and the LP Verilator step.

``make ci`` runs, in one graph with ``-k``, the two top-level binaries (named
first, because they are the longest chain), the mutants, the tests, lint,
elaboration and the proofs, then ``make coverage``, then the test summary, and
fails if any of them fails. Lint and elaboration wait for the top-level builds
there, because their front ends read the whole LP build. The mutants run as one
job of the graph but start ``MUT_JOBS`` builds outside the job server.
``.ci/run`` installs the compiler and tools, fails if an EDA tool that ``make
ci`` calls is missing from the PATH, and calls ``make ci``.

==============================  ==========================================================
Target                          Runs
==============================  ==========================================================
``make test``                   ``model-check``, every unit test and every top-level test,
                                including the short fault campaigns
``make ci``                     The above with lint, elaboration, the proofs, the mutants
                                and coverage
``make soak``                   Full sweeps of ``cell_lp``, ``cell_dp``, ``mul_lp`` and
                                ``mul_dp``
``make faults``                 Full fault campaigns of both builds
``make formal``                 Every proof, the symmetry proofs included
``make coverage``               Coverage report from the runs of ``make test``
``make mutants``                Mutation campaign
``make gate-reset``             Reset of the control part netlist from an unknown state
``make gate-ctl``               DP control part netlist beside its RTL at the top level
``make lint``, ``make elab``    Lint of both builds, elaboration checks
==============================  ==========================================================

Top-level testbench
-------------------

One testbench source serves both builds. Its top, ``erm_tb_top``, takes
``VARIANT`` and ``LANES``, passes them to the block and the fault injector, and
sizes the A and C ports from them. The LP tests share one Verilator binary, the
DP tests (named ``dp_*``) another, and the tests of a build differ only in
their plusargs and vector file. The testbench's main modes each run in a
process of their own.

================================  ===================================================
File                              Contents
================================  ===================================================
``dv/tb/erm_tb_pkg.sv``           Beat types and the vector file reader, which also
                                  works out the ``PROTO_STATUS`` a stimulus must set
``dv/tb/erm_tb_feeder.sv``        Source for one input port with random TVALID gaps
``dv/tb/erm_tb_sink.sv``          Result port sink with random TREADY, the AXI4-Stream
                                  hold checks and the receiver's parity check
``dv/tb/erm_tb_scoreboard.sv``     In-order comparison of every result beat
``dv/tb/erm_tb_apb.sv``           APB4 requester that checks ``PSLVERR`` and zero wait
                                  states
``dv/tb/erm_tb_fault.sv``         Fault injector, issue log and replay checks
``dv/tb/erm_tb_review.svh``       Review tests
``dv/tb/erm_tb_top.sv``           Clock, reset, the block, the modes and the watchdog
================================  ===================================================

The four feeders run independently. Each sends its own port's beats in file
order, so an operand port can run ahead of the command port, exactly as an
execution unit may. A feeder follows the AXI4-Stream rules (TVALID and the beat
hold until TREADY) and inserts a gap cycle with the probability ``+stall``. The
sink drops TREADY with the probability ``+rstall``. Every port has its own
xorshift generator seeded from ``+seed``, so a run is repeatable and one port's
stalls do not shift another's. While a feeder is idle it inverts its data and
TID every cycle, so a beat taken without TVALID does not go unnoticed.

The scoreboard holds the expected beats in command order. For each beat taken
it compares the 512 data bits, TUSER bits 15:0 and TLAST, and prints the first
eight mismatches with the instruction index, the row and up to four differing
lanes. Lanes are 32 bits in LP (lane l at bits ``32l+31:32l``) and 64 bits in
DP, and non-zero data above the last lane is reported.

The sink checks every beat taken as the receiver must (interface document,
section "Result TUSER"): ``upar`` against the parity of TUSER bits 15:0, and
each ``dpar`` bit against its data byte. A mismatch is an error of the run,
except in the fault campaign, where it is counted as the receiver's detection
of a flip (``parity_fatal`` low).

A run ends with a summary of beat counts, cover counts and error counts, and the
last line the testbench prints is ``TEST PASSED`` or ``TEST FAILED``. A
missing or malformed vector file, an unknown mode and a watchdog expiry fail the
test. The watchdog fails a run when no result beat is taken for ``+idlecycles``
cycles while beats are outstanding, and when the run passes ``+maxcycles``.

============================  ======================  ======================================
Plusarg                       Default                 Meaning
============================  ======================  ======================================
``+vec=<path>``               none                    Vector file
``+mode=<name>``              ``stream``              ``stream``, ``proto``, ``reset``,
                                                      ``apb``, ``rate``, ``fault``,
                                                      ``review`` or ``campaign``
``+seed=<n>``                 1                       Seed of the stall generators
``+stall=<percent>``          0                       Gap probability on each input port
``+rstall=<percent>``         0                       TREADY low on the result port
``+idlecycles=<n>``           4,000                   Watchdog, cycles without a beat
``+maxcycles=<n>``            2,000,000               Watchdog, cycles of the run
``+reset1=<n>``               a third of the          Reset points of the reset test, as
                              instructions            completed instructions
``+reset2=<n>``               two thirds
``+instrs=<n>``               6                       Instructions of the register test
``+fault=<name>``             ``transient``           ``transient``, ``double``, ``hold``,
                                                      ``cell`` or ``cell_double``
``+review=<name>``            none                    Review test
``+passes=<n>``               1                       Replays of the vector file
``+gapmin=<n>``               100                     Fewest cycles between two faults
``+gapmax=<n>``               300                     Most cycles between two faults
============================  ======================  ======================================

Vector files
~~~~~~~~~~~~

The reference model (``dv/model/erm_gen.py top``) writes one text file per
vector set to ``<build>/vectors/<name>.vec``. ``make model-check`` runs the
model's self-checks against independent arithmetic. Fields are separated by
white space, hex values are written without ``0x``, and a line that starts with
``#`` is a comment.

==============================  ==================================================
Line                            Fields
==============================  ==================================================
``T <name>``                    Test name, the first line
``I <cmd>``                     16 hex digits, starts an instruction block
``A <tlast> <tid> <data>``      One A beat, 64 (LP) or 128 (DP) hex digits
``B <tlast> <tid> <data>``      One B beat, 128 hex digits
``C <tlast> <tid> <data>``      One C beat, 128 (LP) or 64 (DP) hex digits
``R <tlast> <tuser> <data>``    One expected result beat, TUSER bits 15:0 in 4 hex
                                digits, 128 hex digits of data
==============================  ==================================================

Malformed packets (short, long and stray) are simply the beats listed, and a C
packet sent with a ``c_zero`` command is listed in that command's block.
Expected beats are exact. A poisoned beat has zero data and TUSER ``poison``
set, keeps its row and tag, and its row's flags are not accumulated. Before a
run the testbench frames each operand stream itself, following the interface
document, section "Operand flow and ordering", to work out the
``PROTO_STATUS`` value the block must end with. This also catches a vector file
with a packet that no instruction would take.

``make top-build-lp`` builds ``$(BUILD)/top/obj/erm_tb_top`` and ``make
top-build-dp`` builds ``$(BUILD)/top_dp/obj/erm_tb_top`` with
``-GVARIANT=1 -GLANES=4``. ``make top-run-<test>`` runs one test with
``+verilator+rand+reset+2`` in ``$(BUILD)/top/<test>/`` (LP) or
``$(BUILD)/top_dp/<test>/`` (DP), keeps ``run.log`` there, and fails unless the
run exits with status 0 and its last testbench line is ``TEST PASSED``.

Top-level tests
---------------

Every LP test except ``review_fifo`` has a DP twin on binary64 and binary32
vectors, named with the prefix ``dp_``. The DP fault tests replay their vectors six times (cell tests
twelve), because ``dp_random`` has fewer rows.

=================  =======================================  =======================================
Test (LP)          Mode, vectors, stalls                    Checks
=================  =======================================  =======================================
``bf16_directed``  ``stream``, ``bf16_directed``, 10%       Directed cases of
                                                            ``dv/tests/cases/bf16_directed.txt``:
                                                            infinity times zero, cancellation,
                                                            denormals with both flush modes,
                                                            overflow, NaNs and the sign of zero.
                                                            The DP twin ``dp_directed`` runs
                                                            ``dv/tests/cases/dp_directed.txt``,
                                                            which adds the overflow and underflow
                                                            thresholds of both formats, binary32
                                                            with junk in the high halves, and
                                                            products far below the denormal range
                                                            with a zero partial
                                                            (``dp_far_below_grid``).
``bf16_random``    ``stream``, ``bf16_random``, 10%         Random BF16 instructions of 1 to 8
                                                            rows, some with C = 0
``fmt_random``     ``stream``, ``fmt_random``, 10%          Random instructions over BF16, FP16,
                                                            E4M3, E5M2 and INT8 with random modes
``bf16_stall``     ``stream``, ``bf16_stall``, 30%          Heavy back-pressure on every port at
                                                            once
``proto_errors``   ``proto``, ``proto_errors``, 10%         Illegal commands, short and long
                                                            packets on every port, strays with a
                                                            wrong TID, C packets sent with
                                                            ``c_zero`` commands
``reset_mid``      ``reset``, ``reset_traffic``, 10%        Two resets in the middle of traffic,
                                                            then the resend
``apb``            ``apb``, first 6 instructions of         Registers, unmapped accesses,
                   ``bf16_directed``                        interrupt, counters, ``CTRL.enable``
``rate``           ``rate``, ``rate``, none                 MAC rate of 1,000 back-to-back repeat-8
                                                            BF16 instructions
``fault_*``        ``fault``, ``bf16_random`` four times    See "Fault tests"
                   (cell tests ``fmt_random`` eight
                   times), result port ready
``review_*``       ``review``, ``bf16_random`` or           See "Review tests"
                   ``review_fifo``
=================  =======================================  =======================================

Random DP operands are drawn per instruction from one of three exponent
windows, so that a chain of eight FMAs stays interesting. Most instructions
keep A and B near 1, a fifth put the products near the bottom of the normal
range and a fifth near the overflow threshold. A few values are zeros and
denormals, a quarter of the instructions also draw infinities, NaNs and the
largest value, and the high half of every binary32 operand holds random bits.

==========================================  ===========================================
Requirement corner case                     Instructions (LP, DP)
==========================================  ===========================================
Infinity times zero inside one dword        ``inf_times_zero``,
                                            ``inf_times_flushed_zero``,
                                            ``dp_inf_times_zero``,
                                            ``dp_inf_times_flushed_zero``
Total cancellation across one stage         ``cancel_products``,
                                            ``cancel_products_czero``,
                                            ``dp_cancel_exact``,
                                            ``dp_cancel_across_stages``
Denormal results under flush mode           ``denormal_out_flush``,
                                            ``denormal_rounding_flush``,
                                            ``dp_denormal_out_flush``,
                                            ``dp_denormal_out_flush_to_normal``,
                                            ``dp_fp32_denormal_modes``
A second fault during a replay              ``fault_double``, ``dp_fault_double``
Reset with every port stalled               ``reset_mid``, ``dp_reset_mid``
==========================================  ===========================================

Checks of the traffic tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream, proto, reset and rate modes compare every result beat. When the
traffic has drained they wait 64 cycles for stray beats and then read the
registers. ``STATUS`` must read 0x1, ``CNT_RETIRED`` the instructions since the
last reset, ``FLAGS`` the OR of the flags of every TLAST beat since the last
reset, and ``PROTO_STATUS`` the worked-out value (zero for clean tests).
``INT_STATUS.proto`` must be set exactly when ``PROTO_STATUS`` is non-zero, and
``ERRLOG0``, ``CNT_CORR`` and ``CNT_UNCORR`` must read 0.

In ``proto`` mode the stimulus itself is checked first. Its ``PROTO_STATUS``
must include ``illegal``, ``a_short``, ``a_long``, ``b_short``, ``b_long``,
``c_short``, ``c_long`` and ``c_stray``, and the stray bit of A or B, or the
test fails because it would not cover what it claims. At the end
``PROTO_STATUS`` must equal the worked-out value bit for bit, and at least one
poisoned beat must have been seen.

Reset in traffic
~~~~~~~~~~~~~~~~

The reset test plays ``reset_traffic`` with 10% stalls. When the given number of
instructions has completed, it looks for a point where every port is stalled in
the middle of an instruction: a command waits for ``s_cmd_ready``, the A, B and
C packets are open, and an instruction's result beats are cut in two. After 400
cycles it drops the waiting command, after 800 it settles for one open operand
packet and cut results, and after 1,200 for one open operand packet. Every
feeder and the sink then stop for four cycles, and ``rst_n`` is driven low for
six cycles at a falling clock edge. At every second reset, starting with the
first, ``rst_n`` falls in the access phase of an APB write of 0x7 to
``INT_ENABLE``. The test fails unless one of its resets found all three operand
packets open and one found every port stalled. Every ready output,
``m_r_tvalid`` and ``irq`` must be low just after ``rst_n`` falls, at every
falling edge while it is low, and between the first and second rising edges
after it rises.

The interface document (section "Clock and reset") makes the cycle after the
third edge the first cycle out of reset. Every ready output must still be low in
the cycle before it, the command must be taken in exactly that first cycle, and
the APB access must complete there with no wait state. After a cut write the
requester reads ``ID`` (0x44504153) and ``INT_ENABLE`` must read 0, and after
the other resets a first-cycle write of 0x5 to ``INT_ENABLE`` must read back.
The A and B beats, and C when the command has it, must be taken within 16
cycles. Every instruction whose TLAST beat had not been taken is then resent
from the start of its packets, and the scoreboard rewinds to its first row.

Registers and rate
~~~~~~~~~~~~~~~~~~

The ``apb`` test runs these steps in order.

1. Every register reads its reset value, ``CONFIG`` reads 0x0A081000 (LP) or
   0x0A080401 (DP), and ``irq`` is low.
2. ``INT_ENABLE`` and ``CTRL`` are written with all ones, with single fields
   and with zero, and read back with reserved bits as zero. A write with
   ``PSTRB`` = 0 and ``PPROT`` = 7 still takes effect.
3. Writes to the read-only registers leave them unchanged, and writing ones to
   each clearable register at zero leaves it at zero.
4. Reads and writes of 13 unmapped addresses (gaps, aliases above 0x0FF, a
   misaligned address) complete with ``PSLVERR``, reads return zero, and
   ``INT_ENABLE`` and ``CTRL`` are unchanged.
5. With ``CTRL.enable`` clear, no command or operand beat is taken for 32
   cycles and ``STATUS`` stays idle. After setting it, ``STATUS.idle`` is low
   while results are outstanding.
6. After six instructions ``CNT_RETIRED`` and ``FLAGS`` match the vectors,
   ``FLAGS`` clears on W1C, and every counter reads zero after any write.
7. An illegal command (reserved bit 7, two rows, C = 0, tag 0xA5) with its A and
   B packets returns two poisoned beats, sets ``PROTO_STATUS.illegal`` and
   ``INT_STATUS.proto``, and retires. ``irq`` follows
   ``INT_STATUS & INT_ENABLE`` over four enable settings, within two cycles of
   the end of a register write, and drops after both status registers are
   cleared.

The ``rate`` test forces both stall plusargs to zero and fails if any gap or
result stall is seen. The vector file must hold at least 1,000 instructions,
all BF16 with M = 8. The span is counted from the cycle of the first command
handshake to the cycle of the last result beat, both included, and::

    rate = rows * 16 * 8 * 2 / (256 * span)

where rows is the number of result beats. The test prints
``MAC rate: X% of peak (256 MACs/cycle)`` and fails below 97.0%. ``dp_rate``
runs 1,000 binary64 instructions of M = 8, counts rows over span (one row per
cycle is 32 FMAs), prints ``FMA rate: X% of peak (32 FMAs/cycle)`` and fails
below 97.0%.

Cover points
~~~~~~~~~~~~

The testbench counts its own cover points and prints them in the summary of
every run: back-pressure cycles of each port, result stalls, TLAST and
poisoned beats, beats with each flag, beats of each row index, and for the
reset test the resets with an open packet on each port, with a cut result
instruction, with a waiting command, with a waiting result beat and with every
port stalled. ``dv/coverage/cover_points.txt`` gives the shape of every cover
line and names the counts that ``make coverage`` requires in each build.

Fault tests
-----------

The fault tests replay their vectors with the result port always ready. One bit
at a time is flipped, every 100 to 300 cycles, in a register that holds a live
row. The flip is made in the middle of a cycle by a hierarchical write, which is
read back. The injector names the hit row from its own log of ``seq_iss_*`` and
the cycle numbering of the design document, and fails when the design's valid
bit or sideband disagrees with it. The expected beats stay the model's, except
where a row must be poisoned.

======================  ===========================================================
Test                    Flips and checks
======================  ===========================================================
``fault_transient``     A skew, sideband field, valid and slot bits, cell result,
                        B bank in use, flags and failed path. Every beat exact,
                        restart at the hit row, ``CNT_CORR`` per fault,
                        ``INT_STATUS.corr``, replay latency from the firing check
                        to the replayed beat at most 48 cycles.
``fault_double``        A first flip, then a second in the replay of the same
                        instruction. Poisoned beats (zero data, tag, row, flags of
                        the rows before), ``ERRLOG0``, ``ERRLOG1``,
                        ``INT_STATUS.uncorr``, ``irq``, ``CNT_UNCORR``.
``fault_hold``          A or C hold RAM row, or held B entry, of a slot waiting to
                        issue. Every row that reads it is poisoned, later
                        instructions are exact.
``fault_cell``          A register inside a lane cell. A detected flip is checked
                        as in ``fault_transient``, an undetected one must leave
                        the beat exact.
``fault_cell_double``   A first flip of the ``fault_double`` rotation, then a cell
                        flip in the replayed copy. Checked as in
                        ``fault_double``, with any of the types 6 to 9 in
                        ``ERRLOG0`` and the flip's stage and lane in ``ERRLOG1``.
======================  ===========================================================

In the DP build the injector uses the DP widths, B beat b written to stages 2b
and 2b+1, and the DP step count, in which P3 is step 6. The DP lane cell's
result register is not named in the injector, so the DP tests rotate over the
six other live-row targets. A sideband flip travels on with its row copy, so
the injector skips that copy when it looks for the next target. Bound checkers
are switched off from each flip until 64 cycles after its instruction has left,
because Verilator's ``$assertoff`` acts on the whole model. A single-row second
failure is aimed only at a row whose removal leaves the vector flags known.

The cell registers are not named by hand. The build runs
``dv/fault/erm_flops.py`` on the design's own file list and
``dv/fault/erm_cell_targets.py`` on its output, which sorts the registers of
stage 0 lane 0 into the classes multiplier, aligner, adder and rounder by path
and step suffix and writes include files into ``$(BUILD)/top/cell`` (DP:
``$(BUILD)/top_dp/cell``). The generator stops the build when a class matches
no register or a register's step cannot be read from its name. A register
ending in ``_p1`` is flipped at X + 4s + P1 for stage s, the LP carry-save
product (``slice_s_q``, ``slice_c_q``) at P0, and the stage partial and its
parity stay out of the classes because the stage partial target flips them.
Each flip goes into a random bit of a register of the class, in a random lane
and stage, and the classes are taken in turn.

A check record counts as the detection of a cell flip only when it belongs to
the flipped row copy. A record of stage s at step k that fires in cycle t
belongs to the copy issued in cycle t - (2 + 4s + k), and a drain record to the
copy issued 36 cycles earlier (DP: 37). The flipped copy's issue cycle and the
one after it are accepted. The double tests accept any residue type in the log,
and type 4 with the next stage in ``ERRLOG1`` for a register held at the stage
output.

Review tests
------------

The review tests aim at the design review cases and at the register outcomes of
the interface document that ordinary traffic reaches only by chance. They run in
mode ``review`` with ``+review=<name>`` and live in ``dv/tb/erm_tb_review.svh``.
Widths are taken from the top's ports, so the same tasks serve the DP twins
``dp_review_*``. ``review_fifo`` has LP vectors only.

=========================  ========================================================
Test                       Stimulus and checks
=========================  ========================================================
``review_stage7``          Flips in the step control of the last stage at P3 (its
                           parity, a format or mode bit, its valid). The first
                           record is that stage's P3 record, and the replayed beat
                           is exact within 48 cycles of it.
``review_preload``         Flips of the preload fields in the skew registers and of
                           the bank tag a live row uses. Every beat exact, every
                           restart's row within 48 cycles, at least one tag and one
                           preload flip replayed.
``review_slot_poison``     Short A packets and illegal commands in the stream, and
                           an ISN flip of a clean row while a poisoned one is in
                           flight. The poisoned rows stay poisoned after the
                           replay, at least once for each kind.
``review_enable``          ``CTRL.enable`` cleared at random points. No command
                           taken after the write's cycle, one taken in that cycle
                           at least once, no operand beat of an unaccepted command.
``review_regs``            Writes aimed at hardware updates and resets in APB
                           phases, see the table below.
``review_fifo``            A FIFO data bit of a row with flags flipped while the
                           port is held. The row leaves poisoned, later rows have
                           no flags, ``ERRLOG0`` holds type 13 with ``ERRLOG1``
                           stage 8.
``review_ctl_state``       Every bit of the voted control words of the sequencer
                           and the drain flipped in one copy. Every beat exact,
                           ``CNT_CORR`` counts each flip, no log.
``review_<class>``         One bit of a register of the named class every 100 to
                           300 cycles, see "Control register flips".
=========================  ========================================================

The register steps of ``review_regs`` expect the following. A write is aimed at
an update by holding the result port and letting beats go one at a time, so the
cycle of every handshake is known, and the test checks afterwards that the
write landed where it was aimed.

===========================================================  ===========================
Step                                                         Expected
===========================================================  ===========================
Write of ``INT_ENABLE`` cut by reset in its access phase     Reads 0 out of reset
Write in the first cycle out of reset                        No wait state, takes effect
``CNT_RETIRED`` written before, on and after its increment   Reads 1, 1 and 0
``ERRLOG0`` bit 0 written one edge before or on a new event  The new event, ``valid``
                                                             set, ``overflow`` clear
The same one edge after the event                            ``valid`` and ``overflow``
                                                             clear, old fields kept
``CNT_UNCORR`` written on the edge of its increment          Reads 1
Every counter from 0xFFFFFFFE after two or more counts       0xFFFFFFFF
===========================================================  ===========================

"Before" and "after" mean one edge before and one edge after.

Control register flips
~~~~~~~~~~~~~~~~~~~~~~

These tests flip the control state that is protected by parity or voting. The
build runs ``dv/fault/erm_flops.py`` on a one-lane copy of the block and
``dv/tb/erm_ctl_targets.py`` on its output, which sorts the registers into
classes by path below ``erm_dpas`` and writes ``erm_tb_ctl_targets.svh``. A
class that matches no register still builds, and its test then fails at once.

==================  ===============================================  ==============================
Class               Registers                                        Flipped when
==================  ===============================================  ==============================
``slot_records``    ``u_ctl.u_seq`` command queue entries and slot   A row 0 issues
                    records (``seq_cq_*``, ``slt_rec_*``)
``drain_table``     ``u_ctl.u_drain.drn_slot_tab``                   A row of the slot issues
``b_route``         ``u_ctl.u_stage_buf`` B write and B port         A B beat is taken, and in
                    control                                          turn a cycle without one
``framing``         Control registers of the three operand ports     The port's packet is open
``rst_sync``        ``u_ctl.u_rst_sync``                             Any cycle
``checker``         ``u_ctl.u_chk``                                  A row issues
``stage_failed``    ``g_stage[s].u_stage.stg_fail_m_q[k]``,          A live row is at step k of
                    ``stg_pass_m_q[k]``                              stage s
``stage_records``   ``g_stage[s].u_stage.stg_rec_det_q``             A live row is at the tap
==================  ===============================================  ==============================

After a flip the test waits until every accepted instruction has left, and 16
cycles more, then reads the registers. The scoreboard accepts a poisoned beat
in place of any expected beat, and fewer flags on the later beats of the same
instruction, because the rows a control flip poisons cannot be worked out in
advance. A flip is logged (``ERRLOG0.valid`` with ``CNT_UNCORR`` non-zero, type
15 at stage 9 for ``slot_records`` and ``drain_table``, never for
``rst_sync`` and the stage classes), repaired (``CNT_CORR`` non-zero, no
poisoned beat) or without effect (no poisoned beat, not a stage class). A
protocol error is never allowed, and a flip after which the accepted
instructions do not leave within 3,000 cycles fails as a hang. At the end
``STATUS`` must be idle, ``CNT_RETIRED`` must count every instruction,
``PROTO_STATUS`` must be zero and ``FLAGS`` may hold no flag beyond those of
the vectors.

Unit tests
----------

Each unit testbench is ``dv/unit/<unit>/tb_<unit>.sv`` with its file list, and
``make unit-<unit>`` builds and runs it. Flips go through the VPI library
``dv/fault/erm_flip.cpp``, and register lists come from a Yosys netlist of the
unit (``dv/fault/erm_flops.py``).

==============  ==================================================================
Unit            Checks
==============  ==================================================================
``apb_regs``    Every register, counter, the error log and the interrupt of
                ``erm_apb_regs``
``seq``         ``erm_seq`` and ``erm_chk`` together, with records injected at
                chosen history taps. Phases ``random``, ``rate``, ``credits``,
                ``illegal``, ``cmdparity``, ``recflip``, ``disable``,
                ``histidle``, ``restart``, ``replayfail``, ``oldest``, ``pair``,
                ``allpoison``, ``backtoback``, ``lost``, ``histpar``,
                ``histpoison``, ``ctlflip``, ``chkflip``, ``histsweep``,
                ``randfault``, ``cmdflip``. ``cmdflip`` flips each of the 64
                command bits and the parity bit once in a queued command, and
                ``histsweep`` flips random history taps and bits in traffic with
                gaps and measures the replay against 48 cycles.
``stage_buf``   ``erm_stage_buf`` and ``erm_bhold``. A beat is only taken while
                its own fill pointer is current. Every bit of every voted copy
                and of the reset chains is flipped in traffic at least twice,
                with no change to any write, read or packet end and one
                ``sbuf_vote_fix`` pulse per flip of a voted copy.
``drain``       ``erm_drain`` against its own model of the issue history, with
                arrival checks, drops, bypass, full FIFO, stalls and reset. Every
                bit of the voted control word flipped twice, every bit of every
                slot table entry flipped once and then with a second flip in the
                same entry, with no hang and no missing, extra or reordered beat.
``drain_wait``  Sequencer, checker, drain and registers as in ``erm_ctl``, the
                stage array a delay line. Phases ``orphan``, single faults at the
                last record tap and the acceptance tap (wait within 88 cycles),
                ``orphan after replay``, ``lost row`` at 100% and 60% port ready,
                ``lost last row``, ``lost row at the end``, ``lost row 0 with
                every slot issued`` (given up, logged as type 16, the rows after
                it reissued) and ``port stall with every slot taken`` (ten
                six-row instructions taken whole and a 400-cycle port stall, no
                timeout). Every beat in order, the log, counters and interrupt
                read over APB after each phase.
``cell_lp``     Rows with results from the model (random vectors, the corners of
                ``dv/unit/cell_lp/cell_corners.py``, directed cases), then random
                rows for silence of the checks and result parity. Every bit of
                every register flipped in each of the seven cycles of an isolated
                row for 18 rows. A result-altering flip must be detected.
``cell_dp``     SoftFloat comparison on the directed corners and random vectors
                of ``gen_cell_dp.py``, then silent random operations. Every bit
                of every register flipped for seven operations. A
                result-altering flip no check catches fails unless waived in
                ``flip_waivers.txt``, and at least one flip must be caught by
                the adder's top bits.
``mul_lp``      All 2^24 operand pairs, every Booth digit pattern and random
                products with random enables against the integer product and its
                residue. Every flop bit flipped in M1 and P0 with four operand
                sets, and a changed product without an error bit fails.
``mul_dp``      Random products with the step enables toggling against a
                128-bit product and its residue. Every register bit flipped for
                18 operand sets, with the faulty value predicted from the
                testbench's own digits. An escape outside the classes of the
                design document fails.
``sym``         Lane and row symmetry of the LP block, see "Symmetry".
==============  ==================================================================

Sampled sweeps
~~~~~~~~~~~~~~

The sweeps of four unit tests have a size set by plusargs. ``make test`` runs
them sampled on a fixed seed and ``make soak`` runs them in full. Every check
is still made, and only the number of sweep points changes. A flip sweep point
(register, bit, cycle or operand set, and row) is run when a hash of
``+sample_seed`` and its coordinates falls below ``+sample`` (per mille, 1000
by default). The hash takes no draw from the testbench's own random streams, so
``+sample=1000`` gives the full sweep. Each register keeps one fixed point per
row in every sampled run, so no register drops out. The exhaustive operand
pairs of ``mul_lp`` follow ``+sample`` too. A testbench requires every
requested row or product to be checked, a count above zero and a hold floor
scaled with the product count, and fails on a sweep with no flip run or a
``+sample`` outside 1 to 1000. The shared code is ``dv/unit/erm_sample.svh``.

==============  ===============================================  =============================================
Unit            ``make test`` (``UNIT_ARGS_<unit>``)             ``make soak`` (``SOAK_ARGS_<unit>``)
==============  ===============================================  =============================================
``cell_lp``     ``+sample=100 +count=50000 +rand_ops=100000``    ``+sample=1000 +count=100000``
                                                                 ``+rand_ops=1000000``
``cell_dp``     ``+sample=250 +count=50000 +silent=100000``      ``+sample=1000 +count=200000``
                                                                 ``+silent=850000``
``mul_lp``      ``+sample=50 +products=100000``                  ``+sample=1000 +products=1000000``
``mul_dp``      ``+sample=100 +products=100000``                 ``+sample=1000 +products=1000000``
==============  ===============================================  =============================================

The seed is ``+sample_seed=1`` (make variable ``SAMPLE_SEED``). The other
units run in full in both targets. The arguments are in ``dv/unit/unit.mk``.

Fault campaign
--------------

The campaign measures how many single-bit flips in the registers are caught
before writeback. It runs in the normal top-level binary of each build with
``+mode=campaign``, from ``dv/fault/erm_campaign.svh``.

``dv/fault/erm_flops.py`` lists every flop and memory word of the build with
Yosys (``read_slang``, ``proc``, ``flatten``), with paths as Verilator names
them (for example ``u_ctl.u_drain.drn_out_data``). ``dv/fault/erm_targets.py``
sorts the list with ``dv/fault/erm_classes.txt`` into the datapath and control
populations and into register classes. Every register must match exactly one
pattern and every pattern of the build must match a register. A class is
``checked`` when a check of the interface document covers it, and ``gap``
otherwise, with the reason. The result port register (``drn_out_*``) is the
class ``output_register``, a gap of the block. In the voted classes
(``seq_voted``, ``drain_voted``, ``chk_voted``, ``staging_control``,
``reset``) a flip must end as no effect. ``u_ctl.u_chk.sh_t``, a variable
local to a clocked block, is in ``block_local`` and never flipped.
``dv/fault/erm_flip_targets.py`` writes the flip task into the build folder,
one arm per register, and a path missing from the design fails the build. The
arms are split into groups of 256, each in a process of its own, because
Verilator copies a task into its caller. A flip is read back one time unit
later, and a bit that kept its value fails the trial.

Each datapath register has a window of the cycles, counted from t0, in which a
row is in it (stage s starts at t0 + 2 + 4s, a cell register named for a step
holds the row in that step, history entry d holds the row issued d cycles ago,
the drain follows the arrival at t0 + 34 + M_LAT), widened by one cycle on each
side. Hold RAMs, held B stores, banks, port slices and the result FIFO are
storage and have no window.

A trial resets the block, plays the first six instructions of ``fmt_random``
(LP) or ``dp_random`` (DP) with 10% operand stalls and the result port always
ready, and flips one bit. The control population is drawn in 20% of the trials.
Three trials in four draw the bit uniformly over the bits of the population,
and only these count in the population figures. Every fourth trial draws a
register class first (``+classevery=4``). A register with a window is flipped
while a row copy is in it, and other registers at a cycle drawn over the
workload. Trial 0 runs without a flip and must be exact. Every beat is compared
with the fault-free beat, the sink checks its parity, and ``CNT_CORR`` and
``CNT_UNCORR`` are read afterwards.

==============  ================================================================
Outcome         Rule
==============  ================================================================
No effect       Every beat exact and no restart
Corrected       Every beat exact after a restart (``chk_restart_valid``)
Poisoned        A beat has TUSER poison set, and every other beat is exact
Received        A beat fails the receiver's parity check, and no beat is wrong
                with good parity
Silent          A beat with wrong data, TUSER or TLAST, good parity and poison
                clear, a missing or extra beat, a port protocol error, or no beat
                for 1,000 cycles
==============  ================================================================

A flip is result-altering unless it had no effect, and it is detected when it
was corrected, poisoned or received. The figure of a population is detected
over result-altering flips, with its one-sided 95% Clopper-Pearson lower bound.
The requirement is met when the lower bound of the datapath population is at
least 99%. The replay latency of a corrected trial runs from the cycle the
first check record fired (the cycle before the restart for an issue history
error) to the cycle the restarted row's beat is taken. ``dv/fault/erm_report.py``
prints the counts of each population and class, the figures, the miss list and
the worst replay latency, and fails when the log is incomplete, a trial line
cannot be parsed, the fault-free trial is not exact, or a flip is refused.

The campaign keeps the result port ready, so every beat passes the FIFO on its
bypass and the FIFO's read parity is not measured by it (``review_fifo`` tests
it). A flip of TLAST or the retire slot in the output register is not covered
by the result parity and ends silent.

==================================  ======================  ===========================================
Target                              Trials                  Fails when
==================================  ======================  ===========================================
``make faults-short``               300 per build, seed     A silent flip lands in a checked class, a
                                    101                     replay is later than 48 cycles or has no
                                                            latency, or no trial was corrected
``make faults``                     3,000 per build, seed   As above, or the datapath lower bound is
                                    202                     below 99%
``make fault-selftest``             Every bit of a small    A listed bit does not flip, a path or
                                    design, through the     width differs from the list, a flip is not
                                    task and through VPI    seen, or a wrong target is accepted
==================================  ======================  ===========================================

The short campaigns (``top-run-faults_short_lp``, ``top-run-faults_short_dp``)
are part of ``make test``, and ``make faults`` runs ``fault-full-lp`` and
``fault-full-dp``.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Every task must end
in PASS. A prove task that is undecided fails, and a cover task fails on any
unreached cover, which the Makefile checks in each task's ``status`` file.
Depth is in cycles. The bounded proofs hold from reset up to their depth only.

==============  ==========================================  =========  ===========  ===================  ===========
Proof           Module and size                             Depth      Engine       Abstracted           Assumptions
==============  ==========================================  =========  ===========  ===================  ===========
``booth_enc``   ``erm_booth_enc``, 5, 6, 8, 12 bits         1          smtbmc       Nothing              None
                                                                       bitwuzla
``booth_pp``    ``erm_booth_pp``, 5, 6, 8 bits              1          smtbmc       Digits free          A1
                                                                       bitwuzla
``csa_tree``    ``erm_csa_tree``, LP row counts, 13 to 25   1          smtbmc       Rows free            None
                bits                                                   bitwuzla
``mul_slice``   ``erm_mul_slice``, 6 and 8 bits             5, cover   smtbmc       Residue left out at  None
                                                            6          bitwuzla     8 bits
``booth8_enc``  ``erm_booth8_enc``, 5, 6, 8, 12, 53 bits    1          smtbmc       Nothing              None
                                                                       bitwuzla
``booth8_pp``   ``erm_booth8_pp``, 5, 6, 8 bits             1          smtbmc       Digits free          A2, A3
                                                                       bitwuzla
``csa_dp``      M2 tree (``erm_csa_tree``, 106 bits, 4 to   1          smtbmc       Rows free            None
                2 rows) and a counter row (``erm_csa_32``)             bitwuzla
                at full width, M1 tree (19 to 4 rows) at
                2 and 3 bits
``pair_dp``     Encoder, rows, both trees, wrap and mod-3   1          smtbmc       Registers of         A3
                checks, 6 bits                                         bitwuzla     ``erm_mul_dp`` left
                                                                                    out, glue repeated
``mul_dp``      ``erm_mul_dp``, 53 bits                     2, cover   smtbmc       The rows' product    None
                                                            5          bitwuzla
``port``        ``erm_stage_buf_port`` with framing, slice  Unbounded  abc pdr      Sequencer and        A4 to A6
                and votes, 16-bit beats                     cover 12                source
``drain``       ``erm_drain``, 1 lane of 8 bits, 3 slots    9 to 12    abc bmc3     Sequencer and        A4, A7 to
                and 4 FIFO rows (small) or 10 and 64                                checker, ISN 0,      A11
                (full)                                                              parity from data
``seq``         ``erm_seq`` with ``erm_seq_slots``, 3       10 to 24   abc bmc3     Drain, staging,      A4, A12,
                slots (small) or 10 (full)                                          checker, no restart  A13
``sym``         Two copies of ``erm_dpas``, LP, 2 lanes,    30         abc bmc3,    Lane cell replaced   S1 to S6
                1 stage, 3 slots, 8-row FIFO, 24-row hold              covers       by a fixed function
                RAMs                                                   smtbmc
                                                                       yices
==============  ==========================================  =========  ===========  ===================  ===========

The targets are ``make formal-mul-<proof>`` for the four LP multiplier proofs,
``make formal-mul8-<proof>`` for the five DP ones, and ``make formal-port``,
``make formal-drain``, ``make formal-seq`` and ``make formal-sym``.

The DP multiplier's width is a localparam, so ``erm_mul_dp`` cannot be
elaborated at a reduced width and is proved in steps. ``booth8_enc`` and
``booth8_pp`` prove the digits and rows, ``csa_dp`` the compressor trees,
``pair_dp`` the carry-save result at 6 bits, and ``mul_dp`` the registers and
checks at 53 bits: the P0 pair sums to the M2 rows modulo 2^106, the wrap is the
carry out of s + c, the product residue follows the operands through M1, M2 and
P0, and the parity and triple checks are silent. The M1 tree's proof ran past
five minutes from 4 bits up, but the tree routes whole rows, so a dropped or
doubled row shows at 2 bits already, and every counter row is proved at 106
bits. The pair residue against the 212-bit ``erm_mod3`` is left to the bound
checker (``a_pair_res``).

Order and content in the drain and sequencer proofs are checked with a watched
item. The solver picks one accepted beat or command, the harness records its
number and contents, and when the same number leaves it must carry the recorded
row, slot, tag and data. Because the choice is free, this holds for every beat,
and with the beat counts it shows that nothing is lost, duplicated or
reordered. The operand port proof compares every write with the beat taken in
the previous cycle, against a reference framing that numbers the beats of each
packet from zero. For example, with a pointer of three beats and tag 5, a
packet of tag 5 and five beats writes beats 0 to 2 to the pointer's slot, drops
the other two and ends with ``port_long``.

==================  =========================================================  =====
Task                Property                                                   Depth
==================  =========================================================  =====
``port``            Ready only with a valid pointer and ``port_run``. Every    PDR
                    kept beat written once, next cycle, at its slot and beat,
                    with its data and parity. ``port_done``, ``port_short``,
                    ``port_long``, ``port_bad``, ``port_stray`` as the
                    reference. No vote error without an upset.
``small_acc``       The expected pointer steps through each allocated          12
                    instruction, and a row is accepted only from a matching
                    history entry
``small_count``     Beats held equal beats accepted minus taken, and with the  12
                    credits add up to the FIFO rows
``small_watch``     The watched beat leaves in place with its own fields and   9
                    data, or zero data and poison
``small_retire``    A retire comes exactly with the taken TLAST beat           9
``small_port``      A beat not taken holds, and the three copies agree         12
``full_acc``        As ``small_acc`` with ten slots and 64 rows                10
``full_count``      As ``small_count`` with ten slots and 64 rows              10
``small_own``       Allocations in order into free slots with the command's    14
                    rows and tag, ``seq_slots_used`` counts the owned slots
``small_fill``      Fill pointers name owned slots that lack the operand and   14
                    hold until the cycle after done
``small_order``     Rows issue in slot order, credits once per instruction     14
                    with its first row
``small_progress``  The next row with its operands and credits issues within   24
                    8 cycles
``small_vote``      The copies of the control state and the slot records       14
                    agree, ``seq_vote_fix`` low
``full_own``        As ``small_own`` with ten slots                            10
``full_order``      As ``small_order`` with ten slots                          10
==================  =========================================================  =====

The cover tasks must reach every cover point, so a vacuous assumption set fails
them. They reach a full FIFO, a bypass after a taken beat, a retire of the last
slot, a slot wrap, a reallocation and, for the port, a full eight-beat packet,
a long and a stray packet and two kept beats in consecutive cycles. The bound
of 8 cycles in ``small_progress`` comes from the segment spacing rule and is
not shown to be tight.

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
A4        Reset is asserted in the      Not asserted. It sets the start of    Every cover task starts from
          first cycle only              the proof, and every test resets at   it
                                        its start.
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
========  ============================  ====================================  ============================

Some scope limits are not input rules and have no assertion. The drain proof
holds the ISN at zero and builds the arrival parity from the data with single
flip inputs. The sequencer proof builds commands with their reserved bits
clear, ties ``reg_enable`` high and never restarts. The unit and top-level
tests cover these cases.

Each proof's properties are also concurrent assertions in the bound checkers,
which the unit tests and the top-level builds compile (for example
``a_rows``, ``a_pair_offset``, ``a_rows_m1``, ``a_cut_m1``, ``a_pair_m2``,
``a_wrap``, ``a_acc_expected``, ``a_fifo_count``, ``a_retire_last``,
``a_issue_next_row``, ``a_cred_first_row``). Twins still missing are the
port's reference framing (which beats are kept, and the data written), the
drain's beat data and tag through the FIFO and its exact credit sum, the
sequencer's 8-cycle progress bound, and the absence of vote repairs without an
upset. The checkers assert instead that a repair pulse follows every
disagreement (``a_vote_fix_exact``), because the fault tests upset the copies.

Symmetry
~~~~~~~~

The symmetry proof (``dv/formal/sym``) runs two copies of ``erm_dpas`` side by
side from reset. Copy 2 gets the same command, the same handshake timing and
the same A stream as copy 1, but either lanes 0 and 1 of every B beat and C row
exchanged (column tasks) or rows 0 and 1 of A and C exchanged (row tasks, a
two-row instruction). ``sym_check.sv`` compares the result streams cycle by
cycle.

=======================================  ====================================================
Property                                 Rule
=======================================  ====================================================
Ready outputs and ``m_r_tvalid``         Equal in every cycle
TLAST, TUSER poison, row and tag         Equal on every beat
Data                                     Copy 2 is copy 1 with the two lanes (or rows r1
                                         and r2) exchanged
Beat parity                              Each copy's ``dpar`` and ``upar`` match its own
                                         data and TUSER bits 15:0
TUSER flags                              Equal on beats before r1 and from r2 on (r1 < r2).
                                         On beats r1 to r2-1 copy 2 holds every flag copy 1
                                         had on beat r1-1 and no flag copy 1 lacks on beat
                                         r2.
=======================================  ====================================================

The flags rule follows from the flags of beat r being the OR over rows 0 to r.
The lane cell is replaced in both copies by ``erm_cell_lp_abs.sv``, a module of
the same name and ports that computes ``C + (A ^ {B[15:0], B[31:16]}) +
controls`` and its byte parity with the real cell's timing, with flags from the
sum and no check ever set. The cell's own arithmetic is left to
``unit-cell_lp`` and the multiplier proofs. The assumptions, all in
``fv_sym.sv``, are:

* S1. ``rst_n`` is low in the first cycle only, and no APB access is made.
* S2. One command is accepted. Its word is free except ``rep``, which is at
  most 1.
* S3. Operand packets are framed by the beat counts and carry the command's tag.
* S4. Operand bits outside the two lanes and the one stage are zero, and inside
  them only bit 0 of every byte is free.
* S5. In the row tasks, rows 0 and 1 lie inside the instruction.
* S6. Registers and RAM rows without reset start at zero in both copies
  (``setundef -init -zero``), so the copies stay alike bit for bit.

The covers reach the last beat of an instruction, of a legal unpoisoned
two-row instruction with C, and of a beat whose data differs between the
copies. A one-row instruction with no stall leaves its last beat in cycle 28
and a two-row one in cycle 29. Because of S4 and S6, a leak of never-written
RAM or register contents into a result is not seen, and because the cell never
raises a check, replay, poison and the drain wait are not exercised.

The same checker runs in ``unit-sym`` (``dv/unit/sym``) as concurrent
assertions on three copies with their real cells (``LANES`` = 2, ``STAGES`` =
1 by default): copy 2 with the two lanes exchanged for the run and copy 3 with a
random row pair of every instruction exchanged, over 300 random instructions of
every LP format with random stalls.

``sym_check`` knows the 81-bit TUSER layout and stops the build on any other.

Coverage
--------

Coverage is counted by the same builds and runs as ``make test``. The unit and
top-level rules add the flags of ``dv/coverage/coverage.mk`` to every build
(``COV_VFLAGS_UNIT``, ``COV_VFLAGS_TOP_LP``, ``COV_VFLAGS_TOP_DP``) and
``COV_RUN_FLAGS`` to every run, so each run leaves ``coverage.dat`` in its own
run folder. ``make coverage`` merges these files per group (unit tests, LP top
level, DP top level) with ``verilator_coverage --write``, writes annotated
sources to ``$(BUILD)/coverage/annotate`` and prints the report, which is also
kept in ``$(BUILD)/coverage/report.txt``. The unit runs see the sampled sweeps
of ``make test``.

We count line and branch points (``--coverage-line``) and the ``cover
property`` statements of the bound checkers (``--coverage-user``).
``coverage.vlt`` switches line coverage off for ``dv/`` and ``rtl/sva/``, so
only ``rtl/*.v`` is measured. The LP top level also reads
``coverage_top_lp.vlt``, which leaves ``erm_cell_lp.v`` and every file below it
uninstrumented (including the shared ``erm_mod3.v``, ``erm_lzc.v``,
``erm_csa_tree.v`` and ``erm_csa_32.v``), because with the 128 cells
instrumented the Verilator step outgrew the build machine. Those files are
counted by ``unit-cell_lp``, ``unit-mul_lp`` and, for the shared ones, the DP
build, and the report marks them "LP top uninstrumented". Points of one source
location are added over instances and builds. Note that a continuous
assignment without ``?:`` has no point, so plain datapath logic is not measured
here.

The report tells a missed target (``COVERAGE TARGET MISSED``, exit status 1)
from a report that cannot be made whole (``COVERAGE FAILED``, exit status 2),
and ``make coverage`` writes the status to ``$(BUILD)/coverage/status``. The
target is missed when:

* any RTL file with points is under 90% of its lines or of its branches,
* a testbench cover count is zero in a build without a ``zero`` line giving the
  reason,
* a ``cover property`` was hit by no run of any group and has no reason.

The report cannot be made whole when:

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
failure when ``coverage`` is listed in ``dv/known_failures.txt``.

An exclusion is ``file | region | reason``, with the region a line range, a
``/pattern/`` or ``function NAME``, and ``arm=else`` limits it to one arm. We
exclude only code that cannot run in simulation, such as a constant function
that only a localparam calls. Every count of the testbench's cover points is
required in both builds, the review tests' own counts included. ``make
coverage-rank`` ranks the top-level runs by the points each adds to the unit
runs (``dv/coverage/rank.py``).

Mutation campaign
-----------------

The unit tests are measured by planted one-line faults listed in
``dv/mutants/mutants.tsv``. They are deliberate test bugs, applied to a copy of
``rtl/`` and ``dv/`` in the build folder, never to the product.
``dv/mutants/draw.sh`` draws candidate lines with ``shuf`` and a fixed seed
(``dv/mutants/operators.py`` lists the candidates and picks the operator), 15
from the control files and 15 from the datapath files, and later draws with new
seeds only add rows. Neither ``erm_stage.v`` and ``erm_dpas.v`` (reached only
by the top-level tests) nor the RAM and reset wrappers are drawn, and
``erm_ctl.v``, which holds only wiring and the control part's instances, is not
in the draw's file lists either.

============================  ==============================================================
Operator                      Fault
============================  ==============================================================
``eq_ne``                     Swap ``==`` and ``!=``
``and_or``                    Swap ``&`` and ``|`` (``&&`` and ``||``)
``rel``                       Swap ``<`` and ``<=`` (``>`` and ``>=``)
``invert``                    Wrap a condition in ``!( )``
``drop_not``                  Drop a ``~`` or ``!``
``const01``                   Swap ``1'b0`` and ``1'b1``
``off_by_one``                Move an increment or constant by one
``bitsel``                    A right-hand bit-select index becomes its neighbour
============================  ==============================================================

``make mutants`` runs ``dv/mutants/mutate.sh``, which copies the tree once,
builds and runs an unchanged copy of each unit test in use, then every row,
``MUT_JOBS`` at a time. ``dv/mutants/mutant.sh`` does one row. It puts the
row's new text on its line (or the nearest line with the old text) in a copy,
builds at ``-O0`` with one job, runs the unit test with the sampled arguments
of ``make test``, and gives the verdict. Generated C++ files that match the
unchanged build keep its date and objects, so only the files the fault changed
are compiled. The time-outs are ``MUT_BUILD_TIMEOUT`` and ``MUT_RUN_TIMEOUT``.

A mutant is killed when its test prints ``TEST FAILED`` or an assertion fails.
A build error, a time-out or a crash is no kill. The target fails when a killed
row is no longer killed, a row does not build or its line is gone, the
unchanged copy fails, or more mutants survive than are waived. At most two rows
may be waived, each with a reason in the table, and a waiver with an ``.eqy``
file is proved again on every run. ``make mutants-record`` also writes the
status column.

Two rows survive and are waived. In m18 (``csa_depth + 2`` in
``erm_csa_tree.v``) a level that starts with the output row count has no 3:2
groups and passes its rows through, and ``dv/mutants/m18.eqy`` proves
``erm_mul_slice`` with the LP parameters equal with and without the fault. In
m47 (``erm_fma_dp_norm.v``) the saturated right shift of 255 is replaced by 0.
The saturated shift is reached (by the far-below cases of ``gen_cell_dp.py``
and ``dp_far_below_grid``), but both distances clear the product from the
rounded result, the sticky bit and the residue (design document, section "DP
residue checks"), so the mutant is equivalent. This is not proved formally.

Gate-level checks
-----------------

``make gate-reset`` builds the ``ctl`` part's synthesis netlist (the one of
``make synth-ctl``) in Icarus with the platform's RVT cell models and the macro
models of ``syn/models`` (``dv/gate/tb_gate_reset.v``). It leaves every
register unknown, holds ``rst_n`` low for 8 cycles with every input idle and
known, and checks every output of ``erm_ctl`` for 32 cycles after
``rst_n_sync`` rises. Before the simulation the target compares the output
ports of the netlist with the list in the testbench, so a new port cannot be
left out.

=================================  ==================  ==========================
Outputs                            Class               Must be known
=================================  ==================  ==========================
Every ready, ``m_r_tvalid``,       Control             In every checked cycle
``m_r_tuser``, ``m_r_tlast``,
``prdata``, ``pready``,
``pslverr``, ``irq``,
``rst_n_sync``,
``sbuf_bwr_valid``,
``sbuf_bwr_slot``,
``sbuf_bwr_beat``, ``seq_sb``
``m_r_tdata``                      Data                While ``m_r_tvalid`` is high
``sbuf_bwr_data``,                 Data                While ``sbuf_bwr_valid`` is
``sbuf_bwr_par``                                       high
``sbuf_a_row``, ``sbuf_apar_row``, Data                While ``seq_sb[0]`` (row
``sbuf_c_row``, ``sbuf_cpar_row``                      valid) is high
=================================  ==================  ==========================

The data outputs come from registers and RAMs without reset, because a valid
row or beat always loads them before it is used. ``m_r_tuser`` and
``m_r_tlast`` are checked as control, because the interface document (section
"Clock and reset") has them at zero out of reset.

``make gate-ctl`` synthesizes the control part of the DP build (VARIANT 1,
LANES 4) and places its netlist beside the RTL ``erm_ctl`` in the DP top-level
testbench (``dv/gate/erm_gate_lockstep.sv``). Both copies get the same inputs in
every cycle. The control outputs must match in every cycle, and a data word must
match whenever its valid is set. The test is ``dp_directed`` by default
(``GATE_TEST``). The platform's Verilog cell models are UDP tables, which
Verilator does not read, so Yosys models the cells from their Liberty functions
for this build.

Not run and not yet tested
--------------------------

``make ci`` ran once on a clean clone, before its late changes: the
ordering rules of ``make ci``, the removal of two unused bits of the DP prefix
residues, the coverage exclusions of the residue tree's constant functions,
and reason texts in the campaign's class file and the mutation table. In that run every test of ``make test`` passed, all 68 proof tasks
passed, the mutants gave 36 killed of 38 with m18 proved and m47 waived, and
elaboration passed, while the DP half of ``make lint`` and ``make coverage``
failed on what those changes address. The following was not run on the final
RTL, or not to the end:

* ``make ci`` after those changes. The DP Verilator lint and
  ``make coverage`` on the data of that run were repeated alone.
* A planted bug against the symmetry checker.
* ``make soak``. A copy with the LP rounding check (``rnd_chk_p3``) tied low
  passed the sampled ``unit-cell_lp``, and the full sweep was not run on it, so
  it is not known whether ``unit-cell_lp`` sees that check at all. The same
  experiment for ``cell_dp``, ``mul_lp`` and ``mul_dp`` was not run.
* ``make gate-ctl``, ``make pnr`` (no part routed), ``make faults`` with the
  receiver's parity check, and ``make synth``
  (``synth-dp_top`` stops in Yosys on the missing cost of the black-box cell,
  ``synth-lp_top`` was not run, and ``synth-ctl`` fails its own report on the
  unbuffered synchronized reset).

Not yet tested at all:

* Faults during a result-port stall, and the result FIFO's parity in the DP
  build.
* Formats other than BF16 beyond ``fmt_random``.
* Reset while ``irq`` is high.
* The drain's bounded wait and its type 16 log at the top level, because no
  single flip at the top can lose a row copy (``unit-drain_wait`` only).
* Combinational faults, and two flips in one cycle.
* Proofs with restarts or with ``reg_enable`` low, proofs with an upset, and
  the drain and sequencer beyond their bounded depths. The vote properties show
  only that the copies agree without an upset.
