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
the Makefile), so the compiler jobs take their slots from the job server. The
code that runs once (constructors, initial blocks, coverage tables, the
``__Slow`` files) is compiled at ``-O0`` and the rest at ``-O1``. Each test
has a result target ``build/results/<test>.status``, which depends on the
test's binary and inputs (``TEST_NEEDS_<test>``) and runs the test in a make of
its own, with its output in ``build/results/<test>.log`` and a ``PASS`` or
``FAIL`` line with the run time on the console. No test builds its own binary,
so each top-level binary is built once. A test whose binary failed to build has
no ``.status`` file and is counted as failed ("not run"). Tests listed in
``dv/known_failures.txt`` are reported but do not fail the target, and the
summary ends with ``test: N passed, N failed``. The job count ``TEST_JOBS`` is
the smaller of ``JOBS`` and one job per 3 GB of memory, which leaves room
for the LP Verilator step, the largest single step (see the table below).

``make ci`` runs, in one graph with ``-k``, the two top-level binaries, the
tests, lint, elaboration, the proofs and the mutants. Coverage is read as soon
as the test runs are done, the test summary comes last, and ``make ci`` fails
if any of them fails. The longest chain is the LP top-level binary: its flop
list, from which the campaign's flip task is generated, the Verilator step,
which runs on one core, the C++ compile of about 1,400 files and then the LP
test runs. Everything else is placed around that chain.

- The flop list is made from the hierarchy. ``dv/fault/erm_flops.py`` reads
  the lane cell once on its own and the rest of the block with the cell as a
  black box, and expands the instance tree itself. The LP list then takes
  about a minute and 2.7 GB instead of a flattened read of all 128 cells.
- Each top-level binary has a rule for its Verilator step
  (``build/top/obj/Verm_tb_top.mk``) and one for its C++ compile, and each
  step writes its time to the build's ``build.log``.
- ``elab`` and ``lint-verilator`` read the whole LP build in several GB
  each. The elaboration, the longer of the two, waits for both Verilator
  steps and runs beside the C++ compile, and the Verilator lint waits for both
  binaries, so the two never meet the compile's peak together. Slang lint
  needs little memory and runs at any time.
- The proofs and the mutants only fill the cores, so their recipes run
  through ``nice -n 10`` and give way to the builds and tests. The mutants
  run as one job of the graph but start ``MUT_JOBS`` builds outside the job
  server.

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

The steps of the LP chain were timed on this 8-core machine while other
builds ran beside them (load average 15 to 31), so the figures are upper
bounds. CPU times are the sum over the compiler processes. The C++ figures
come from compiling a sample of the generated files (every 50th run-once file
and every 100th other file) and scaling by the bytes of C++.

=====================  ===================================  ==============  ============
Step                   Make target                          Before          After
=====================  ===================================  ==============  ============
LP flop list           ``build/fault/lp.flops``             17 min, 7.4 GB  72 s, 2.7 GB
DP flop list           ``build/fault/dp.flops``             101 s, 3.3 GB   8 s, 1.0 GB
One-lane LP flop list  ``build/top/ctl/ctl.flops``          17 s, 0.6 GB    4 s, 0.2 GB
LP Verilator step      ``build/top/obj/Verm_tb_top.mk``     21 min, 8.6 GB  unchanged
DP Verilator step      ``build/top_dp/obj/Verm_tb_top.mk``  281 s, 3.7 GB   unchanged
LP C++ compile         ``top-build-lp``                     70 min CPU      66 min CPU
DP C++ compile         ``top-build-dp``                     28 min CPU      25 min CPU
=====================  ===================================  ==============  ============

The LP Verilator step took 14 min of CPU time in its 21 min. The flop lists
of both builds, of both lane cells, of the one-lane builds and of the
self-test design are identical to those of the flattened read. In the LP C++
the run-once files are a third of the bytes and compile 31% faster at
``-O0``. ``--verilate-jobs 4`` did not shorten the Verilator step of the
``sym`` unit testbench, and ``-fno-dfg`` cut its CPU time by 13% but grew its
C++ by 5%, so neither is used.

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
section "Result TUSER"): ``upar`` against the parity of TUSER bits 15:0 and
TLAST, and each ``dpar`` bit against its data byte. A mismatch is an error of the run,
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

The sink checks the port in every cycle of every test. From each reset until
the first beat with ``m_r_tvalid`` high, ``m_r_tuser`` and ``m_r_tlast`` must
be zero (interface document, section "Clock and reset"), so a register without
reset shows up under ``+verilator+rand+reset+2``. On every beat taken the
parity check of the receiver applies, and a beat that changes while it is
stalled is an error. Each of the three findings is counted on its own
(``reset_value_errors``, ``parity_errors``, ``changed_beats``), and each fails
the run unless the test clears ``parity_fatal``, which only the fault campaign
and ``review_out_last`` do because there a flip of the output register must
show up exactly this way.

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

The bound checkers have cover properties of their own, and ``make coverage``
requires each of them in some run of either build or of the unit tests. Some
of them watch a check that only a flipped bit sets off, so they count only
because the fault tests leave the covers running (section "Coverage"). The
table gives the runs that hit the covers that the last full ``make coverage``
missed, with the counts that ``verilator_coverage`` read from each run's
``coverage.dat``. Only the DP top level and the unit tests were run for it,
and the LP twins were not. ``dv/coverage/report.py``, run by hand on the data
of nine unit tests (every one but ``unit-sym``) and the 26 DP top-level tests,
found every checker cover hit except the waived ``c_failed_dropped``, and
every RTL file with points at 100% of lines and branches. That is not a
``make coverage`` result, because the LP runs were missing.

====================================  =====================================================================
Cover                                 Runs and counts
====================================  =====================================================================
``erm_drain_sva.c_flgpar_record``     ``unit-drain`` 42, ``top-run-dp_fault_double`` 2
``erm_stage_buf_sva.c_vote_fix``      ``unit-stage_buf`` 380, ``top-run-dp_review_b_route`` 12,
                                      ``top-run-dp_review_framing`` 12
``erm_stage_sva.c_btag``              ``top-run-dp_review_preload`` 157, ``top-run-dp_fault_double`` 21,
                                      ``top-run-dp_fault_transient`` 14
``erm_stage_sva.c_flgpar``            ``top-run-dp_review_stage_failed`` 12, ``top-run-dp_fault_double`` 5,
                                      ``top-run-dp_fault_transient`` 3
``erm_stage_sva.c_sbpar_bubble``      ``top-run-dp_fault_double`` 36, ``top-run-dp_fault_transient`` 25,
                                      ``top-run-dp_review_preload`` 10
``erm_stage_sva.c_record_high_lane``  ``top-run-dp_fault_cell`` 54, ``top-run-dp_fault_hold`` 52,
                                      ``top-run-dp_fault_double`` 27, ``top-run-dp_fault_transient`` 14
``erm_seq_sva.c_restart_unissued``    ``unit-seq`` 1 (phase ``wraprestart``)
``erm_seq_sva.c_retire_realloc``      ``unit-seq`` 984, ``top-run-dp_fault_cell`` 2,201, and every other
                                      DP run
``erm_drain_sva.c_failed_dropped``    None (waived, see below)
====================================  =====================================================================

``c_restart_unissued`` is a restart at the very slot and row that the issue
pointer holds. That happens when all ten slots are issued and the pointer has
wrapped onto row 0 of the oldest slot, and that row then fails. The
``wraprestart`` phase of ``unit-seq`` issues ten one-row instructions with
their operands in place and fails the first one at the last step of stage 7,
and the testbench's own pointer reference must show the restart onto the
wrapped pointer exactly once.

``c_retire_realloc`` is a retire while all ten slots are in use, followed in
the next cycle by the allocation of the freed slot. As first written it asked
for the allocation notice and a full table in the cycle after the retire,
which cannot happen. That notice comes from an allocation in the cycle of the
retire, when no slot was free. The ``realloc`` phase of ``unit-seq`` keeps the
table full with one-row commands and requires that every command queued
before the retire of its slot's last owner is announced at most two cycles
after that retire, at least 20 times (30 in ``unit-seq``).

``c_failed_dropped`` (a live, unpoisoned row refused at acceptance because it
failed) is not reached and is waived in ``cover_points.txt``, so a hit makes
the report fail. A row that arrives failed always raises a drain record unless
its entry is already poisoned, and the checker kills or poisons the entry at
the record's tap, before the acceptance tap. The record and the arrival fail
bits are voted, so the drop needs two upsets in one register or a checker
fault. The drain's unit testbench, which models the checker, does not present
that case either.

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
the injector skips that copy when it looks for the next target. The assertions
of the bound checkers are switched off from each flip until 64 cycles after its
instruction has left, because Verilator's assertion control acts on the whole
model. The covers keep counting (``$assertcontrol`` on assertions only). A single-row second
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
``review_out_last``        TLAST of the output register flipped while its beat
                           waits on the held port, alternately on a TLAST beat
                           and a middle beat, 40 flips. See below.
``review_retire``          Every bit of the three voted copies that hold the
                           retire valid, retire slot and last-beat bit, each
                           flipped once. See below.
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

In ``review_out_last`` the sink is held until a beat of the wanted kind is on
the port, the TLAST bit of the output register is flipped and ``m_r_tlast``
must follow in the same cycle. The flop list names the register but not the
bit, so the test finds it by comparing the register with ``m_r_tuser`` 15:0
and ``m_r_tlast`` on every parked beat, and fails when the layout is neither
TLAST alone nor TLAST above or below the 16 TUSER bits. Two cycles later the
port is let go one beat at a time until the flipped beat is taken. That beat
must fail the receiver's parity check and change while stalled exactly once, and the scoreboard takes it only
when it matches its expected beat but for TLAST. Nothing is logged or counted
by the block, the slot still retires on the real TLAST beat, and every other
beat is exact.

The retire fields live in the drain's voted control words (design document,
section "Voted drain state"), and the flop list does not tell their bits
apart, so ``review_retire`` flips every bit of the three words
(``drn_ctl_a_q`` to ``drn_ctl_c_q``) once. Bit b of copy c is flipped with a
TLAST beat parked when (b + c) mod 3 is 0, with a middle beat parked when it
is 1, and in free traffic when it is 2, so each bit meets every situation once
over its three copies. With a beat parked every feeder is
held as well, and after 24 quiet cycles ``STATUS.slots`` must equal the
testbench's own count, which is the commands taken less the TLAST beats taken,
at most ten. The count is read before the flip, after it and after the parked
beat is taken, so a slot freed early, late or not at all fails the test. The
port must not change for four cycles after the flip. After every flip
``CNT_CORR`` must read exactly 1 with no log and no uncorrected count, and the
run ends with every beat exact and the end registers of a clean run.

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
``output_last``     ``u_ctl.u_drain`` TLAST of the output register   See ``review_out_last``
``retire_voted``    ``u_ctl.u_drain`` voted retire valid, slot and   See ``review_retire``
                    last-beat bit
==================  ===============================================  ==============================

The last two classes are used only by ``review_out_last`` and
``review_retire``, which check their own outcomes. Each class takes its first
pattern that matches, so ``retire_voted`` takes registers named ``drn_ret*``
if the drain ever keeps the fields apart, and otherwise the voted words.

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
                row for 18 rows. A result-altering flip must be detected. Then
                one bit is forced for one cycle inside the alignment, adder and
                rounding steps, 16 rows each, and that step's own check must
                flag every row.
``cell_dp``     SoftFloat comparison on the directed corners and random vectors
                of ``gen_cell_dp.py``, then silent random operations. Every bit
                of every register flipped for seven operations. A
                result-altering flip no check catches fails unless waived in
                ``flip_waivers.txt``, and at least one flip must be caught by
                the adder's top bits. Forced faults inside the alignment,
                adder, normalization and rounding steps as for ``cell_lp``.
``mul_lp``      All 2^24 operand pairs, every Booth digit pattern and random
                products with random enables against the integer product and its
                residue. Every flop bit flipped in M1 and P0 with four operand
                sets, and a changed product without an error bit fails.
``mul_dp``      Random products with the step enables toggling against a
                128-bit product and its residue. Every register bit flipped for
                18 operand sets, with the faulty value predicted from the
                testbench's own digits. An escape outside the classes of the
                design document fails.
``stage``       One DP ``erm_stage`` at 3 lanes (stage 5) driven from its ports,
                results from SoftFloat through ``gen_stage.py``, with parity and
                tag faults injected at the ports and the records, failed bit
                and flags predicted by the testbench. Nothing inside the stage
                is flipped.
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
Yosys (``read_slang`` with the hierarchy kept, ``proc``), reading each lane
cell module once and expanding the instance tree itself, with paths as
Verilator names them (for example ``u_ctl.u_drain.drn_out_data``). ``dv/fault/erm_targets.py``
sorts the list with ``dv/fault/erm_classes.txt`` into the datapath and control
populations and into register classes. Every register must match exactly one
pattern and every pattern of the build must match a register. A class is
``checked`` when a check of the interface document covers it, and ``gap``
otherwise, with the reason. The result port register (``drn_out_*``, data,
TUSER and TLAST) is the class ``output_register``. The block cannot see a flip
there, so it counts as detected only when the beat fails the sink's parity
check. The voted retire valid, retire slot and last-beat bit beside it are
fields of the drain's voted control words, so they are in ``drain_voted``. In
the voted classes (``seq_voted``, ``drain_voted``, ``chk_voted``,
``staging_control``, ``reset``) a flip must end as no effect. ``u_ctl.u_chk.sh_t``, a variable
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
(LP) or ``dp_random`` (DP) with 10% operand stalls, and flips one bit. The
result port is ready in every cycle, except in every fourth trial (trial
numbers 2, 6, 10 and so on), where TREADY is low in half the cycles
(``+stallevery=4 +stallpct=50``), so rows wait in the result FIFO and on the
port when the flip lands. The stalled trials lie between the class draws and
take nothing from the campaign's random generator, so the ready trials flip the
same bits at the same cycles as a campaign without backpressure. The control population is drawn in 20% of the trials.
Three trials in four draw the bit uniformly over the bits of the population,
and only these count in the population figures. Every fourth trial draws a
register class first (``+classevery=4``). A register with a window is flipped
while a row copy is in it, and other registers at a cycle drawn over the
workload (over the stalled workload in a stalled trial). Trial 0 runs without a
flip, once with the port ready and once stalled, and both must be exact. Every beat is compared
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
                clear, a missing or extra beat, TVALID dropped without a
                handshake, or no beat for 400 cycles
==============  ================================================================

A beat that changes while it is stalled is not a silent outcome here, because
the receiver takes the beat only at its handshake and checks it there. The
trial's detail line counts such beats. The sink's own count of parity errors
must equal the campaign's in every trial, or the trial fails.

A flip is result-altering unless it had no effect, and it is detected when it
was corrected, poisoned or received. The figure of a population is detected
over result-altering flips, with its one-sided 95% Clopper-Pearson lower bound.
The requirement is met when the lower bound of the datapath population is at
least 99%. The replay latency of a corrected trial runs from the cycle the
first check record fired (the cycle before the restart for an issue history
error) to the cycle the restarted row's beat is taken. The limit of 48 cycles
holds only with the port ready, so the worst latency of the stalled trials is
printed apart and not held to it. ``dv/fault/erm_report.py`` prints the counts
of each population and class, the figures, the miss list and the worst replay
latency, and fails when the log is incomplete, a trial line cannot be parsed,
the fault-free trial is not exact, a trial ran with the wrong port setting, or
a flip is refused.

With the port ready every beat passes the FIFO on its bypass, so a FIFO flip in
a ready trial has no effect. The report gives the trials of ``result_fifo`` and
``output_register`` with the port ready and stalled, their share of all trials
and their outcomes, and lists every output register flip that ended other than
received or without effect.

==================================  ======================  ===========================================
Target                              Trials                  Fails when
==================================  ======================  ===========================================
``make faults-short``               300 per build, seed     A silent flip lands in a checked class, an
                                    101                     output register flip is not received, a
                                                            ready replay is later than 48 cycles or
                                                            has no latency, or no trial was corrected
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
``sym``         Two copies of ``erm_dpas``, LP, 2 lanes,    30 (1      abc bmc3,    Lane cell replaced   S1 to S6
                1 or 2 stages, 3 slots, 8-row FIFO, 24-row  stage),    covers       by a fixed function
                hold RAMs                                   34 (2      smtbmc       in both copies
                                                            stages)    yices
==============  ==========================================  =========  ===========  ===================  ===========

The targets are ``make formal-mul-<proof>`` for the four LP multiplier proofs,
``make formal-mul8-<proof>`` for the five DP ones, and ``make formal-port``,
``make formal-drain``, ``make formal-seq`` and ``make formal-sym``.

``make formal`` runs 72 tasks, and each must end in PASS. The last run
(``make -j2 formal``) passed all of them in 43 minutes, on the 8-core machine
beside other builds at a load average near 30. The table gives each task's
time as SymbiYosys reports it (its "Elapsed clock time"). The tasks of one
``.sby`` file start together and share the job slots, so a time can include
waiting. The symmetry tasks at two stages are the slowest, and the longest
task was ``sym_row2_prove`` at 681 s. Before they were added, the longest
task of the clean-clone ``make ci`` run took 264 s.

==============  ==============================================================================
Proof           Task and seconds
==============  ==============================================================================
LP multiplier   ``booth_enc_cover_w6`` 8, ``booth_enc_cover_w8`` 9, ``booth_enc_prove_w12`` 8,
                ``booth_enc_prove_w5`` 4, ``booth_enc_prove_w6`` 5, ``booth_enc_prove_w8`` 7,
                ``booth_pp_cover_w6`` 208, ``booth_pp_cover_w8`` 209, ``booth_pp_prove_w5`` 6,
                ``booth_pp_prove_w6`` 14, ``booth_pp_prove_w8`` 208,
                ``csa_tree_cover_w12_cut`` 156, ``csa_tree_cover_w6_cut`` 155,
                ``csa_tree_cover_w8_cut`` 156, ``csa_tree_prove_w12_cut`` 152,
                ``csa_tree_prove_w12_end`` 155, ``csa_tree_prove_w6_cut`` 11,
                ``csa_tree_prove_w6_end`` 11, ``csa_tree_prove_w8_cut`` 21,
                ``csa_tree_prove_w8_end`` 23, ``mul_slice_cover_w6`` 94,
                ``mul_slice_cover_w8`` 95, ``mul_slice_prove_w6`` 68,
                ``mul_slice_prove_w8`` 495
DP multiplier   ``booth8_enc_cover_w53`` 10, ``booth8_enc_cover_w8`` 9,
                ``booth8_enc_prove_w12`` 7, ``booth8_enc_prove_w5`` 5,
                ``booth8_enc_prove_w53`` 9, ``booth8_enc_prove_w6`` 6,
                ``booth8_enc_prove_w8`` 7, ``booth8_pp_cover_w6`` 233,
                ``booth8_pp_cover_w8`` 233, ``booth8_pp_prove_w5`` 3,
                ``booth8_pp_prove_w6`` 16, ``booth8_pp_prove_w8`` 232,
                ``csa_dp_cover_m1_w3`` 45, ``csa_dp_cover_m2_full`` 45,
                ``csa_dp_prove_m1_w2`` 7, ``csa_dp_prove_m1_w3`` 26,
                ``csa_dp_prove_m2_full`` 41, ``csa_dp_prove_row_full`` 45,
                ``pair_dp_cover_w6`` 6, ``pair_dp_prove_w6`` 5, ``mul_dp_cover`` 115,
                ``mul_dp_prove`` 217
Port            ``port_cover`` 4, ``port_prove`` 3
Drain           ``drain_full_acc`` 19, ``drain_full_count`` 14, ``drain_small_acc`` 25,
                ``drain_small_count`` 5, ``drain_small_cover`` 20, ``drain_small_port`` 6,
                ``drain_small_retire`` 9, ``drain_small_watch`` 15
Sequencer       ``seq_full_order`` 13, ``seq_full_own`` 13, ``seq_small_cover`` 20,
                ``seq_small_fill`` 12, ``seq_small_order`` 10, ``seq_small_own`` 12,
                ``seq_small_progress`` 25, ``seq_small_vote`` 13
Symmetry        ``sym_column2_cover`` 544, ``sym_column2_prove`` 537,
                ``sym_column_cover`` 381, ``sym_column_prove`` 228, ``sym_row2_cover`` 416,
                ``sym_row2_prove`` 681, ``sym_row_cover`` 442, ``sym_row_prove`` 250
==============  ==============================================================================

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
S1        Reset in the first cycle      Not asserted, as A4                   Every ``sym`` cover task
          only, no APB access                                                 starts from it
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

Some scope limits are not input rules and have no assertion. The drain proof
holds the ISN at zero and builds the arrival parity from the data with single
flip inputs. The sequencer proof builds commands with their reserved bits
clear, ties ``reg_enable`` high and never restarts. The symmetry proof's S2,
S4, S5 and S6 fix one short instruction, the operand bits and the start state.
The unit and top-level tests cover these cases.

Each proof's properties are also concurrent assertions in the bound checkers,
which the unit tests and the top-level builds compile. The table gives the
twins of the drain, sequencer and port tasks. The multiplier proofs have theirs
in the multiplier checkers (for example ``a_rows``, ``a_pair_offset``,
``a_rows_m1``, ``a_cut_m1``, ``a_pair_m2`` and ``a_wrap``), and the symmetry
proof's checker runs as it is in ``unit-sym``.

==================  =====================================================================
Task                Twins in the bound checkers
==================  =====================================================================
``port``            ``erm_stage_buf_sva``: ``a_a_ready_full`` and its B and C twins,
                    and for each port p ``g_twin[p].a_twin_write``,
                    ``a_twin_write_fields`` (slot, beat, data and parity of every kept
                    beat) and ``a_twin_events`` (done, short, long, bad and stray
                    against the reference framing), ``a_vote_quiet``
``small_acc``,      ``erm_drain_sva``: ``a_exp_pointer``, ``a_acc_expected``
``full_acc``
``small_count``,    ``erm_drain_sva``: ``a_stored_exact``, ``a_cred_sum`` (credits
``full_count``      available, credits out and beats held add up to the FIFO rows),
                    ``a_fifo_count``
``small_watch``     ``erm_drain_sva``: ``a_beat_fields``, ``a_beat_slot``,
                    ``a_beat_data`` over a reference queue of every beat taken
``small_retire``    ``erm_drain_sva``: ``a_retire_exact``, ``a_retire_last``
``small_port``      ``erm_drain_sva``: ``a_r_hold``, ``a_r_stable``, ``a_vote_quiet``
``small_own``,      ``erm_seq_sva``: ``a_alloc_free``, ``a_alloc_key``, ``a_slots_count``
``full_own``
``small_fill``      ``erm_seq_sva``: ``a_afill_hold`` and its B and C twins,
                    ``a_afill_key`` and its twins
``small_order``,    ``erm_seq_sva``: ``a_issue_order``, ``a_issue_next_row``,
``full_order``      ``a_cred_once``, ``a_cred_first_row``
``small_progress``  ``erm_seq_sva``: ``a_issue_progress``
``small_vote``      ``erm_seq_sva``: ``a_vote_agree``, ``a_vote_quiet``
==================  =====================================================================

As a planted fault, run by hand on a copy of ``erm_stage_buf_frame.v`` and
built with ``tb_stage_buf``, the beats of a long packet past the beat count
were written, and the run failed on ``g_twin[2].a_twin_events``.

The order and progress twins keep a reference pointer at the row after the
last one issued, or at the row of a checker restart, because the proof has no
restarts. A restart also clears the progress count. The vote twins
(``a_vote_agree``, ``a_vote_quiet``) assert that the copies never disagree and
no repair is made, so they hold only without an upset. They carry the same
disable as the other assertions of their checker. ``unit-stage_buf`` and the
top-level fault and review tests switch every checker off around their flips,
but ``unit-seq``, ``unit-drain`` and ``unit-drain_wait`` upset voted copies
with the checkers on, so they pass ``+erm_upsets`` (``dv/unit/unit.mk``),
which switches the vote twins alone off in those runs. ``a_vote_fix_exact``
stays beside them and checks that every disagreement is repaired in the next
cycle.

Symmetry
~~~~~~~~

The symmetry proof (``dv/formal/sym``) runs two copies of ``erm_dpas`` side by
side from reset, with 2 lanes and either 1 stage (tasks ``column_*`` and
``row_*``) or 2 stages (``column2_*`` and ``row2_*``). Copy 2 gets the same
command, the same handshake timing and the same A stream as copy 1, but either
lanes 0 and 1 of every B beat and C row exchanged (column tasks) or rows 0 and
1 of A and C exchanged (row tasks, a two-row instruction). ``sym_check.sv``
compares the result streams cycle by cycle. With two stages the proof also
takes in the skew registers of A and the sideband from stage 0 to stage 1, the
partial sum and its parity passed from one stage to the next, and B beats 0
and 1 loaded into the banks of their own stages.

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
* S4. Operand bits outside the two lanes and the stages are zero, and inside
  them only bit 0 of every byte is free.
* S5. In the row tasks, rows 0 and 1 lie inside the instruction.
* S6. Registers and RAM rows without reset start at zero in both copies
  (``setundef -init -zero``), so the copies stay alike bit for bit.

Only S3 is a rule that a requester must keep, and it is asserted in the
staging checker (see "Assumptions"). S1 is the start of every proof, and S2,
S4, S5 and S6 limit the proof's scope and have no assertion.

The covers reach the last beat of an instruction, of a legal unpoisoned
two-row instruction with C, and of a beat whose data differs between the
copies. With no stall a one-row instruction leaves its last beat in cycle 28
and a two-row one in cycle 29 with one stage, and in cycles 32 and 33 with two
stages, so the depths of 30 and 34 take in one whole instruction without
stalls. An instruction slowed by stalls may end past the depth and is then
checked only up to it. Because of S4 and S6, a leak of never-written RAM or
register contents into a result is not seen, and because the cell never raises
a check, replay, poison and the drain wait are not exercised.

The two-stage tasks see faults that one stage cannot hold. As a planted fault,
run by hand with SymbiYosys on a copy of the RTL and not part of ``make
formal``, bit 0 of lane 0's partial into stage 1 was XORed with bit 0 of lane
1's, and ``column2_prove`` failed on the data rule.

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

Many checker covers are reached only when a bit has been flipped, because they
watch a check firing. Around every flip the testbenches switch the checkers'
assertions off with ``$assertcontrol(4, 255, 5)`` (off, every assertion type,
the assert and assume directives) and on again with control 3. Verilator
applies this to the whole model and ignores a scope argument, but it leaves
the cover directives running, so the covers keep counting what the flips set
off. Note that ``$assertoff`` would stop the covers as well. The scoped pause
of ``a_cnt_corr_step`` in ``unit-apb_regs`` therefore pauses every assertion of
that testbench for two cycles.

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
``dv/mutants/draw.sh`` draws candidate lines with ``shuf`` and a fixed seed,
and ``dv/mutants/operators.py`` lists the candidates and picks each line's
operator from a hash of the seed, file and line. The first draw took 15 lines
from the control files and 15 from the datapath files. Later draws use new
seeds and only add rows: replacements for rows whose lines were removed, the
residue lines of the LP cell, the DP cell files, and 4 lines of ``erm_stage.v``
(control) beside 4 of the DP multiplier and adder (``erm_mul_dp.v``,
``erm_booth8_enc.v``, ``erm_booth8_pp.v``, ``erm_fma_dp_add.v``). The table
header names each draw's seed and rows. ``erm_dpas.v``, ``erm_ctl.v`` (wiring
and the control part's instances only) and the RAM and reset wrappers are not
drawn.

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

A candidate is a logic line with at least one operator that applies. Comments,
declarations, port and parameter lists, instance headers, assertion lines,
reset branches, lines with tabs and named generate blocks are skipped.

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

Stage testbench
~~~~~~~~~~~~~~~

The rows of ``erm_stage.v`` run against ``unit-stage`` (``dv/unit/stage``),
because the stage is otherwise reached only by the top-level tests. It drives
one DP stage of 3 lanes at stage 5 from its ports, so the record tree has a
padded leaf and the A slice is not the first. Each row's results come from
SoftFloat through ``gen_stage.py``, which takes the corner cases and reference
of ``gen_cell_dp.py`` for lane 0 and random B and C for the other lanes with
the same A. The testbench puts faults on the ports and predicts what the stage
must do with them: sideband parity (rows and bubbles), a wrong B tag or tag
parity, A parity inside and outside the stage's slice, B parity in the selected
bank, partial parity, flags parity, and the failed bit coming in. The other
bank always holds noise with random parity and tag. Every cycle it compares
the sideband and A skew, the record of every step (lowest lane, lowest type),
and for every row the lane results and their parity, the flags, the failed bit
and the flags parity. The bound checkers of the stage and the DP cell are
compiled in. A fault class that is never injected fails the run. No register
inside the stage is flipped, so the control parity check and the cell's
residue checks raise nothing in this test. On a copy of the tree whose file
list leaves the bound checkers out, ``make mutants MUT_ARGS="m50 m51 m52 m53"``
still kills all four stage rows, so the testbench's own checks see them.

============================  =====================================================================
``make unit-stage``           Result
============================  =====================================================================
Rows                          3,116 (116 directed, 3,000 random), all compared
Records                       1,452, each equal to the prediction
Build and run                 3.5 minutes (2.5 minutes of CPU) at ``JOBS=2`` on a loaded machine
============================  =====================================================================

Results
~~~~~~~

The whole table was last run by ``make mutants-record MUT_JOBS=3 JOBS=2``,
with the machine's load average above 20 from other builds.

============================  =====================================================================
Outcome                       Rows
============================  =====================================================================
Killed                        44
Proved equivalent by eqy      1 (m18)
Waived without a proof        1 (m47)
Survived without a waiver     0
Total                         46, run in 84 minutes (5,055 s)
============================  =====================================================================

Two rows survive and are waived. In m18 (``csa_depth + 2`` in
``erm_csa_tree.v``) a level that starts with the output row count has no 3:2
groups and passes its rows through, and ``dv/mutants/m18.eqy`` proves
``erm_mul_slice`` with the LP parameters equal with and without the fault. In
m47 (``erm_fma_dp_norm.v``) the saturated right shift of 255 is replaced by 0.
The saturated shift is reached (by the far-below cases of ``gen_cell_dp.py``
and ``dp_far_below_grid``), but both distances clear the product from the
rounded result, the sticky bit and the residue (design document, section "DP
residue checks"), so the mutant is equivalent. This is not proved formally.

The first draw (seed ``ermine``) cannot be repeated from the repository,
because the draw script it used was not committed and the candidate rules have
changed since.

Check-point probes
------------------

A probe ties one check point of a lane cell off on a copy of ``rtl/`` and
runs the unit tests of ``make test`` against it. Some test must fail, or the
tests would pass just as well without that check. The probes cover every
operand and partial parity, every residue compare, every parity or duplicate
compare of the side registers and the flags parity of both cells. They run in
``make probes``, outside ``make ci``.

``dv/probes/probes.txt`` has one row per check point: the file, the text of the
detection term, its replacement and the tests to run. The replacement forces
the term to no error, either by ``1'b0 &`` in front of it or by ``1'b0`` in
place of one term of an OR, so each probe is a one-line change.
``dv/probes/run_probes.py`` copies ``rtl/`` to ``build/probes/<name>/``, links
``dv/`` and the Makefile beside it, and runs the listed tests with the sampled
arguments of ``make test`` until one fails. An unchanged copy of each unit is
built and run first and must pass. Its objects are copied into every probe
build for each generated file that came out the same, so only the C++ that the
probe changed is compiled. The probe builds leave out the coverage counters,
which cannot change a verdict.

A probe is killed when its test prints ``TEST FAILED``, which includes a failed
assertion and the cycle watchdog. A build error, a crash or a time-out is no
kill. ``make probes`` fails on a probe that is not killed, unless the table
gives the reason why no single fault makes its check the only detector. The
top-level tests, the fault tests among them, were not run on the copies,
because each copy would need a top-level build of its own (about 8 GB for LP).

Forced faults
~~~~~~~~~~~~~

The product resolve, the alignment shifters, the adders, the DP normalizing
shifter and both rounders are combinational. A wrong value out of one of them,
or a flip in the register it feeds, nearly always reaches a later residue check
as well, because the residue that travels beside the data stays correct. For
example, a wrong LP alignment term also fails the adder's check in P3, and a
wrong LP magnitude also fails the rounding check. The flip sweep then cannot
tell whether the step's own check works, and the LP rounding check could be
tied off without any failure of ``unit-cell_lp``.

So both cell testbenches force one bit of a wire inside each of these steps,
on the real RTL, after the flip sweep. The forced value is the wire's value at
the falling edge with one bit inverted, and it is held until the next falling
edge, so the step's registers load it once (the rounding checks see it in the
same cycle). The check of that step must flag every forced row, and the rows
and bits are drawn at random. The rounding points take rows with
a finite normal result, because only those reach the packed word. The phase is
part of every run of the two testbenches, sampled or not. ``+force_rows`` sets
the rows per point (16 by default), and a run with none fails.

====  ================================  ======  ==================================
Cell  Forced wire                       Step    Must be flagged by
====  ================================  ======  ==================================
LP    ``u_align.aln_prod_p0``, slice 0  P0      ``cell_chk_p1`` type 7, resolve
LP    ``u_align.aln_term_p1``           P1      ``cell_chk_p2`` type 7, term residue
LP    ``u_add.add_mag_p2``              P2      ``cell_chk_p3`` type 8
LP    ``u_round.rnd_packed_p3``         P3      ``cell_chk_p3`` type 9
DP    ``u_align.aln_addend_p0``         P0      ``cell_chk_p1`` type 7
DP    ``u_add.add_mag_full_p1``,        P1      ``cell_chk_p2`` type 8
      bits 0 to 164
DP    ``u_norm.nrm_left_p2`` or         P2      ``cell_chk_p3`` type 9, significand
      ``nrm_right_p2``, as selected             residue
DP    ``u_round.rnd_rounded_p3``        P3      ``cell_chk_p3`` type 9, magnitude
                                                residue
====  ================================  ======  ==================================

Results
~~~~~~~

All 39 probes were run with ``dv/probes/run_probes.py`` (the script of ``make
probes``) on this RTL, each against the unit tests of its row in the order
given. The count after "flip sweep" is the number of result-altering flips of
the sampled sweep that no check caught, and the count after "forced" is the
number of forced rows that the step's check did not flag. On the real RTL the
sweeps miss nothing and every forced row is flagged.

===============================  ====  =================  ===============================================
Check point                      Cell  Probe              Result
===============================  ====  =================  ===============================================
A operand parity (M0)            LP    ``lp_apar``        Killed by ``unit-cell_lp``, check vector
                                                          mismatch on an injected parity fault
B operand parity (M0)            LP    ``lp_bpar``        Killed by ``unit-cell_lp``, as above
Partial parity (P0)              LP    ``lp_cpar``        Killed by ``unit-cell_lp``, as above
Multiplier residue (P0)          LP    ``lp_mul_res``     Killed by ``unit-mul_lp``, flop bits undetected
Multiplier residue code 3 (P0)   LP    ``lp_mul_code``    Survived ``unit-mul_lp`` and ``unit-cell_lp``,
                                                          see below
Product side parity (M1)         LP    ``lp_side_m1``     Survived ``unit-cell_lp``, see below
Special-value parity (M1)        LP    ``lp_spec_m1``     Survived ``unit-cell_lp``, see below
Product side parity (P0)         LP    ``lp_side_p0``     Killed by ``unit-cell_lp``, flip sweep (19)
Special-value parity (P0)        LP    ``lp_spec_p0``     Killed by ``unit-cell_lp``, flip sweep (11)
Product resolve residue (P1)     LP    ``lp_resolve``     Killed by ``unit-cell_lp``, forced only (16)
Alignment side parity (P1)       LP    ``lp_aln_par_p1``  Killed by ``unit-cell_lp``, flip sweep (56)
Alignment term residue (P2)      LP    ``lp_aln_res``     Killed by ``unit-cell_lp``, forced (16) and
                                                          flip sweep (1)
Alignment side parity (P2)       LP    ``lp_aln_par_p2``  Killed by ``unit-cell_lp``, flip sweep (16)
Adder magnitude residue (P3)     LP    ``lp_add_res``     Killed by ``unit-cell_lp``, forced only (16)
Adder side parity (P3)           LP    ``lp_add_par``     Killed by ``unit-cell_lp``, flip sweep (21)
Normalization copy compare (P3)  LP    ``lp_add_copy``    Killed by ``unit-cell_lp``, flip sweep (27)
Rounding residue (P3)            LP    ``lp_rnd_res``     Killed by ``unit-cell_lp``, forced only (16)
Flags parity (output register)   LP    ``lp_flags_par``   Killed by ``unit-cell_lp``, flip sweep (10)
A operand parity (M0)            DP    ``dp_apar``        Killed by ``unit-cell_dp``, check vector
                                                          mismatch on an injected parity fault
B operand parity (M0)            DP    ``dp_bpar``        Killed by ``unit-cell_dp``, as above
Partial parity (P0)              DP    ``dp_cpar``        Killed by ``unit-cell_dp``, as above
B triple residue (M1)            DP    ``dp_triple``      Killed by ``unit-mul_dp``, unexplained
                                                          escapes of ``mul_y3_m1`` flips
Product side parity (M1)         DP    ``dp_side_m1``     Killed by ``unit-cell_dp``, flip sweep (26)
Multiplier digit parity (M1)     DP    ``dp_digit_par``   Survived ``unit-mul_dp``, killed by
                                                          ``unit-cell_dp``, flip sweep (48)
Product side parity (M2)         DP    ``dp_side_m2``     Survived ``unit-cell_dp``, see below
Multiplier row parity (M2)       DP    ``dp_row_par``     Survived ``unit-mul_dp``, killed by
                                                          ``unit-cell_dp``, flip sweep (28)
Multiplier residue (P0)          DP    ``dp_mul_res``     Killed by ``unit-mul_dp``, unexplained escapes
Product side parity (P0)         DP    ``dp_side_p0``     Killed by ``unit-cell_dp``, flip sweep (38)
Alignment residue (P1)           DP    ``dp_aln_res``     Killed by ``unit-cell_dp``, forced only (16)
Alignment side parity (P1)       DP    ``dp_aln_par``     Killed by ``unit-cell_dp``, flip sweep (26)
Adder residue (P2)               DP    ``dp_add_res``     Killed by ``unit-cell_dp``, forced only (16)
Adder top bits zero (P2)         DP    ``dp_add_top``     Survived ``unit-cell_dp``, see below
Sum sign copy compare (P2)       DP    ``dp_add_sign``    Killed by ``unit-cell_dp``, flip sweep (1)
Row summary parity (P2)          DP    ``dp_sum_par_p2``  Killed by ``unit-cell_dp``, flip sweep (30)
Normalization residue (P3)       DP    ``dp_nrm_res``     Killed by ``unit-cell_dp``, forced (16) and
                                                          flip sweep (86)
Normalization side parity (P3)   DP    ``dp_nrm_par``     Killed by ``unit-cell_dp``, flip sweep (17)
Rounding residue (P3)            DP    ``dp_rnd_res``     Killed by ``unit-cell_dp``, forced only (16)
Row summary parity (P3)          DP    ``dp_sum_par_p3``  Killed by ``unit-cell_dp``, flip sweep (6)
Flags parity (output register)   DP    ``dp_flags_par``   Killed by ``unit-cell_dp``, flip sweep (5)
===============================  ====  =================  ===============================================

Five probes survive, and for each of them no single fault makes the check the
only detector. The reasons are also in the table.

* ``lp_side_m1``, ``lp_spec_m1`` and ``dp_side_m2``. The parity bit of these
  side registers is carried into the next register with the data and not made
  again, and no logic lies between the two, so a flip here also fails the same
  parity one step later. The earlier check only finds the flip a cycle sooner.
* ``lp_mul_code``. The code 3 never appears in a residue register without a
  fault. One flip turns a residue of 1 or 2 into 3, which ``erm_mod3_add``
  reads as 0, so the expected pair residue moves and the pair compare of the
  same slice fires as well. Only a two-bit fault that turns 0 into 3 is seen by
  the code check alone.
* ``dp_add_top``. A flip that wraps the frame sum by 2^168 keeps the residue of
  the 168-bit sum, but the 165-bit magnitude that P2 registers leaves out the
  top bits, which add 7 * 2^165 (2 modulo 3), so the normalization check fails
  in P3. The top-bit check finds such a flip one cycle sooner.

The multiplier probes ``dp_digit_par`` and ``dp_row_par`` pass ``unit-mul_dp``,
because that testbench accepts an escape of the classes the parity closes, and
are killed by the cell's flip sweep. The sign copy compare is killed by one
flip of the sampled sweep only (``u_add.add_sign_p2``), so a change of the
sampled points could let that probe survive. In ``lp_aln_res`` the one flip
that only the alignment check catches is bit 51, the sign bit, of term 3 in
``aln_term_p2`` on an E5M2 row.

Run time
~~~~~~~~

The forced phase adds 64 short runs to each cell testbench. The figures are
the CPU and wall time that Verilator prints for the testbench in ``make
unit-cell_lp`` and ``make unit-cell_dp``, built as in ``make test``. The wall
time includes the vector generation and the flop listing that the testbench
starts. The machine was shared, and its load (from about 10 to about 30)
moved the times far more than the change did.

================  ===========  ====  ======  ======
Target            Testbench    Load  CPU     Wall
================  ===========  ====  ======  ======
``unit-cell_lp``  Before       10    17.9 s  98 s
``unit-cell_lp``  Before       30    22.3 s  137 s
``unit-cell_lp``  With forces  30    23.6 s  221 s
``unit-cell_dp``  Before       10    17.1 s  99 s
``unit-cell_dp``  Before       30    22.5 s  135 s
``unit-cell_dp``  With forces  30    23.7 s  199 s
``unit-cell_lp``  With forces  15    26.1 s  49 s
``unit-cell_dp``  With forces  15    25.9 s  43 s
================  ===========  ====  ======  ======

The last two rows were measured after the flop listing started to read each
cell module on its own. The probes ran before that change and before
``+force_rows`` was added, which leaves the default run as it was, with the
same RTL.

``unit-mul_lp`` and ``unit-mul_dp`` are unchanged.

The 39 probes were run in three calls of the script. The six multiplier rows
ran first, and ``lp_apar``, ``lp_bpar`` and ``lp_cpar`` next, both without the
copied objects, and the last three also with the coverage counters. The other
30 rows took 53 minutes in one call, three probes at a time at a load of about
30, of which 12 minutes went to the unchanged copies. A probe of a cell then
took 2 to 8 minutes. ``make probes`` was then run again on the five survivors
alone with the reasons in the table. They survived again, and the target
passed.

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

* The result FIFO's parity in a campaign. The stalled trials of the short DP
  campaign hit only unused FIFO words, and the LP campaign has not run with
  stalled trials.
* Formats other than BF16 beyond ``fmt_random``.
* Reset while ``irq`` is high.
* The drain's bounded wait and its type 16 log at the top level, because no
  single flip at the top can lose a row copy (``unit-drain_wait`` only).
* Combinational faults, and two flips in one cycle.
* Proofs with restarts or with ``reg_enable`` low, proofs with an upset, and
  the drain and sequencer beyond their bounded depths. The vote properties show
  only that the copies agree without an upset.
