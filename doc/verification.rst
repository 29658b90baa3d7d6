Ermine-DPAS verification
========================

The top-level testbench drives ``erm_dpas`` through its ports only. Every
expected result comes from the reference model, which writes one vector file per
test, and the testbench replays the file's stimulus and compares every result
beat bit for bit. The bound checkers of ``rtl/sva`` are compiled in, so a
failing assertion also ends the run. One testbench source serves both builds.
Its top, ``erm_tb_top``, takes ``VARIANT`` and ``LANES``, passes them to the
block and the fault injector, and sizes the A and C ports from them. The LP
tests share one Verilator binary, the DP tests (named ``dp_*``) another, and the
tests of a build differ only in their plusargs and vector file.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/erm_tb_pkg.sv``
     - Beat types and the vector file reader, which also works out the
       ``PROTO_STATUS`` bits that a stimulus must set
   * - ``dv/tb/erm_tb_feeder.sv``
     - Source for one input port (command, A, B or C) with random TVALID gaps
   * - ``dv/tb/erm_tb_sink.sv``
     - Result port sink with random TREADY, checks that the block holds
       TVALID and the beat stable until the handshake
   * - ``dv/tb/erm_tb_scoreboard.sv``
     - In-order comparison of every result beat with the expected R lines
   * - ``dv/tb/erm_tb_apb.sv``
     - APB4 requester with ``read`` and ``write`` tasks that check
       ``PSLVERR`` and zero wait states
   * - ``dv/tb/erm_tb_fault.sv``
     - Fault injector: single-bit flips by hierarchical name, the issue log
       that names the hit row, and the replay and poison checks
   * - ``dv/tb/erm_tb_top.sv``
     - Clock, reset, the block, the test sequences and the watchdog

The four feeders run independently. Each one sends its own port's beats in file
order, so an operand port can run ahead of the command port and the others,
exactly as an execution unit may. A feeder follows the AXI4-Stream rules: once
TVALID is high the beat stays unchanged until TREADY, and TVALID drops only at
a handshake or in reset. Between beats a feeder inserts a gap cycle with the
probability given by ``+stall``, and the sink drops TREADY with the probability
given by ``+rstall``. Every port has its own xorshift generator seeded from
``+seed``, so a run is repeatable and one port's stalls do not shift another's.
While a feeder is idle it inverts its data and TID every cycle, so a beat that
the block takes without TVALID does not go unnoticed.

The scoreboard holds the expected beats in command order. For each beat taken
on the result port it compares the 512 data bits, the 16 TUSER bits and TLAST.
The first eight mismatches are printed with the instruction index (counted from
zero in file order), the row, and up to four differing lanes with the expected
and seen values. Lanes are 32 bits in the LP build (lane l at bits
``32l+31:32l``) and 64 bits in the DP build (bits ``64l+63:64l``), and the
scoreboard also reports non-zero data above the last lane.

A run ends with a summary of beat counts, cover counts and error counts, and the
last line the testbench prints is ``TEST PASSED`` or ``TEST FAILED``. Verilator
adds its own ``$finish`` line after it. A missing or malformed vector file, an
unknown mode and a watchdog expiry all fail the test.

Reset at the start of every test falls before the first clock edge and is
checked like any other (see "Reset in traffic" below).

Watchdog
~~~~~~~~

Two limits end a run that hangs. The test fails when no result beat is taken for
``+idlecycles`` cycles (4,000 by default) while expected beats or operand beats
are outstanding,
and when the run passes ``+maxcycles`` cycles (2,000,000 by default).

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+vec=<path>``
     - none
     - Vector file
   * - ``+mode=<name>``
     - ``stream``
     - ``stream``, ``proto``, ``reset``, ``apb``, ``rate`` or ``fault``
   * - ``+seed=<n>``
     - 1
     - Seed of the stall generators
   * - ``+stall=<percent>``
     - 0
     - Gap probability on each input port
   * - ``+rstall=<percent>``
     - 0
     - Probability of TREADY low on the result port
   * - ``+idlecycles=<n>``, ``+maxcycles=<n>``
     - 4,000, 2,000,000
     - Watchdog limits
   * - ``+reset1=<n>``, ``+reset2=<n>``
     - a third and two thirds of the instructions
     - Reset points of the reset test, as completed instructions
   * - ``+instrs=<n>``
     - 6
     - Instructions of traffic in the register test
   * - ``+fault=<name>``
     - ``transient``
     - ``transient``, ``double``, ``hold``, ``cell`` or ``cell_double`` in
       the fault mode
   * - ``+passes=<n>``
     - 1
     - Replays of the vector file in the fault mode
   * - ``+gapmin=<n>``, ``+gapmax=<n>``
     - 100, 300
     - Range of cycles between two faults

Vector files
------------

The reference model (``dv/model/erm_gen.py top``) writes one text file per
test to ``<build>/vectors/<test>.vec``. Fields are separated by white space, and
hex values are written without ``0x``, most significant digit first, as
Verilog ``%h`` prints them. A line that starts with ``#`` is a comment.

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
     - Meaning
   * - ``T <name>``
     - test name
     - First line of the file
   * - ``I <cmd>``
     - 16 hex digits
     - Starts an instruction block. Every line up to the next ``I`` belongs
       to it.
   * - ``A <tlast> <tid> <data>``
     - 0 or 1, 2 hex digits, 64 (LP) or 128 (DP) hex digits
     - One A beat
   * - ``B <tlast> <tid> <data>``
     - 0 or 1, 2 hex digits, 128 hex digits
     - One B beat
   * - ``C <tlast> <tid> <data>``
     - 0 or 1, 2 hex digits, 128 (LP) or 64 (DP) hex digits
     - One C beat
   * - ``R <tlast> <tuser> <data>``
     - 0 or 1, 4 hex digits, 128 hex digits
     - One expected result beat, in order

The feeder sends the commands in file order, and each operand port sends its
own beats in file order regardless of the other ports. Malformed packets (short,
long and stray) are simply the beats listed, and a C packet sent with a
``c_zero`` command is listed in that command's block. Expected beats are exact.
A poisoned beat has zero data and TUSER ``poison`` set, keeps its row and tag,
and its row's flags are not accumulated.

Before a run the testbench frames each operand stream itself, following the
interface document, section "Operand flow and ordering": every packet is matched
with the oldest instruction still waiting for that port, a first beat with
another TID makes a stray, and the beat count against M (A and C) or the B count
of the build (8 or 4) makes a short or long packet. Whether a command is illegal
also depends on the build, since the format codes differ. This gives the
``PROTO_STATUS`` value the block must end with, and it also catches a vector
file with a packet that no instruction would take, which would otherwise hang
the port.

Running
-------

``dv/tb/top.mk`` is included by the Makefile. ``make top-build-lp`` builds
``$(BUILD)/top/obj/erm_tb_top`` from ``rtl/erm_dpas_lp.f``,
``rtl/sva/erm_dpas_lp_sva.f`` and ``dv/tb/files.f`` with the project's Verilator
flags (``--assert``, ``--x-initial unique``, ``--x-assign unique``).
``make top-build-dp`` builds ``$(BUILD)/top_dp/obj/erm_tb_top`` from
``rtl/erm_dpas_dp.f``, ``rtl/sva/erm_dpas_dp_sva.f`` and the same testbench
files with ``-GVARIANT=1 -GLANES=4`` on the testbench top, and ``make
top-build`` builds both. ``make top-run-<test>`` builds only the binary of the
test's build, makes the test's vector file with the model's rule, runs the
binary with ``+verilator+rand+reset+2`` in ``$(BUILD)/top/<test>/`` (LP) or
``$(BUILD)/top_dp/<test>/`` (DP), keeps ``run.log`` there, and fails unless the
run exits with status 0 and its last testbench line is ``TEST PASSED``. ``make
top-tests`` runs every test of both builds and counts the failures, and ``make
test`` runs them with the unit tests. For example::

    make top-run-bf16_stall BUILD=build/tb
    make top-run-dp_stall JOBS=3

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Mode and vectors
     - Plusargs
     - Checks
   * - ``bf16_directed``
     - ``stream``, ``bf16_directed``
     - ``+stall=10 +rstall=10``
     - Directed BF16 cases of ``dv/tests/cases/bf16_directed.txt``: infinity
       times zero, cancellation, denormals with both flush modes, overflow,
       NaNs and the sign of zero
   * - ``bf16_random``
     - ``stream``, ``bf16_random``
     - ``+stall=10 +rstall=10``
     - Random BF16 instructions of 1 to 8 rows, some with C = 0
   * - ``fmt_random``
     - ``stream``, ``fmt_random``
     - ``+stall=10 +rstall=10``
     - Random instructions over BF16, FP16, E4M3, E5M2 and INT8 with random
       modes
   * - ``bf16_stall``
     - ``stream``, ``bf16_stall``
     - ``+stall=30 +rstall=30``
     - Heavy back-pressure on every port at once, every result correct
   * - ``proto_errors``
     - ``proto``, ``proto_errors``
     - ``+stall=10 +rstall=10``
     - Illegal commands, short and long packets on every port, strays with a
       wrong TID, C packets sent with ``c_zero`` commands
   * - ``reset_mid``
     - ``reset``, ``reset_traffic``
     - ``+stall=10 +rstall=10``
     - Two resets in the middle of traffic, then the resend
   * - ``apb``
     - ``apb``, first 6 instructions of ``bf16_directed``
     - none
     - Registers, unmapped accesses, interrupt, counters, ``CTRL.enable``
   * - ``rate``
     - ``rate``, ``rate``
     - none, stalls forced off
     - MAC rate of 1,000 back-to-back repeat-8 BF16 instructions
   * - ``fault_transient``, ``fault_double``, ``fault_hold``
     - ``fault``, ``bf16_random``
     - ``+stall=10 +rstall=0 +passes=4``
     - See "Fault injection" below
   * - ``fault_cell``, ``fault_cell_double``
     - ``fault``, ``fmt_random``
     - ``+stall=10 +rstall=0 +passes=8``
     - See "Cell register flips" below

The DP build has the same tests on binary64 and binary32 vectors.

.. list-table::
   :header-rows: 1

   * - Test
     - Mode and vectors
     - Plusargs
     - Checks
   * - ``dp_directed``
     - ``stream``, ``dp_directed``
     - ``+stall=10 +rstall=10``
     - Directed cases of ``dv/tests/cases/dp_directed.txt``: infinity times
       zero (also with a flushed zero and with a quiet NaN addend), exact
       cancellation and the sign of zero, denormal results flushed and
       honored, the overflow and underflow thresholds of both formats, NaN
       propagation to the canonical quiet NaN, binary32 with its own flags and
       junk in the high halves, and binary64 and binary32 instructions back to
       back
   * - ``dp_random``
     - ``stream``, ``dp_random``
     - ``+stall=10 +rstall=10``
     - Random binary64 and binary32 instructions of 1 to 8 rows with random
       flush modes, some with C = 0
   * - ``dp_stall``
     - ``stream``, ``dp_stall``
     - ``+stall=30 +rstall=30``
     - 30% stall on every port at once
   * - ``dp_proto_errors``
     - ``proto``, ``dp_proto_errors``
     - ``+stall=10 +rstall=10``
     - As ``proto_errors``, with the LP formats among the illegal commands and
       B packets counted against 4 beats
   * - ``dp_reset_mid``
     - ``reset``, ``dp_reset_traffic``
     - ``+stall=10 +rstall=10``
     - As ``reset_mid``
   * - ``dp_apb``
     - ``apb``, first 6 instructions of ``dp_directed``
     - none
     - As ``apb``, with ``CONFIG`` reading 0x0A080401
   * - ``dp_rate``
     - ``rate``, ``dp_rate``
     - none, stalls forced off
     - FMA rate of 1,000 back-to-back repeat-8 binary64 instructions
   * - ``dp_fault_transient``, ``dp_fault_double``, ``dp_fault_hold``
     - ``fault``, ``dp_random``
     - ``+stall=10 +rstall=0 +passes=6``
     - As the LP fault tests, without the cell result target
   * - ``dp_fault_cell``, ``dp_fault_cell_double``
     - ``fault``, ``dp_random``
     - ``+stall=10 +rstall=0 +passes=12``
     - As the LP cell fault tests

Random DP operands are drawn per instruction from one of three exponent
windows, so that a chain of eight FMAs stays interesting. Most instructions
keep A and B near 1. A fifth puts the products near the bottom of the normal
range, where flush and underflow matter, and a fifth near the overflow
threshold. A few values are zeros and denormals, and a quarter of the
instructions also draw infinities, NaNs and the largest value. The high half of
every binary32 operand holds random bits, which the block must ignore.

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Corner case
     - LP test (instruction)
     - DP test (instruction)
   * - Infinity times zero inside one dword
     - ``bf16_directed`` (``inf_times_zero``, ``inf_times_flushed_zero``)
     - ``dp_directed`` (``dp_inf_times_zero``, ``dp_inf_times_flushed_zero``),
       one FMA per stage
   * - Total cancellation across one stage's products
     - ``bf16_directed`` (``cancel_products``, ``cancel_products_czero``)
     - ``dp_directed`` (``dp_cancel_exact``, ``dp_cancel_across_stages``), the
       product against the incoming partial
   * - Results that are denormal under flush mode
     - ``bf16_directed`` (``denormal_out_flush``, ``denormal_rounding_flush``)
     - ``dp_directed`` (``dp_denormal_out_flush``,
       ``dp_denormal_out_flush_to_normal``, ``dp_fp32_denormal_modes``)
   * - A second fault during a replay
     - ``fault_double``
     - ``dp_fault_double``
   * - Reset with every port stalled mid-instruction
     - ``reset_mid``
     - ``dp_reset_mid``

Checks common to the traffic tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream, proto, reset and rate modes compare every result beat. When the
traffic has drained they wait 64 cycles for stray beats and then read the
registers that no fault injection should touch.

.. list-table::
   :header-rows: 1

   * - Register
     - Expected
   * - ``STATUS``
     - 0x1 (idle, no slot in use)
   * - ``CNT_RETIRED``
     - Instructions since the last reset
   * - ``FLAGS``
     - OR of the flags of every TLAST beat since the last reset
   * - ``PROTO_STATUS``
     - The value worked out from the stimulus (zero for clean tests)
   * - ``INT_STATUS``
     - ``proto`` set exactly when ``PROTO_STATUS`` is non-zero
   * - ``ERRLOG0``, ``CNT_CORR``, ``CNT_UNCORR``
     - 0

Protocol errors
~~~~~~~~~~~~~~~

In ``proto`` mode the stimulus itself is checked first. Its ``PROTO_STATUS``
must include ``illegal``, ``a_short``, ``a_long``, ``b_short``, ``b_long``,
``c_short``, ``c_long`` and ``c_stray``, and the stray bit of A or B for a
packet with a wrong TID. Otherwise the test fails, because it would not cover
what it claims. At the end ``PROTO_STATUS`` must equal the worked-out value
bit for bit, and at least one poisoned beat must have been seen.

Reset in traffic
~~~~~~~~~~~~~~~~

The reset test plays ``reset_traffic`` with 10% stalls. When the given number of
instructions has completed, the test looks for a point where every port is
stalled in the middle of an instruction: a command is waiting for
``s_cmd_ready``, the A, B and C packets are all open (some beats sent, TLAST
not yet), and an instruction's result beats are cut in two, so that rows
already taken must come again. After 400 cycles it drops the waiting command,
after 800 it settles for one open operand packet and cut results, and after
1,200 for one open operand packet. Every feeder and the sink then stop for
four cycles, so beats already presented stay valid and a result beat waits at
the port, and ``rst_n`` is driven low for six cycles at a falling clock edge.
At every second reset, starting with the first, ``rst_n`` falls in the access
phase of an APB write of 0x7 to ``INT_ENABLE``. The test fails unless at least
one of its resets found all three operand packets open, and one found the
command, the three operand packets and a result beat all stalled. The test
checks that every ready output, ``m_r_tvalid`` and ``irq`` are low just after
``rst_n`` falls, at every falling edge while it is low, and between the first
and second rising edges after it rises.

After the second rising edge with ``rst_n`` high the command feeder presents
the first command to resend and the A, B and C feeders their first beats. The
APB requester starts a read of ``ID`` after a reset that cut a write, and a
write of 0x5 to ``INT_ENABLE`` after the others. The interface document
(section "Clock and reset") makes the cycle after the third edge the first
cycle out of reset, so the test checks that every ready output is still low in
the cycle before it and that the command is taken in exactly that first cycle.
The APB access must complete there with no wait state. The read must return
0x44504153, ``INT_ENABLE`` must then read 0 (the cut write had no effect), and
the first-cycle write must read back as 0x5. The A and B beats, and the C beat
when the command has C, must be taken within 16 cycles, since they wait for
the command's slot.

Every instruction whose TLAST beat had not been taken is then resent from the
start of its packets, and the scoreboard rewinds to its first row, so rows that
had already left are expected again. The whole sequence runs at two points, a
third and two thirds of the way through the file, and the registers are checked
at the end against the instructions since the second reset.

Registers
~~~~~~~~~

The ``apb`` test runs these steps in order.

1. Every register reads its reset value, ``CONFIG`` reads 0x0A081000 (LP) or
   0x0A080401 (DP), and ``irq`` is low.
2. ``INT_ENABLE`` and ``CTRL`` are written with all ones, with single fields
   and with zero, and read back with reserved bits as zero. A write with
   ``PSTRB`` = 0 and ``PPROT`` = 7 still takes effect.
3. Writes to the read-only registers leave them unchanged, and writing ones to
   each clearable register at zero leaves it at zero.
4. Reads and writes of 13 unmapped addresses (gaps in the map, aliases above
   0x0FF, a misaligned address) complete with ``PSLVERR``, reads return zero,
   and ``INT_ENABLE`` and ``CTRL`` are unchanged.
5. With ``CTRL.enable`` clear, no command or operand beat is taken for 32
   cycles and ``STATUS`` stays idle. After setting it, ``STATUS.idle`` is low
   while results are outstanding.
6. After six instructions ``CNT_RETIRED`` and ``FLAGS`` match the vectors,
   ``FLAGS`` clears on W1C, and every counter reads zero after any write.
7. An illegal command (reserved bit 7, two rows, C = 0, tag 0xA5) with its A and
   B packets returns two poisoned beats, sets ``PROTO_STATUS.illegal`` and
   ``INT_STATUS.proto``, and retires. ``irq`` follows
   ``INT_STATUS & INT_ENABLE`` over four enable settings and drops after both
   status registers are cleared.

The test allows two cycles from the end of a register write to ``irq``.

Rate
~~~~

The ``rate`` test forces both stall plusargs to zero, so the feeders present a
beat in every cycle and the sink is always ready, and it fails if any gap or
result stall is seen. The vector file must hold at least 1,000 instructions, all
BF16 with M = 8. The span is counted from the cycle of the first command
handshake to the cycle of the last result beat, both included, and the rate is::

    rate = rows * 16 * 8 * 2 / (256 * span)

where rows is the number of result beats. The test prints
``MAC rate: X% of peak (256 MACs/cycle)`` and fails below 97.0%. With ten slots
and the 39-cycle issue-to-output latency, a steady 8-row instruction every 8
cycles gives about 8,000 rows in about 8,050 cycles, or 99.4%.

``dp_rate`` does the same with 1,000 binary64 instructions of M = 8. Peak is one
row per cycle, 4 lanes by 8 stages or 32 FMAs per cycle, so the rate is again
rows over span. It prints ``FMA rate: X% of peak (32 FMAs/cycle)`` and fails
below 97.0%. ``make top-run-dp_rate`` measured 8,000 rows in 8,053 cycles, or
99.34%.

Cover points
~~~~~~~~~~~~

Verilator returns zero from ``get_coverage()``, so the testbench counts its own
cover points and prints them in the summary of every run.

.. list-table::
   :header-rows: 1

   * - Count
     - Meaning
   * - ``backpressure cmd``, ``A``, ``B``, ``C``
     - Cycles with TVALID high and TREADY low on the port
   * - ``result stall``
     - Cycles with ``m_r_tvalid`` high and ``m_r_tready`` low
   * - ``tlast``, ``poisoned``
     - TLAST beats and poisoned beats taken
   * - ``nv``, ``of``, ``uf``, ``nx``
     - Beats with each flag set
   * - ``rows 0..7``
     - Beats of each row index
   * - ``resets``, ``open A/B/C packets``, ``open result instructions``
     - Reset test only: resets done, resets with an open packet on each port,
       resets that cut an instruction between its first and last result beat
   * - ``command waiting``, ``result beat waiting``, ``every port stalled``
     - Reset test only: resets with a command presented and not taken, with
       ``m_r_tvalid`` high, and with both of these and all three operand
       packets open

Only a few of them are required: ``proto`` needs a poisoned beat, the reset
test needs an open operand packet at each reset, all three open at one of them
and every port stalled at one of them, and ``rate`` needs zero stalls.

Fault injection
---------------

The fault tests replay ``bf16_random`` four times (DP: ``dp_random`` six times,
which has fewer rows) with the result port always ready. One bit at a time is
flipped in a register that holds a live row. The flip is done in the middle of a
cycle by a hierarchical write, which is read back. We name the hit row from our
own log of ``seq_iss_*`` and the cycle numbering of the design document, and the
test fails when the design's valid bit or sideband disagrees with it. The
expected beats stay the fault-free ones from the model, except where a row must
be poisoned.

.. list-table::
   :header-rows: 1

   * - Test
     - Flips
     - Checks
   * - ``fault_transient``
     - A skew, sideband field, valid and slot bits, cell result, B bank in use,
       flags and failed path, one every 100 to 300 cycles
     - Every beat exact, restart at the hit row, ``CNT_CORR`` per fault,
       ``INT_STATUS.corr``, replay latency from the firing check to the
       replayed beat at most 48 cycles
   * - ``fault_double``
     - A first flip, then a second flip in the replay of the same instruction
     - Poisoned beats (zero data, tag, row, flags of the rows before),
       ``ERRLOG0``, ``ERRLOG1``, ``INT_STATUS.uncorr``, irq, ``CNT_UNCORR``
   * - ``fault_hold``
     - A or C hold RAM row, or held B store entry, of a slot still waiting to
       issue
     - As above. Every row that reads the entry is poisoned, and later
       instructions are exact.

In the DP build the injector uses the DP widths (64-bit A slices and lanes,
8 parity bits per lane, B beat b written to stages 2b and 2b+1) and the DP
step count, in which P3 is step 6 and the stage output is read at step 7. The
DP lane cell's result register is not named in the injector yet, so the DP
tests rotate over the six other live-row targets and the cell result target
stays at zero injections. A name that does not exist in the build stops
the Verilator build of the testbench.

The DP replay is one cycle longer than the LP one because of the third
multiplier step. ``make top-run-dp_fault_transient`` measured a worst replay
latency of 43 cycles over 23 corrected faults, against the limit of 48.

A sideband flip travels on with its row copy through the later stages. The
injector therefore skips that copy, and only that copy, when it looks for the
target of the next flip, instead of failing on the sideband it corrupted
itself.

Bound checkers are switched off from each flip until 64 cycles after its
instruction has left, because Verilator's ``$assertoff`` acts on the whole
model. A single-row second failure is aimed only at a row whose removal leaves
the vector flags known (the last row, or a row that adds no new flag).

Cell register flips
~~~~~~~~~~~~~~~~~~~

The cell tests flip the registers inside the lane cells, which the residue
checks (check types 6 to 9) and the parity of the registers beside them must
catch. We do not name these registers by hand. The build of the testbench runs
``dv/fault/erm_flops.py`` on the design's own file list and
``dv/fault/erm_cell_targets.py`` on its output, which picks the registers of
stage 0 lane 0 by path into four classes and writes two include files into
``$(BUILD)/top/cell`` (DP: ``$(BUILD)/top_dp/cell``). The generator stops the
build when a class matches no register, or when a register's step cannot be
read from its name.

.. list-table::
   :header-rows: 1

   * - Class
     - Registers (path inside the cell)
   * - multiplier
     - ``u_mul.*``, and the cell's own registers read in M1, M2 or P0
   * - aligner
     - ``u_align.*``, and the cell's own registers read in P1
   * - adder
     - ``u_add.*``, and the cell's own registers read in P2
   * - rounder
     - ``u_norm.*`` and ``u_round.*``, and the cell's own registers read in P3

The step suffix of the name gives the step in which the register holds its
row, so a register ending in ``_p1`` is flipped at X + 4s + P1 for stage s. The
carry-save product of the LP multiplier (``slice_s_q``, ``slice_c_q``) has no
suffix and is taken at P0, and the rounder's ``_q`` and ``_out`` registers at
the stage output step. The stage partial and its parity (``rnd_r_*``,
``rnd_rpar_*``) stay out of the classes because the stage partial target
already flips them and their check fires in the next stage.

Each flip goes into a random bit of a random register of the class, in a random
lane of a random stage, in the cycle a live row holds it. The classes are taken
in turn.

.. list-table::
   :header-rows: 1

   * - Test
     - Flips
     - Checks
   * - ``fault_cell``, ``dp_fault_cell``
     - One cell flip every 100 to 300 cycles
     - A detected flip is checked as in ``fault_transient``. An undetected flip
       must leave the row's beat equal to the fault-free one, and is counted as
       having no effect. A wrong beat fails the test with the register, bit,
       stage, lane, cycle, and the expected and seen lane value and
       ``TUSER``.
   * - ``fault_cell_double``, ``dp_fault_cell_double``
     - A first flip of the ``fault_double`` rotation, then a cell flip in the
       replayed copy of the same row
     - A detected second flip is checked as in ``fault_double``, with the
       stage and lane of the flip in ``ERRLOG1`` and any of the check types
       6 to 9 in ``ERRLOG0``. An undetected one must leave the beat exact, and
       the first fault then counts in ``CNT_CORR`` and ``INT_STATUS.corr``.

The run prints, per class, the flips injected, corrected, poisoned, without
effect and with a wrong beat. The LP tests replay ``fmt_random`` eight times so
that every element format passes through the multiplier, and the DP tests
replay ``dp_random`` twelve times, which gives about a dozen flips per class.

Because the interface document does not tie a register to the check type that
catches it, the double tests accept any residue type in the log rather than the
class's own type. A flip of a register that the cell holds at the stage output
spoils the parity of the stage result instead, so the double tests accept type
4 for it, with the next stage in ``ERRLOG1`` (the drain, stage 8 and lane 0,
after stage 7).

A check record counts as the detection of a cell flip only when it belongs to
the flipped row copy. Rows move one step per cycle, so a record of stage s at
step k that fires in cycle t belongs to the copy issued in cycle
t - (2 + 4s + k), and a drain record to the copy issued 36 cycles earlier (DP:
37). We accept the flipped copy's issue cycle or the one after it. Other
records are printed and skipped. In the double tests they come from the dead
copies of the first fault's rows, which can still fail checks in later stages
after the restart, and which were once blamed on the second flip.

Fault campaign
--------------

The campaign measures how many single-bit flips in the datapath registers are
caught before writeback. It runs in the normal top-level binary of each build
(``make top-build-lp`` and ``make top-build-dp``), started with
``+mode=campaign``. The campaign code is ``dv/fault/erm_campaign.svh``, which
``erm_tb_top`` includes when ``ERM_FAULT_CAMPAIGN`` is defined, and
``dv/tb/top.mk`` defines it in both builds.

Flips. At build time ``dv/fault/erm_flip_targets.py`` reads the build's flop
list and writes ``erm_flip_targets.svh`` into the build folder
(``$(BUILD)/top/flip`` and ``$(BUILD)/top_dp/flip``). The file is generated and
never committed. It holds a case over the target index whose arm inverts
``u_dpas.<path>[bit]`` with a nonblocking assignment (a memory word is
``<path>[row][bit]``), a function
giving each target's width as ``$bits`` of the same reference, and one giving
its path. A path that is missing from the design fails the build, and the
campaign compares the path and width of every target in its list with these
functions when it loads the list, so a list that disagrees with the binary
fails the run. The arms are split into groups of 256, each in a process of its
own started by one event, because Verilator copies a task into its caller and
cannot keep apart a task that names design registers. The flip lands in the
calling time step and is read back one time unit later, and a bit that kept
its value fails the trial. The registers of the class ``block_local`` are left out, since they have
no hierarchical name. The unit testbenches still flip through the VPI library
``dv/fault/erm_flip.cpp``.

Targets. ``dv/fault/erm_flops.py`` elaborates the build with Yosys
(``read_slang``, ``proc``, ``flatten``) and lists every flop, one register per
line, and every memory word, with paths as Verilator's VPI names them (for
example ``g_stage[3].u_stage.g_lp.g_lane[5].u_cell.u_round.rnd_r_out``).
``dv/fault/erm_targets.py`` sorts that list with the class file
``dv/fault/erm_classes.txt`` into the datapath and control populations and
into register classes. Every register must match exactly one pattern and every
pattern of the build must match a register, or the tool fails. A class is
``checked`` when a check of the interface document's tables covers it, and
``gap`` otherwise, with the reason. Changing that one word moves the class.
The voted registers of the sequencer (``seq_ctl_*_q`` and the slot records
``u_slots.slt_rec_*_q``), the drain (``drn_ctl_*_q``) and the checker
(``u_chk.chk_ctl_*_q``) form the checked classes ``seq_voted``, ``drain_voted``
and ``chk_voted``. A flip there is repaired in place and counted in
``CNT_CORR``, so it must end as no effect, which the trial line shows with its
``CNT_CORR``. The operand staging's voted copies (``u_vote.vote_*_q`` of each
port's framing and register slice, the read pipeline and the out-of-reset
flag) form ``staging_control`` in the same way, and the three reset
synchronizer chains form ``reset``. A register that Yosys keeps as a flop but
that is a variable local to a clocked block (``u_chk.sh_t``) is listed in the
class ``block_local`` and never flipped.

The target list also gives each datapath register the cycles, counted from
the issue cycle t0 of a row copy, in which that row is in the register. They
follow the cycle numbering of the design document: stage s starts at
t0 + 2 + 4s, a cell register named for a step (``_m1``, ``_p2``) holds the
row in that step, and the other stage registers are given the whole stage.
History entry d holds the row issued d cycles ago, the A and C read registers
follow the hold RAM read, and the drain registers follow the arrival at
t0 + 34 + M_LAT. We widen every window by one cycle on each side. The hold
RAMs, the held B stores, the B banks, the port slices and the result FIFO are
storage and have no window.

Trials. One simulator process runs every trial. A trial resets the block, plays
the first six instructions of the build's random vectors (``fmt_random`` for
LP, ``dp_random`` for DP) with 10% operand stalls and the result port always
ready, and flips one bit. The control population is drawn in 20% of the
trials. Three trials in four then draw the bit uniformly over the bits of the
population, and only these trials count in the population figures. Every
fourth trial draws a register class of the population first and then a bit of
that class (``+classevery=4``), so that a class of eight bits is hit as often
as the hold RAMs. A register with a window is flipped while a row is in it:
the trial picks one of the row copies that the fault-free trial issued
(``seq_iss_valid``), waits for that copy's issue and flips at a cycle drawn
from the window. Storage and control registers are flipped at a cycle drawn
uniformly over the workload. Trial 0 runs without a flip and must be exact.
Every beat is
compared with the model's fault-free beat, and ``CNT_CORR`` and ``CNT_UNCORR``
are read afterwards. A flip in a counter alone is therefore no effect, not a
correction.

.. list-table:: Outcome of a trial
   :header-rows: 1

   * - Outcome
     - Rule
   * - No effect
     - Every beat exact and no restart
   * - Corrected
     - Every beat exact after a restart (``chk_restart_valid``), with
       ``CNT_CORR`` shown in the trial line
   * - Poisoned
     - At least one beat has TUSER poison set, and every other beat is exact
   * - Silent
     - A beat with wrong data, TUSER or TLAST and poison clear, a missing or
       extra beat, a port protocol error, or no beat for 1,000 cycles

A flip is result-altering unless it had no effect, and it is detected when it
was corrected or poisoned. The figure of a population is detected over
result-altering flips, with its one-sided 95% Clopper-Pearson lower bound. The
requirement is met when the lower bound of the datapath population is at
least 99%. The replay latency of a corrected trial is measured as in the fault
tests, from the cycle the first check record fired to the cycle the restarted
row's beat is taken. An issue history parity error makes no record, so there
the cycle before the restart is taken as the detection.

``dv/fault/erm_report.py`` reads the log and prints the counts of each
population and class, the figures, the miss list (register, bit, cycle after
the workload start, row, and what went wrong), and the worst replay latency.
It fails when the log is incomplete, a trial line cannot be parsed, the
fault-free trial is not exact, or a flip is refused.

.. list-table:: Campaign targets
   :header-rows: 1

   * - Target
     - Trials
     - Fails when
   * - ``make test`` and ``make faults-short`` (``top-run-faults_short_lp``,
       ``top-run-faults_short_dp``)
     - 300, seed 101
     - A silent flip lands in a checked class, a corrected trial replays
       later than 48 cycles or without a measured latency, or no trial was
       corrected
   * - ``make faults`` (``fault-full-lp``, ``fault-full-dp``)
     - 3,000 per build, seed 202
     - As above, or the datapath lower bound is below 99%
   * - ``make fault-selftest``
     - Every bit of a small design of its own, once through the generated
       flip task and once through the VPI library
     - A listed bit does not flip, the task's path or width differs from the
       list, a flip is not seen by the logic it drives, or a wrong target or
       bit is accepted

Campaign results
~~~~~~~~~~~~~~~~

Both builds run the campaign in their normal top-level binary. With the
campaign compiled in, ``make top-build-lp`` took 25 minutes and 7.6 GB
(``/usr/bin/time -v``, ``JOBS=3``) and ``make top-build-dp`` about 10 minutes.
The short campaigns of ``make test`` pass in both builds: 300 trials at seed
101 took 22 seconds (DP) and about two minutes (LP) of simulation.

.. list-table:: Short campaigns (``make test``), trials drawn uniformly over bits
   :header-rows: 1

   * - Build
     - Datapath hits
     - Result-altering
     - Detected
     - Silent trials
     - Worst replay
   * - LP (``top-run-faults_short_lp``)
     - 194
     - 79
     - 79
     - 3, all in the result port register
     - 42 cycles over 88 corrected trials
   * - DP (``top-run-faults_short_dp``)
     - 183
     - 75
     - 75
     - 4, all in the result port register
     - 43 cycles over 90 corrected trials

``make fault-full-dp`` ran 3,000 trials at seed 202 in 231 seconds and meets
the target: 541 of the 542 result-altering flips drawn uniformly over the
datapath bits were detected, 99.82% with a one-sided 95% lower bound of
99.13%. The one miss, and all 13 silent trials of the run, are in the result
port register (``drn_out_data`` and ``drn_out_meta``), the known gap of the
design review's row 12. Every checked class ended with no silent trial. The
control population had 37 result-altering flips, all detected. The worst
replay took 43 cycles over 744 corrected trials, against the limit of 48.

.. list-table:: ``make fault-full-dp``, trials drawn uniformly over bits
   :header-rows: 1

   * - Population
     - Hits
     - No effect
     - Corrected
     - Poisoned
     - Silent
   * - Datapath
     - 1,768
     - 1,226
     - 485
     - 56
     - 1
   * - Control
     - 482
     - 445
     - 1
     - 36
     - 0

``make fault-full-lp`` ran 3,000 trials at seed 202 in 29 minutes, beside a
CI run on the same machine, and meets the target too: 766 of the 767
result-altering flips drawn uniformly over the datapath bits were detected,
99.87% with a one-sided 95% lower bound of 99.38%. Again the one miss and all
9 silent trials are in the result port register, and every checked class ended
with no silent trial. The control population had 19 result-altering flips,
all detected. The worst replay took 44 cycles over 979 corrected trials,
after a flip of the sequencer's issue sideband (``u_seq.seq_sb_t2``). Both full
runs were first made before the drain's bounded wait stopped using
``seq_next_valid``. The DP run was repeated after that change with the same
counts, and the LP run was not repeated.

.. list-table:: ``make fault-full-lp``, trials drawn uniformly over bits
   :header-rows: 1

   * - Population
     - Hits
     - No effect
     - Corrected
     - Poisoned
     - Silent
   * - Datapath
     - 1,789
     - 1,022
     - 731
     - 35
     - 1
   * - Control
     - 461
     - 442
     - 1
     - 18
     - 0

Every register class of the datapath was hit at least 15 times in each full
run (the class draws see to that). The result FIFO was hit 225 times (LP) and
214 times (DP) with no result-altering outcome. The campaign keeps the result
port ready, so every beat passes the FIFO on its bypass and no flipped row is
ever read back. The campaign therefore does not measure the FIFO's parity.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Besides the
multiplier proofs (see the design document, section "Radix-8 multiplier
proofs") it proves the ordering, loss and progress properties of an operand
port, the drain and the sequencer. Each harness instantiates one unit by its
ports, drives the other side of every interface with free inputs
under the assumptions below, and checks the unit against a small reference
model of its own (slot queue, pointers and counters).

Order and content are checked with a watched item. The solver picks one
accepted beat or command at any point of the run, and the harness records its
number and contents. When the same number leaves, the harness checks that it
carries the recorded row, slot, tag and data. Because the choice is free, this
holds for every beat. Together with the beat counts it shows that nothing is
lost, duplicated or reordered.

The operand port proof is different. Each beat is written one cycle after it
is taken, so the harness keeps the beat of the previous cycle and compares
every write with it. Its reference framing numbers the beats of each packet
from zero and keeps a packet whose first beat carries the pointer's tag, up to
the pointer's beat count. For example, with a pointer of three beats and tag 5,
a packet of tag 5 and five beats writes beats 0 to 2 to the pointer's slot,
drops the other two and ends with ``port_long``. A packet of tag 6 writes
nothing and raises ``port_stray`` on its first beat.

The drain and sequencer proofs are bounded. A depth of N means that every
property holds in the first N cycles after reset, for every input sequence
that meets the assumptions. The small tasks read a copy of
``erm_dpas_defs.vh`` with three slots and a four-row result FIFO, which the
Makefile writes to ``build/formal/small_defs.vh``. At that size a full FIFO
and a slot wrap are reached within the depth (the cover tasks show this). The
full tasks use the shipped ten slots and 64 FIFO rows, but at their depth
neither the FIFO fills nor the slots wrap. The RTL read is the tree's own
``rtl/erm_drain.v`` and ``rtl/erm_seq.v`` with ``rtl/erm_seq_slots.v``. The
operand port proof reads ``rtl/erm_stage_buf_port.v`` with its framing
(``erm_stage_buf_frame``), register slice (``erm_skid``) and voted registers
(``erm_stage_buf_vote``).

.. list-table:: Formal proofs of ordering, loss and progress
   :header-rows: 1

   * - Unit, target
     - Property
     - Kind
   * - ``erm_stage_buf_port``, ``make formal-port``
     - ``port_in_ready`` is high only with a valid fill pointer and
       ``port_run``, so no beat is taken that no accepted instruction needs.
       Every beat that the reference framing keeps is written exactly once,
       in the next cycle, to the pointer's slot and its own beat number, with
       its data and byte parity, and nothing else is written. ``port_done``, ``port_short``,
       ``port_long``, ``port_bad`` and ``port_stray`` match the reference in
       the cycle the beat is taken. With no upset, ``port_vote_err`` stays low.
     - Unbounded (PDR), ``DATA_W`` = 16
   * - ``erm_drain``, ``small_acc``
     - The expected pointer steps row by row through each allocated
       instruction and then to the next slot. A row is accepted only from a
       matching history entry and only for an allocated instruction.
     - Depth 12
   * - ``erm_drain``, ``small_count``
     - The beats held (FIFO count, read register, output register) equal
       beats accepted minus beats taken, never exceed the FIFO rows, and
       together with the free and outstanding credits add up to the FIFO rows.
     - Depth 12
   * - ``erm_drain``, ``small_watch``
     - The watched beat leaves in its own place with the slot, row, tag and
       TLAST it was accepted with, and with its own data, or with zero data and
       the poison bit. A beat poisoned at acceptance leaves poisoned.
     - Depth 9
   * - ``erm_drain``, ``small_retire``
     - A retire comes exactly with the taken TLAST beat, for an allocated slot
       whose rows have all been accepted.
     - Depth 9
   * - ``erm_drain``, ``small_port``
     - A beat not taken stays on the result port unchanged. The three
       copies of the control state agree.
     - Depth 12
   * - ``erm_drain``, ``full_acc``, ``full_count``
     - As ``small_acc`` and ``small_count`` with ten slots and 64 rows.
     - Depth 10
   * - ``erm_seq``, ``small_own``
     - Allocation notices name the next slot in order, never a slot in use,
       and carry the row count and tag of the command of the same acceptance
       number. ``seq_slots_used`` counts the owned slots, so a slot is freed
       once.
     - Depth 14
   * - ``erm_seq``, ``small_fill``
     - The A, B and C fill pointers name only owned slots that still lack the
       operand, so no packet is delivered twice. A valid pointer keeps its
       slot, tag and beat count until the cycle after its done pulse.
     - Depth 14
   * - ``erm_seq``, ``small_order``
     - Rows issue in slot order, one instruction after the other, from owned
       slots, and instructions start in acceptance order. Credits are taken
       once per instruction, with its first row, for its row count.
     - Depth 14
   * - ``erm_seq``, ``small_progress``
     - When the next row to issue has its slot's three operands and its
       credits (paid, or available in ``drn_cred_avail``), it issues within 8
       cycles.
     - Depth 24
   * - ``erm_seq``, ``small_vote``
     - The three copies of the control state agree, and so do the three
       copies of the slot records in ``erm_seq_slots``. ``seq_vote_fix``
       stays low.
     - Depth 14
   * - ``erm_seq``, ``full_own``, ``full_order``
     - As ``small_own`` and ``small_order`` with ten slots.
     - Depth 10

All eighteen tasks pass. The whole ``make -j3 -k formal``, with the
multiplier proofs, runs 54 tasks and took 5 minutes on the shared machine
(``make formal-seq`` alone took 45 seconds).

The assumptions are the other units' side of each interface:

* Drain: allocations come in slot order into a free slot with 1 to 8 rows.
  Credits are taken only when ``drn_cred_avail`` covers them. The checker
  presents the expected row only for an instruction that has been allocated
  and whose credits are outstanding. Arrival inputs carry correct parity
  flipped by single free error bits, and the ISN is held at zero.
* Operand port: a valid fill pointer has 1 to 8 beats and does not change
  while a packet is open. The stream inputs and ``port_run`` are free. The
  sequencer side of the first rule is the last property of ``small_fill``.
* Sequencer: commands have their reserved bits clear (format, repeat count,
  modes and tag are free). ``reg_enable`` is high and no restart arrives.
  Credits come back one per cycle at most, up to 64. The oldest slot retires
  at a free time after its last row has issued.

Each property is also meant to run as a concurrent assertion in the unit's
bound checker in simulation. The checkers that hold them are listed under
"Not yet tested" until they are added.

The cover tasks (``small_cover`` of the drain and the sequencer, ``cover`` of
the operand port) must reach every cover point, so a vacuous assumption set
fails them. They reach a full FIFO, the bypass after a taken beat, a retire of
the last slot, a watched beat leaving from the FIFO after a stall and a
poisoned watched beat. For the sequencer they reach a slot wrap, all slots
owned, a reallocation, a third command's first row and a one-cycle stall, and
for the port a full eight-beat packet, a long packet, a stray packet and two
kept beats in consecutive cycles. A cover run for longer stalls (depth 22) was
stopped after 400 seconds without reaching one, so the bound of 8 comes from
the segment spacing rule and is not shown to be tight.

Not yet tested
--------------

* Faults during a result-port stall.
* The review tests' result FIFO case in the DP build (``review_fifo`` has LP
  vectors only). The drain is the same RTL in both builds.
* Formats other than BF16 beyond ``fmt_random``, and the INT8 sign modes
  beyond what that stream draws.
* Reset while ``irq`` is high.
* The drain's bounded wait and its type 16 log at the top level. It is
  tested in ``unit-drain_wait`` only, because no single flip at the top can
  lose a row copy.
* Combinational faults, and two flips in one cycle.
* Formal proofs with restarts (``chk_restart_*``) or with ``reg_enable`` low
  in the sequencer, and the drain and sequencer proofs beyond their bounded
  depths. The sequencer outputs ``seq_next_*`` are not checked. The proven
  ordering and progress properties are not yet concurrent assertions in
  ``erm_drain_sva`` and ``erm_seq_sva``.
* Formal proofs with an upset. The vote properties show only that the copies
  agree without one, not that a single flip is repaired. The operand port
  proof runs at ``DATA_W`` = 16 only.

Review tests
------------

These tests aim at the design review cases that were covered only at unit
level, and at the register outcomes of the interface document that ordinary
traffic reaches only by chance. They run in mode ``review`` with
``+review=<name>`` and live in ``dv/tb/erm_tb_review.svh``, which
``erm_tb_top`` includes. Widths are taken from the top's ports, so the same
tasks serve the DP build, where the tests are named ``dp_review_*``. The expected beats are the model's, edited
only where a row must be poisoned, exactly as in the fault tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``review_stage7``
     - ``bf16_random`` twice, result port always ready. Every 100 to 300
       cycles one flip in the step control of the last stage at P3, in turn
       its parity bit, a format or mode bit, and its valid bit.
     - The first record after the flip is the last stage's P3 record, the
       restart names the hit row, and the replayed beat is exact with poison
       clear within 48 cycles of the record. ``CNT_CORR`` counts every fault.
   * - ``review_preload``
     - ``bf16_random`` three times. Flips of a sideband's preload fields in
       the skew registers (``pre_slot`` or ``pre_bank`` of a real mark, a mark
       lost, a mark added) and of the slot tag or tag parity of the bank a
       live row uses.
     - Every beat exact and none poisoned. The row of every restart leaves
       within 48 cycles, ``CNT_CORR`` equals the number of restarts, and at
       least one tag flip and one preload flip lead to a replay. A flip that no
       row reads is counted as masked.
   * - ``review_slot_poison``
     - ``bf16_random`` with a short A packet (long when M = 1) in every fourth
       instruction from the second and reserved bit 7 set in every fourth from
       the third. An ISN bit of a clean row's sideband in the second half of
       the array is flipped while a poisoned row issued after it is in flight.
     - The misframed and illegal rows stay poisoned after the replay, the hit
       row is replayed exactly within 48 cycles, and ``PROTO_STATUS`` is the
       worked-out value. At least one replay must reissue an illegal and one a
       misframed instruction.
   * - ``review_enable``
     - ``bf16_random`` with 10% stalls on every port. ``CTRL.enable`` is
       cleared at random points and set again once the accepted instructions
       have left.
     - No command is taken after the cycle of the write, one taken in that
       cycle must occur at least once, every accepted instruction completes,
       no operand beat of an unaccepted command is taken, and ``STATUS`` and
       ``CNT_RETIRED`` agree with the accepted count.
   * - ``review_regs``
     - Reset in the access phase of a write and in the setup phase of a read.
       Writes aimed at a hardware update of ``CNT_RETIRED``, ``ERRLOG0`` and
       ``CNT_UNCORR``. Counters set to 0xFFFFFFFE by a hierarchical write.
     - See the table below.
   * - ``review_fifo``
     - ``review_fifo`` vectors. With the result port held, a data bit of the
       FIFO entry of a row with flags is flipped, and rows without flags follow
       it in the same instruction.
     - The row leaves poisoned with zero data, the rows after it leave with no
       flags, and ``ERRLOG0`` (type 13, row, tag), ``ERRLOG1`` (stage 8),
       ``CNT_UNCORR`` and ``INT_STATUS.uncorr`` report each flip.
   * - ``review_ctl_state``
     - ``bf16_random`` 18 times with 10% stalls. Every bit of the voted
       control registers of the sequencer and the drain is flipped in one copy,
       one at a time, the copy chosen in turn.
     - Every beat exact and no hang. Each flip adds one to ``CNT_CORR`` and
       sets ``INT_STATUS.corr``, and the error log and ``CNT_UNCORR`` stay
       zero.
   * - ``review_slot_records``, ``review_drain_table``, ``review_b_route``,
       ``review_framing``, ``review_rst_sync``, ``review_checker``,
       ``review_stage_failed``, ``review_stage_records``
     - ``bf16_random`` 3 times with 10% stalls on every port. One bit of a
       register of the named class is flipped every 100 to 300 cycles, the
       registers taken in turn.
     - No hang, no reorder and no silent wrong beat. See "Control register
       flips" below.

The register steps of ``review_regs`` expect the following.

.. list-table::
   :header-rows: 1

   * - Step
     - Expected
   * - A write of ``INT_ENABLE`` cut by reset in its access phase
     - ``INT_ENABLE`` reads 0 in the first cycle out of reset
   * - A write in the first cycle out of reset
     - Completes with no wait state and takes effect
   * - ``CNT_RETIRED`` written one edge before, on, and one edge after its
       increment
     - Reads 1, 1 and 0
   * - ``ERRLOG0`` bit 0 written one edge before and on the edge of a new
       event, with the log already valid
     - The new event with ``valid`` set and ``overflow`` clear
   * - The same one edge after the event
     - ``valid`` and ``overflow`` clear, the old fields kept
   * - ``CNT_UNCORR`` written on the edge of its increment
     - Reads 1
   * - Every counter from 0xFFFFFFFE after two or more counts
     - 0xFFFFFFFF

We aim a write at an update by holding the result port and letting beats go
one at a time, so the cycle of every handshake is known. A first beat shows
how many edges after the handshake the register changes, and the APB access
is then placed so that it ends on that edge or one edge either side. The
test checks afterwards that the write landed where it was aimed, because a
miss would turn the check into a different case. The error log event comes
from a result FIFO flip of a row whose removal leaves the vector flags known.

The ``review_fifo`` vectors are written by ``dv/tb/review_vectors.py`` with
the reference model. Each of eight 4-row instructions follows a clean BF16
instruction of 2 to 4 rows, so that its rows wait in the FIFO behind the
output register. Row 0 is random and raises a flag, and rows 1 to 3 have a
zero A row, so their C passes through unrounded. The script asks the model for
each row's own flags and keeps only instructions where row 0 has some and
rows 1 to 3 have none.

The voted registers are named ``seq_ctl_a_q`` to ``seq_ctl_c_q`` in the sequencer and
``drn_ctl_a_q`` to ``drn_ctl_c_q`` in the drain. Their flips are compiled only
with ``+define+ERM_TB_VOTED_CTL`` in ``dv/tb/files.f``, and without it
``review_ctl_state`` fails at once. We sweep every bit because the field
positions inside the copies are not part of the specification, so every class
of control register (issue pointer, ISN counter, slot head and tail, fill
pointers, spacing counter, bank bit, expected row, flag accumulator and
arrival bits) is reached without naming it.

Control register flips
~~~~~~~~~~~~~~~~~~~~~~

These tests flip the control state that the interface document protects by
parity or by voting, and the state that the reviews found unprotected. We do
not name the registers by hand, because their layout is not part of the
specification and the designers are changing it. The build of the testbench
runs ``dv/fault/erm_flops.py`` on a one-lane copy of the whole block and
``dv/tb/erm_ctl_targets.py`` on its output, which sorts the registers into
classes by path and writes ``erm_tb_ctl_targets.svh`` into
``$(BUILD)/top/ctl`` (DP: ``$(BUILD)/top_dp/ctl``). A class that matches no
register still builds, and its test then fails at once.

.. list-table::
   :header-rows: 1

   * - Class
     - Registers (path below ``erm_dpas``)
     - Flipped when
   * - ``slot_records``
     - Command queue entries and slot records of ``u_seq`` (``cq_*``,
       ``rec_*``), in any submodule
     - A row 0 issues. A per-slot vector is taken as packed slot by slot, and
       the bit goes into the issuing slot or one of the two after it.
   * - ``drain_table``
     - ``u_drain.drn_slot_tab[n]``
     - A row of slot n issues
   * - ``b_route``
     - Registers of ``u_stage_buf`` named ``*bwr*`` other than data and
       parity, or failing those, every control register of the B port
     - A B beat is taken, and in turn a cycle without one
   * - ``framing``
     - Control registers of the three operand ports (framing and register
       slice), without the beat data
     - The port's packet is open
   * - ``rst_sync``
     - Every register of ``u_rst_sync``
     - Any cycle
   * - ``checker``
     - Every register of ``u_chk``
     - A row issues
   * - ``stage_failed``
     - Failed and passed bits of the multiplier steps of every stage
       (``g_stage[s].u_stage.stg_fail_m_q[k]``, ``stg_pass_m_q[k]``)
     - A live row is at step k of stage s
   * - ``stage_records``
     - Record bits of every stage (``g_stage[s].u_stage.stg_rec_det_q``)
     - A live row is at the tap of bit j, 2 + 4s + j + 1 cycles after its
       issue

The DP twins (``dp_review_<class>``) play ``dp_random`` four times.

After a flip the test waits until every instruction accepted by then has left,
and 16 cycles more, then reads the registers and sorts the flip into one of the
outcomes below. The expected beats stay the model's. The scoreboard accepts a
poisoned beat (zero data, the tag, row and TLAST of the expected beat, no flag
beyond it) in place of any expected beat, and fewer flags on the later beats of
the same instruction, because the rows a control flip poisons cannot be
worked out in advance. Every other difference is a mismatch.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Registers
     - Passes when
   * - Logged
     - ``ERRLOG0.valid`` set
     - ``CNT_UNCORR`` is non-zero. For ``slot_records`` and ``drain_table``
       the log holds type 15 with slot, row and tag zero and ``ERRLOG1``
       stage 9. Not allowed for ``rst_sync`` and the two stage classes.
   * - Repaired
     - ``CNT_CORR`` non-zero, no log
     - No beat was poisoned
   * - No effect
     - Nothing changed
     - No beat was poisoned and the class is not a stage class. Every beat was
       exact, since anything else is a mismatch.
   * - Protocol error
     - ``PROTO_STATUS`` non-zero
     - Never. A flip inside the block must not be blamed on the stream.

A flip after which the accepted instructions do not leave within 3,000 cycles
fails as a hang. At the end ``STATUS`` must be idle, ``CNT_RETIRED`` must count
every instruction (a reset of the block clears it), ``PROTO_STATUS`` must be
zero, and ``FLAGS`` may hold no flag beyond those of the vectors. The run
prints one line per flip with its register, bit, cycle and outcome, and a
cover line with the count of each outcome.

Results of the LP build, each from ``make top-run-<test>``:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Seen
   * - ``review_stage7``
     - Pass
     - Every flip first seen at the P3 record of stage 7, replayed and exact
       within 48 cycles of the record
   * - ``review_preload``
     - Pass
     - Every preload mark and bank tag flip led to a replay, every beat exact
   * - ``review_slot_poison``
     - Pass
     - Every replay reissued an illegal and a misframed instruction, which
       stayed poisoned (468 poisoned beats), and the hit rows came back exact
   * - ``review_enable``
     - Pass
     - Enable cleared 14 times, 2 with a command taken in the same cycle, no
       operand beat taken for an instruction that was not accepted
   * - ``review_regs``, ``review_fifo``
     - Pass
     - Every register outcome as in the register table, poisoned FIFO beats
       keep their flags to themselves
   * - ``review_ctl_state``
     - Pass
     - 3,600 instructions with flips of one voted copy, every beat exact
   * - ``review_slot_records``
     - Pass
     - 13 flips: 10 in the command queue logged as type 15 with their rows
       poisoned, 3 in the voted slot records repaired
   * - ``review_drain_table``
     - Pass
     - 11 flips, each logged as type 15 with the instruction's remaining rows
       poisoned, no hang
   * - ``review_b_route``, ``review_framing``, ``review_checker``,
       ``review_stage_failed``, ``review_stage_records``
     - Pass
     - 12 flips each, every one repaired or replayed and counted in
       ``CNT_CORR``, every beat exact
   * - ``review_rst_sync``
     - Pass
     - 13 flips of one synchronizer chain, no effect

The DP twins pass as well. In ``dp_review_slot_records`` the 12 flips gave 8
logged instructions (36 poisoned rows), 3 repairs and one flip of a queue
entry that held no waiting command, with no effect. No protocol error was
raised.

Since the tag, ``rep`` and ``c_zero`` of a queued command moved into the
sequencer's voted control state, the ``slot_records`` class flips only the
other command bits and the parity (``seq_cq_data_q``, ``seq_cq_par_q``). The key bits
are flipped at the top only as random bits of ``seq_ctl_a_q`` to ``seq_ctl_c_q`` in
``review_ctl_state``. The sequencer unit test (phase ``cmdflip``) flips each of
the 64 command bits and the parity once in a queued command.

Coverage
--------

``make coverage`` measures how much of the RTL the tests reach. It builds every
unit testbench and the top-level testbench of both builds again with
Verilator's ``--coverage-line`` (toggle coverage stays off) into
``$(BUILD)/coverage``, runs the unit tests and a subset of the top-level tests
there, merges the results with ``verilator_coverage --write`` and reads them
with ``dv/coverage/report.py``. The rules live in ``dv/coverage/coverage.mk``.
The vector files and the cell target headers are shared with the ordinary
top-level build. An annotated copy of every RTL file is written to
``$(BUILD)/coverage/annotate`` and the report to
``$(BUILD)/coverage/report.txt``. For example::

    make coverage JOBS=3

Only the design is instrumented. ``dv/coverage/coverage.vlt`` switches
coverage off for ``dv/`` and ``rtl/sva/``, and the report counts
``rtl/*.v`` only. We compile the coverage binaries with ``-O0`` to shorten
the C++ compile of the large generated models, at the price of slower runs.

Memory sets the shape of the run. The binaries are built one at a time, each
with ``JOBS`` compiler processes, and the runs follow with ``-j$(JOBS)``. Every
build writes ``/usr/bin/time -v`` output to ``build.time`` in its folder, and
the report prints the wall time and the peak memory of the largest process of
each. Even so, the LP top-level build with all 128 cells instrumented grew past
7.8 GB in its Verilator step and was killed by the kernel when the machine ran
out of memory. We therefore build the LP top level with
``dv/coverage/coverage_top_lp.vlt`` as well, which switches coverage off for
the files that only the cells use (``erm_cell_lp.v`` and everything below it,
including the shared ``erm_mod3.v``, ``erm_lzc.v``, ``erm_csa_tree.v`` and
``erm_csa_32.v``). Those files are still counted by ``unit-cell_lp``,
``unit-mul_lp`` and, for the shared ones, the DP build. A cell line that only
the LP top-level tests reach would show up as a hole. A build at fewer LP
lanes was not an option, because the model writes 16-lane vectors and the
scoreboard compares every lane and the OR of the lane flags.

What is counted
~~~~~~~~~~~~~~~

Verilator places a counter on every procedural block, on each arm of an
``if`` or ``case`` and on both arms of every ``?:``, including those in
continuous assignments. A point carries the source lines it stands for.
Points of the same source location are added up over all instances and both
builds, so a line of ``erm_cell_lp.v`` counts as covered when any lane of any
stage reached it in any run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - Lines
     - Source lines that carry at least one point. A line is covered when
       any point on it was hit at least once.
   * - Branches
     - Arms of every ``if`` (the missing ``else`` of an ``if`` is an arm too),
       every ``case`` item and ``default``, and both arms of every ``?:``.
       An arm is covered when it was hit at least once.

Note that a continuous assignment without ``?:`` has no point, so plain
datapath logic (``erm_csa_32.v``, most of the Booth rows) is not measured
here. Generate branches that are not elaborated in either build have no
points either and do not show up as holes. Combinational blocks are also evaluated during reset and on the
random initial values of ``+verilator+rand+reset+2``, so an arm can be counted
that only such a cycle reaches.

The report fails when a run did not pass by the rules of ``unit-%`` and
``top-run-%`` or left no coverage data, when an RTL file was compiled into no
run, when an exclusion is malformed, names no file or matches no point, when
a ``cover:`` line cannot be parsed, when a required cover point is zero in a
build, or when the total line or branch figure after exclusions is below 90%.
A file under 90% is listed with its uncovered points but does not fail the
target by itself.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one region per line as
``file | region | reason``. The region is a line range, a ``/pattern/``
matched against the source line of each point, or ``function NAME``, which
takes the function from its header to its ``endfunction``. Appending
``arm=else`` (or another arm name) limits the region to that arm. We exclude
only code that cannot run in simulation, such as a constant function that
only a localparam calls. Code that no test reaches is reported as a hole
instead. The report prints for every exclusion how many of its points were
hit, and a hit in a region called unreachable means the exclusion is wrong.

Cover points
~~~~~~~~~~~~

``dv/coverage/cover_points.txt`` gives the shape of every ``cover:`` line the
top-level testbench prints, with ``N`` for each count, and names the counts.
The counts of the "Cover points" table above are ``required`` and must be
non-zero in each build, summed over that build's runs. The review tests' own
cover lines are ``counted`` and only printed, because those tests check their
own counts.

Test subset
~~~~~~~~~~~

All unit tests run. The top-level subset is ``COV_TOP_LP`` and ``COV_TOP_DP``
in ``dv/coverage/coverage.mk``. It was chosen by feature: the directed,
random, protocol, reset, register, fault and review tests of both builds. It
leaves out the known failures of ``dv/known_failures.txt``, the stall tests
(every chosen stream test already stalls 10% of the cycles on each port), the
rate tests and ``bf16_random``, because ``fmt_random`` also draws random BF16
instructions.

``make coverage-all-top`` runs every top-level test with coverage and ranks
them with ``dv/coverage/rank.py``. The ranking starts from the points of the
unit runs and then takes, one at a time, the run that adds the most points,
so a test that adds nothing is a candidate to drop. We rank by source location
and arm, as the report counts. ``verilator_coverage --rank`` keys its points
by instance, so there a unit run and a top-level run never share a point.

Results
~~~~~~~

The figures below come from the coverage runs of ``dv/coverage/coverage.mk``
(the binaries of ``coverage-builds`` and the run folders of ``coverage-runs``),
merged and read by ``report.py`` in the same way as ``make coverage``. They cover
the 8 unit tests and 12 of the 13 DP top-level tests of the subset, all
passing. ``dp_review_ctl_state`` was stopped after 29 minutes without a
result. The LP top-level binary was never built (see below), so its 15 runs
and the LP cover points are missing, and ``make coverage`` as a whole fails
on them. The five constant-function exclusions apply.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``erm_add_lp.v``
     - 36/36
     - 16/16
   * - ``erm_align_lp.v``
     - 49/49
     - 30/30
   * - ``erm_apb_regs.v``
     - 91/91
     - 29/29
   * - ``erm_bhold.v``
     - 27/27
     - 10/10
   * - ``erm_booth8_pp.v``
     - 4/4
     - none
   * - ``erm_booth_pp.v``
     - 4/4
     - none
   * - ``erm_cell_dp.v``
     - 53/53
     - 10/10
   * - ``erm_cell_lp.v``
     - 27/27
     - 8/8
   * - ``erm_chk.v``
     - 98/98
     - 26/26
   * - ``erm_drain.v``
     - 105/105
     - 68/69
   * - ``erm_fma_dp_add.v``
     - 19/19
     - 18/18
   * - ``erm_fma_dp_align.v``
     - 30/30
     - 14/14
   * - ``erm_fma_dp_norm.v``
     - 12/12
     - 12/12
   * - ``erm_fma_dp_round.v``
     - 51/51
     - 45/45
   * - ``erm_fma_dp_unpack.v``
     - 5/5
     - 10/10
   * - ``erm_lzc.v``
     - 1/1
     - 2/2
   * - ``erm_mod3.v``
     - 1/1
     - 2/2
   * - ``erm_mod3_prefix_dp.v``
     - 1/1
     - 2/2
   * - ``erm_mul_dp.v``
     - 30/30
     - 12/12
   * - ``erm_mul_slice.v``
     - 9/9
     - 4/4
   * - ``erm_ram_1r1w.v``
     - 6/6
     - 4/4
   * - ``erm_round_lp.v``
     - 44/44
     - 23/23
   * - ``erm_rst_sync.v``
     - 21/21
     - 6/6
   * - ``erm_seq.v``
     - 122/122
     - 61/61
   * - ``erm_seq_slots.v``
     - 29/29
     - 10/10
   * - ``erm_skid.v``
     - 3/3
     - 2/2
   * - ``erm_stage.v``
     - 115/115
     - 48/48
   * - ``erm_stage_buf.v``
     - 25/25
     - 10/10
   * - ``erm_stage_buf_frame.v``
     - 16/16
     - 8/8
   * - ``erm_stage_buf_vote.v``
     - 9/9
     - 2/2
   * - ``erm_unpack_lp.v``
     - 66/66
     - 17/17
   * - Total after exclusions
     - 1109/1109 (100%)
     - 509/510 (99.8%)

Every other file in ``rtl/*.v`` has no coverage point: ``erm_booth_enc.v``,
``erm_booth8_enc.v``, ``erm_csa_32.v``, ``erm_dpas.v``,
``erm_fma_dp_triple.v``, ``erm_mul_lp.v`` and ``erm_stage_buf_port.v`` hold
only continuous assignments and instances. ``erm_csa_tree.v`` has points only
in its constant functions, which are excluded.

No file is under 90%, so there is no hole to report. The only arm missed is in
``erm_drain.v``: the implied ``else`` of ``else if (drn_byp)`` in the block
that keeps the slot and row of a result FIFO error. It sits inside ``if
(drn_load_beat)``, and ``drn_load_beat`` is ``drn_rd_take | drn_byp``, so the
arm is dead code. It is not excluded. Written as a plain ``else``, the arm
would be gone.

Every required cover point is non-zero in the DP build (for example 559
poisoned beats, 2 resets with all three operand packets open and 2 with
every port stalled). The LP column is zero because no LP run was done, and
the report fails on it as it should.

The ranking of these runs (``rank.py`` with the unit runs kept) shows that
``dp_fault_double`` alone adds every point the DP top-level runs add (66
points past the unit runs), and so does ``dp_fault_cell``. The other ten DP
runs add none. Taken without
the units first, ``dp_fault_double`` (489 points), ``unit-cell_lp`` (112),
``unit-drain`` (10), ``unit-seq`` (7), ``unit-apb_regs`` (5) and
``unit-stage_buf`` (3) reach every point of the run, and ``unit-cell_dp``,
``unit-mul_dp`` and ``unit-mul_lp`` add nothing to them. Note that the cover
points need more than this, because only the reset test counts resets.

Run time and memory
~~~~~~~~~~~~~~~~~~~

Each build was measured by ``/usr/bin/time -v`` (``build.time``) on a shared
machine with ``JOBS=3``. The peak is that of the largest process, which is the
Verilator step for the top-level builds.

.. list-table::
   :header-rows: 1

   * - Build
     - Wall time
     - Peak memory
   * - Each of the 8 unit testbenches
     - 0.4 to 0.8 minutes (4.3 in all)
     - 0.28 to 0.39 GiB
   * - DP top level
     - 14.9 minutes
     - 4.00 GiB
   * - LP top level, all cells instrumented
     - killed after about 12 minutes
     - 7.42 GiB when killed
   * - LP top level, cells uninstrumented
     - killed after 12.1 minutes
     - 5.64 GiB when killed
   * - LP top level, cells uninstrumented, ``-fno-dfg``
     - stopped after 19 minutes, still in its Verilator step
     - 7.80 GiB

The first two LP builds were stopped by the kernel when the whole machine ran
out of memory, with other heavy jobs running beside them, and the figures are
the size of the Verilator step at that moment (from the kernel log). They do
not show what the build needs on its own. The first one was still growing.
The third, with the DFG optimizer off, was stopped by hand when the machine
had no memory left, and its figure is the largest sampled size of its process
tree. It grew faster than the second, so ``-fno-dfg`` is no longer passed. The
unit and DP builds in the table were made with ``-fno-dfg``.

The runs took 2 to 36 s for ``apb_regs``, ``drain``, ``seq`` and
``stage_buf``, 294 s for ``mul_dp``, 355 s for ``mul_lp``, 1,020 s for
``cell_lp`` and 1,179 s for ``cell_dp``. The DP top-level runs took 23 to
73 s for the stream, protocol, reset and register tests, 78 to 207 s for the
review tests and 520 to 546 s for the three fault tests. ``-O0`` makes the
runs slow.

A full ``make coverage`` therefore spends at least 38 minutes on serial
builds (4.3 for the units, 14.9 for DP and over 19 for LP) before its runs, and
the cell unit runs alone take about 20 minutes. It does not fit the 20 minutes
it would have in ``make ci``, and it cannot join ``make ci`` before the LP
top-level build has once completed with a measured time and memory. A cheaper
run that still measures every RTL file would keep the units, run ``cell_lp``
and ``cell_dp`` with fewer vectors (``+count`` and ``+silent`` exist), keep
``dp_fault_double``, ``dp_reset_mid`` and their LP twins for the points and
the cover points, and drop the rest of the subset. Whether that keeps every
point must first be measured with ``make coverage-all-top``.

Mutation campaign
-----------------

The unit tests are measured by 30 planted one-line faults, listed in
``dv/mutants/mutants.tsv``. They are deliberate test bugs. Each one is applied
to a copy of ``rtl/`` and ``dv/`` in the build folder, never to the product.
``dv/mutants/draw.sh`` lists candidate lines with ``dv/mutants/mutate.py`` and
draws 15 from the control files and 15 from the datapath files with
``shuf --random-source=<(yes ermine)``. A candidate is a logic line outside the
reset branches to which an operator applies. Declarations, connections, loop
and generate headers, and assertions are not drawn. Neither are
``erm_stage.v`` and ``erm_dpas.v`` (reached only by the top-level tests) or the
RAM and reset wrappers. The fault is the first operator in the list below that
applies, starting from a point set by a hash of seed, file and line.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``eq_ne``, ``and_or``, ``rel``
     - Swap ``==`` and ``!=``, ``&`` and ``|`` (``&&`` and ``||``), ``<`` and
       ``<=`` (``>`` and ``>=``)
   * - ``invert``, ``drop_not``
     - Wrap a condition in ``!( )``, drop a ``~`` or ``!``
   * - ``const01``, ``off_by_one``
     - Swap ``1'b0`` and ``1'b1``, or move an increment or constant by one
   * - ``bitsel``
     - A right-hand bit-select index becomes its neighbour

A row leaves the table only when its mutant does not build or its line is
gone, and a later draw with a new seed only adds rows. ``make mutants`` copies
the tree once, builds each mutant with the flags of ``unit-%`` and runs it with
``+verilator+rand+reset+2``, four at a time, next to an unchanged copy of each
test that must pass. A mutant is killed when its test prints ``TEST FAILED`` (a
failed check or the watchdog) or an assertion fails. A build error, a time-out
or a crash is no kill. The target fails when a killed row is no longer killed,
a row does not build or is gone, or more mutants survive than are waived. At
most two rows may be waived, each with a reason in the table, and a waiver with
an ``.eqy`` file is proved again on every run. ``make mutants-record`` also
writes the status column.

The first run killed 29 mutants, 15 by a failed check and 14 by an assertion.
The survivor m18 (``csa_depth + 2`` in ``erm_csa_tree.v``) is equivalent,
because a level that starts with the output row count has no 3:2 groups and
passes its rows through. ``dv/mutants/m18.eqy`` proves ``erm_mul_slice`` with
the LP parameters equal with and without the fault.
