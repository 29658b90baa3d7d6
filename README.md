# Ermine-DPAS

Ermine-DPAS is a dot-product-accumulate systolic array for the matrix block of
an accelerator. One instruction computes R = A*B + C for 1 to 8 rows. B is
held in an array of 8 stages by 16 lanes, rows of A and C stream through it
one per cycle, and each row leaves as one 512-bit result beat. Parity and
residue checks travel with the data, and a failed check replays the
instruction from its held operands.

```
               erm_ctl (u_ctl)                                        stage array
  cmd 64b ──► erm_seq ─────────────── issue, preload ──────────────┐
               ▲  │ fill pointers                                 │
  A 256b ──►┐  │  ▼                                                ▼
  B 512b ──►├─ erm_stage_buf ──► A, C hold RAMs ──► stage 0 ─► ... ─► stage 7 ─┐
  C 512b ──►┘        │ B beats                        ▲                 ▲        │
                     └──► erm_bhold x 8 (held B, banks)┘   records       │        ▼
                                                      └──────► erm_chk ◄─┴──── erm_drain ──► R 512b + TUSER 81b
                                                                  │ restart, poison  ▲        (data, flags, parity)
                                                                  └──────────────────┘
  APB ◄──► erm_apb_regs (config, status, error log, counters) ──► irq
```

## Release

This is release 1.1 (stochastic rounding and INT4 in the LP build) with two
features added since: the transposed B load in both builds and the
block-scaled formats in the LP build. `VERSION` still reads 0x00010001 in both
builds, because release 1.2 also needs its sign-off runs on this RTL, which
are listed under "Known issues" with the figures they replace. Every feature
below is in the RTL of its build and tested at the top level, and the limits
are under "Known issues".

## Features

- LP build: 8 stages by 16 lanes, one row per cycle, BF16 and FP16 (two
  products per stage), E4M3, E5M2 and signed or unsigned INT8 (four products
  per stage) and signed or unsigned INT4 (eight products per stage),
  accumulating into FP32 or INT32.
- Fused DPn.5 per stage with one rounding to FP32 (round to nearest even, or
  stochastic), a 48-bit alignment window with per-addend sticky bits, and
  radix-4 Booth multiplier slices with carry-save compressor trees.
- Stochastic rounding of the floating formats per instruction in the LP build,
  chosen by command bit 13 (`sr`) with a 16-bit seed in bits 39:24. Each stage
  result is rounded up when the 16 bits below its FP32 rounding position plus
  a random value carry out. The random value is a fixed hash of the seed and
  the row, stage and lane, so a replayed row rounds exactly as its first issue
  would have. It is held under parity in every cell.
- INT4 in the LP build (`fmt` 5), 1,024 multiply-accumulates per cycle, with
  A and B elements signed or unsigned by `a_signed` and `b_signed`. A dot unit
  beside the multiplier slices adds the eight products of a stage exactly, and
  the INT32 result wraps modulo 2^32 as for INT8.
- Transposed B load in both builds, chosen by command bit 14 (`bt`). The B
  packet may arrive lane-major, a row of the N x K weight matrix as it is
  stored, and lands in the held B stores where the stage-major packet would
  have put it, with the same beat count and no added cycle. The layout is
  captured with each beat into the B write's voted address, so a change of
  layout between back-to-back packets never reaches a beat of the other one.
- Block-scaled formats in the LP build: E2M1, E2M3 and E3M2 elements (`fmt` 6,
  7 and 10, as ml-dtypes defines them) and, with command bit 15 (`mx`), E8M0
  block scales for E4M3, E5M2, INT8 (as MXINT8) and the three new formats. The
  scales arrive on `s_a_tuser` (16 bits) and `s_b_tuser` (32 bits) under byte
  parity and travel beside their data. E2M1 runs 1,024 multiply-accumulates per
  cycle through the INT4 dot unit, and E2M1 and MXINT8 stages add their
  products exactly as one integer before the partial. The DP build has the
  TUSER ports and ignores them.
- `CONFIG` bits 28 (`sr`), 29 (`int4`) and 31 (`mx`) read 1 in the LP build and
  0 in the DP build, and bit 30 (`bt`) reads 1 in both.
- DP build: 8 stages by 4 lanes of binary64 or binary32 fused multiply-add,
  bit for bit as SoftFloat, with a radix-8 Booth multiplier.
- Denormal inputs and outputs honored or flushed per instruction, IEEE flags
  accumulated per instruction in TUSER.
- B held per slot and double-banked per stage, so back-to-back instructions
  issue without gaps. Ten instruction slots and a 64-row result FIFO.
- Byte parity from the operand ports to the result port, slot-tagged B banks,
  sideband parity checked at every stage, the tag, row count and C = 0 bit of
  every queued command voted and parity over the rest, and an issue history
  that names the row of every detection. A failed check replays the
  instruction from its held operands, and a second failure poisons the row and
  logs it.
- A mod-3 residue beside every product and sum of both cells, checked after
  the multiplier, the INT4 dot unit, the product resolve, alignment, the adder
  and rounding, and parity or duplication on every other cell register.
- End-to-end parity of every result beat in TUSER: the byte parity that the
  last stage made when it packed the row, carried through the result FIFO and
  the output register, and a parity bit over the beat's flags, poison, row,
  tag and TLAST, so the writeback can check each beat. The retire that frees
  a slot is taken from voted copies, never from the port register.
- The control state of the sequencer, checker, drain and operand staging in
  three voted copies, so an upset there is repaired in place and counted as
  corrected. The reset synchronizer is three voted chains.
- TLAST and TID framing checks on every operand port, so a misframed or stray
  packet never shifts later instructions.
- A bounded wait at the drain: a row copy that was issued and has not arrived
  within 88 cycles leaves poisoned in its place, is logged as type 16, and the
  rows after it are restarted in order. This includes row 0 of the oldest
  slot while all ten slots are issued.
- APB4 registers with an error log, counters and a level interrupt. The C
  header is `rtl/erm_dpas_regs.h`.

The specification is in `doc/interface.rst` (ports and registers) and
`doc/design.rst` (microarchitecture and arithmetic). The test plan is in
`doc/verification.rst`, and the design review in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared definitions `erm_dpas_defs.vh`, file lists `erm_dpas_lp.f` and `erm_dpas_dp.f`, C header. `erm_dpas` is the control part `erm_ctl` beside the stage array |
| `rtl/sva/` | Bound SystemVerilog checkers and their file lists |
| `rtl/lint/` | Verilator waivers, each with its reason |
| `dv/model/` | Python reference model, vector generator and its self-checks |
| `dv/tb/` | Top-level testbench for both builds |
| `dv/unit/` | Unit testbenches of the sequencer, drain, staging, registers, multipliers, both cells, the DP and LP stages, and the symmetry testbench |
| `dv/formal/` | SymbiYosys proofs of the multipliers, the INT4 dot unit, an operand port, the B port into the held B stores, the drain, the sequencer, and row and column symmetry |
| `dv/fault/` | Fault campaign and the flip library of the fault tests |
| `dv/coverage/` | Line and branch coverage rules, exclusions, report and the bound cover points of stochastic rounding, INT4 and block scaling |
| `dv/mutants/` | Mutation campaign (deliberate test bugs applied to copies) |
| `dv/probes/` | Tie-off probes of every check point of both lane cells (deliberate test bugs applied to copies) |
| `dv/gate/` | Gate-level reset check and lockstep test of the control part |
| `dv/tests/cases/` | Hand-written directed inputs |
| `syn/` | Elaboration script, synthesis and layout config, SDC, report checks |
| `doc/` | Specification, design, verification plan, design review |

## Building and testing

The test command is

```
make ci
```

It runs one make graph of the two top-level builds, `make test` (the
reference model's self-checks, the unit testbenches, the top-level tests of
both builds and a short fault campaign of each build), `make lint` (Verilator
`-Wall` and slang on both builds), `make elab` (Yosys finds no latch, loop,
undriven or multiply driven net), `make formal` (the SymbiYosys proofs) and
`make mutants` (the mutation campaign), then `make coverage` on the data the
test runs left. `.ci/run` installs what is needed and calls it. Python
packages (softfloatpy, ml-dtypes, NumPy, pinned in
`dv/model/requirements.txt`) are installed into `build/venv`. The EDA tools
(Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices and
bitwuzla, eqy) are expected on the PATH, and `.ci/run` fails if one is
missing.

`make test` runs the unit sweeps sampled on a fixed seed (arguments in
`dv/unit/unit.mk`). Outside `make ci`:

| Target | What it runs |
|---|---|
| `make soak` | The full unit sweeps: every register bit of each cell flipped, a million random rows per cell, a million products per multiplier |
| `make faults`, `make faults-short` | The full fault campaign of both builds (3,000 trials each) and the short ones again |
| `make synth` | The flow's synthesis and pre-placement timing of the lane cells, the layout parts and the full-size tops |
| `make pnr` | Layout of the control part at 4 lanes, the DP stage at 1 lane and the LP stage at 1 lane, with a check of the routed reports |
| `make gate-reset`, `make gate-ctl`, `make gate-rows` | The control part's netlist out of reset from X in Icarus, beside its RTL in a DP top-level test, and beside its RTL in Icarus for the stage 0 rows (`gate-ctl-lp` and `gate-rows-lp` for the LP netlist). `gate-ctl` needs about 3.3 GB |
| `make probes` | On the release 1.1 RTL, before the transposed B load and the block-scaled formats, and not repeated since: 43 check points of both lane cells tied off on copies, 37 killed by a test of `make test`, and 6 survive with the reason in the table that another check always sees the same single fault (`lp_side_m1`, `lp_spec_m1`, `lp_mul_code`, `lp_dot_code`, `dp_side_m2` and `dp_add_top`). 76 minutes at the lowest priority beside `make ci` |
| `make unit-seq-seeds` | The sequencer testbench once for each seed in `SEQ_SEEDS` (1 to 20 unless given), each run in a folder of its own under `build/unit/seq` |

## Measured results

Every figure below was measured by the make target named with it, on the
current RTL unless the row says otherwise. Runs of this machine were shared
with other builds and layouts, so run times are upper bounds.

| Target | Result |
|---|---|
| `.ci/run` (`make ci`) | 2,787 s of `make ci` (46 min 31 s for `.ci/run` in all) on a clean clone of this tree with an empty HOME on this 8-core machine, with the processes of other work held at the lowest scheduling share, exit status 0, over the limit of 45 minutes by 87 s and against an aim of 30. 17,284 s of user CPU time. In it: `test: 110 passed, 0 failed`, coverage passed, 88 mutants killed and the 3 known survivors (two proved equivalent, one waived), all 88 proof tasks passed. The LP Verilator step took 773 s and its C++ compile 658 s, the DP Verilator step 223 s and its C++ compile 669 s |
| `make test` | 110 tests in the run above, all passed: the model's self-checks, 12 unit testbenches with sampled sweeps, 53 LP and 40 DP top-level tests, the two short campaigns and the directed LP and DP campaigns. `dv/known_failures.txt` lists no test. Every result beat of every top-level test is compared with the model and passes the receiver's check of `upar` over TUSER and TLAST and of the data byte parity, and `m_r_tuser` and `m_r_tlast` read zero from reset to the first beat. Run times given in the rows below are from the earlier run alone of 2,814 s |
| `make test` (`top-run-rate`, `top-run-dp_rate`) | 99.37% of peak in the LP build (8,000 rows in 8,051 cycles) and 99.35% in the DP build (8,052 cycles) over 1,000 back-to-back repeat-8 instructions with no output stall, against a target of 97% |
| `make test` (`top-run-rate_sr_int4`) | 99.37% of one row per cycle (8,000 rows in 8,051 cycles) over 1,000 back-to-back repeat-8 instructions of every LP format, stochastic and INT4 among them, against 97% |
| `make test` (`top-run-rate_bt`, `top-run-dp_rate_bt`, `top-run-rate_mx`) | 1,000 back-to-back repeat-8 instructions with no output stall, B packets of both layouts alternating at random: 99.37% of peak in the LP build (8,000 rows in 8,051 cycles, 508 with `bt`) and 99.35% in the DP build (8,052 cycles, 505 with `bt`). Over 1,000 block-scaled instructions of every MX format, MXFP4 at 1,024 MACs per cycle: 1,017.5 MACs per cycle, 99.37% of peak. Target 97% |
| `make test` (`top-run-bt_equiv`, `top-run-bt_b2b`, `top-run-bt_proto`, `top-run-bt_reset`, `top-run-bt_mix_stall` and their DP twins) | Every instruction sent with and without `bt`, its B packet laid out for each, gives the same beats, over every format, repeat counts 1 and 8 and C = 0. B packets of the two layouts back to back (43 changes to `bt` and 42 back in the LP run), each instruction issued at the earliest cycle after its B TLAST. Short, long and stray `bt` packets, resets with a `bt` packet half written and every port stalled, and every format with and without `bt`, `sr` and INT4 under 30% stall on every port. Every beat bit for bit with the model |
| `make test` (`top-run-mx_directed`, `top-run-mx_illegal`, `top-run-dp_mx_illegal`, `top-run-mx_stall`) | The design review's block-scaling cases, scales 0, 127, 254 and 255 in each operand and block, scale sums that overflow and that leave every product below the window, the E2M1 and MXINT8 extremes, denormal elements of every new format in both flush modes, the new formats without `mx` and `mx` with `bt`, each beat bit for bit with the model. Illegal `mx` and format combinations refused in both builds. Every format with and without `mx`, `sr` and INT4 under 30% stall on every port |
| `make test` (`top-run-fault_mx`, `top-run-fault_cell_mx`, `top-run-review_bt_vote`, `top-run-dp_review_bt_vote`) | Scale flips in the A scale skew, the banks and the cells on `mx` rows replayed with the beat of the first issue, and stored scale flips in the A hold RAM and held B store poisoned and logged with type 1 or 2. Every register of the lane cell flipped on block-scaled traffic. 54 flips of the voted `bt` copies of the B write in each build, 27 on stage-major and 27 on lane-major beats, each outvoted with no change to any beat |
| `make test` (`top-run-sr_directed`, `top-run-int4_directed`, `top-run-mix_stall`) | 83 stochastic corner cases at random positions (r and D at 0 and 0xFFFF, the sticky carry, round-up into the exponent and to infinity, the denormal grid, output flush), the INT4 corners and wrap, and every LP format with stochastic and nearest-even instructions mixed under 30% stall on every port, each beat bit for bit with the model |
| `make test` (`top-run-fault_sr_int4`, `top-run-fault_cell_sr_int4`) | Flips of live stochastic and INT4 rows in the sideband (`sr` and seed included) and every cell class, each corrected with the beat its first issue would have given, worst replay 42 cycles against 48 |
| `make test` (`top-run-faults_directed_lp`) | 54 flips at seed 303, six in each of the nine groups of the random value, hash, `sr` bits, stage and sequencer sideband fields and the dot unit, each on a live row of its kind: 54 corrected on the aimed row, worst replay 42 cycles. 51 s in the run above |
| `make test` (`top-run-reset_short`, `top-run-dp_reset_short`) | A power-up pulse of `rst_n` given before the clock starts, then 24 pulses in traffic under 30% stall on every port with half the commands `c_zero`, 8 each with no, one and two rising edges of `clk` while `rst_n` is low, then the first-cycle checks and the resend, every beat compared with the model. Both passed in the run above. The DP run aimed 24 of 24 pulses at a `c_zero` instruction issued behind a C-carrying one, the LP run 11 of 24 (3, 4 and 4 by kind). On the checkers before their edge count since reset, `dp_reset_short` failed with `a_czero_row` after the power-up pulse |
| `make test` (`top-run-bf16_stall`, `top-run-dp_stall`) | Every result correct with 30% random stall on every port at once |
| `make test` (`top-run-fault_transient`, `top-run-fault_cell` and their DP twins) | Single-bit flips of live rows in the A skew, sideband, B bank, cell result, flags path and every cell step, each corrected with no wrong beat. Worst replay latency 42 cycles (LP) and 43 cycles (DP) against a limit of 48 |
| `make test` (`top-run-fault_double`, `top-run-fault_hold` and their DP twins) | Second failures during a replay and flips in the hold RAMs and held B store leave poisoned, logged and counted, with every other beat as the model gives it after the poisoned rows |
| `make test` (`top-run-review_*` and their DP twins) | Every design-review case and every protected control class flipped in traffic ends exact, repaired or poisoned and logged as the specification says. `review_out_last` flips the output register's TLAST with a beat parked on the port, and the receiver's parity catches every flip. `dp_review_retire` flips all 279 bits of the drain's three voted words, which hold the retire fields, and each flip is outvoted with one `CNT_CORR` count and no change at the ports |
| `make test` (`top-run-faults_short_dp`) | 300 trials at seed 101 on `fault_kinds_dp` (six instructions, three with `bt`), 75 with the result port stalled half the time: 63 of 63 result-altering datapath flips and 2 of 2 control flips detected, the one output register flip caught by the receiver, 16 result FIFO trials all without effect, worst replay 43 cycles with the port ready (47 stalled), no silent flip. 81 trials were aimed at `bt` rows (61 of 61 result-altering flips detected) and 48 at rows without it (36 of 36). 48 s in the run above |
| `make test` (`top-run-faults_short_lp`) | 300 trials at seed 101 on `fault_kinds_lp` (eight instructions, a block-scaled one of each MX format and half of them with `bt`), 75 stalled: 65 of 65 result-altering datapath flips and 2 of 2 control flips detected, 1 of 3 output register flips caught by the receiver and 2 without effect, 16 result FIFO trials all without effect, worst replay 42 cycles with the port ready (47 stalled), no silent flip. 67 trials were aimed at `bt` rows (35 of 35 result-altering flips detected), 107 at `mx` rows (65 of 65) and 29 at rows with neither (16 of 16). 268 s in the run above. Run alone beside the six instructions of `fault_mix_lp`, the same campaign took 260 s against 234 s |
| `make fault-full-lp` | Not run on `fault_kinds_lp`, the set the target now uses. Earlier figures, 3,000 trials at seed 202 on the first six instructions of `fault_mix_lp` (20 rows), 750 stalled: 611 of 611 result-altering datapath flips detected (one-sided 95% lower bound 99.51%, target 99%), 27 of 27 control flips, 16 of 25 output register flips caught by the receiver and 9 without effect, 187 result FIFO trials of which 186 were without effect and one (a stalled trial) poisoned a beat and counted it in `CNT_UNCORR`, worst replay 42 cycles with the port ready (49 stalled), no silent flip. Counted over every trial by the kind of the aimed row, 569 trials were aimed at stochastic FP rows (361 of 361 result-altering flips detected), 525 at INT4 rows (262 of 262), 235 at INT8 rows (149 of 149) and 139 at nearest FP rows (67 of 67). The other 1,532 flipped storage or control registers at a drawn cycle (91 of 91 detected). 2,249 s |
| `make fault-full-dp` | 3,000 trials at seed 202 on `fault_kinds_dp` (17 rows), 750 stalled: 540 of 540 result-altering datapath flips detected (one-sided 95% lower bound 99.45%, target 99%), 23 of 23 control flips, 17 of 20 output register flips caught by the receiver and 3 without effect, 199 result FIFO trials of which one (a stalled trial) poisoned a beat, worst replay 45 cycles with the port ready (58 stalled), no silent flip. 767 trials were aimed at `bt` rows (561 of 561 result-altering flips detected) and 414 at rows without it (258 of 258). Each beat after a poisoned row is judged by the rule of the interface document (a poisoned row adds no flags), from the row flags that the model writes into the vector set. 375 s |
| `make test` (`top-run-faults_flags_dp`) | 64 directed flips at seed 404 on `fault_flags_dp`, four DP instructions whose rows raise different flags, aimed at the drain's arrival and accepted-beat registers, the A and C hold RAM words of the aimed row and the flags, parity and results of stage 7: every flip corrected at the aimed row or poisoned and counted, no silent flip, worst replay 43 cycles |
| `make test` (`top-run-review_retire`, `top-run-faults_short_lp`) | LP top-level simulation speed, each run started on the binary directly with the target's arguments, at the same time as the same run on the binary before the LP multiplier and cell checkers computed their expected values only on a load: the 87,200 cycles of `review_retire` took 501 s of CPU time before and 445 s after (5.7 and 5.1 ms per cycle), and the 49,800 cycles of the LP campaign 298 s and 261 s. The machine was shared, so the two runs of a pair are compared with each other only |
| `make test` (`top-run-review_fifo_live`, `top-run-review_out_retire` and their DP twins) | With the result port stalled until the FIFO holds up to 58 words (LP) or 52 (DP), 24 single-bit flips of written and unread FIFO words in each build: every one left poisoned, logged as type 13 at stage 8 and counted in `CNT_UNCORR`, with no replay and every other beat as the model gives it after the poisoned row. Poison and flag flips of the output register on a parked TLAST beat, on plain and replayed instructions, each flag both ways: one receiver parity error and one retire each, no log, and `FLAGS` and `CNT_CORR` as the interface document states |
| `make test` (`top-run-review_out_poison`, `top-run-dp_review_out_poison`) | 12 poison flips from 1 to 0 on a parked poisoned TLAST beat in each build, 6 where the last row was the instruction's only poisoned row and 6 after an earlier poisoned row: one receiver parity error and one retire each, no log, and `FLAGS` and `CNT_UNCORR` unchanged by the flip. `CNT_CORR` counted each instruction of the first kind and none of the second |
| `make test` (`unit-cell_lp`, `unit-mul_lp`) | The LP cell over 75,856 rows from the model, 11,467 of them stochastic in every floating format (r and D corners with seeds from the inverse of H, a round-up from the largest denormal into 2^-126 and sums on the rounding step's right-shift path at both sides of the threshold, every stage and lane number) and 10,192 INT4 (every value pair at each element position in the four signedness mixes), and 23,860 sampled flips with no miss, the random value registers caught by their parity (type 7 or 9) and the dot unit by its residue (type 6). The multiplier bench adds 8,192 exhaustive and random INT4 dot sums, both ends of the sum range and every dot unit flop flipped |
| `make test` (`unit-cell_lp`, `unit-cell_dp`) | Sampled flip sweeps with no missed result-altering flip, then one bit forced inside the alignment, adder, normalization and rounding steps for 16 rows each, every row flagged by that step's own check |
| `make test` (`unit-stage`, `unit-stage_lp`) | The DP stage at 3 lanes (3,116 rows) and the LP stage at 2 lanes (3,064 rows of every LP format, INT4 and stochastic rows with the 51-bit sideband among them) against the model with no mismatch, then sampled flips of every stage register on live rows (918 and 1,334 flips, the random value and dot unit registers in full): every flip that changed a row was flagged by the check the design document names for its register (one LP control flip by a lower check type the cell raised in the same step), none waived |
| `make test` (`unit-drain`, `unit-drain_wait`) | Every bit of every copy of the retire fields flipped at three places in traffic (108 flips in `unit-drain`, 72 with the sequencer and registers in `unit-drain_wait`), each outvoted with no change at the ports |
| `make test` (`unit-sym`) | Three copies of the LP block (2 lanes, 1 stage) over 300 random instructions of every format, 49 of them INT4 and none stochastic, each beat equal to its exchanged twin |
| `make test` (`unit-seq`, `unit-apb_regs`) | The sequencer with random `sr`, seed and formats 0 to 5, every row's sideband (replays included) against its command, and a DP sequencer beside it with bit 13, each of bits 24 to 39 and format 5 illegal. `CONFIG` of both builds against the register table |
| `make probes` | Run on the release 1.0 RTL: 39 check points of both lane cells tied off on copies, 34 killed by a test of `make test`, 5 survive with the reason that another check always sees the same single fault. The four new rows were run alone on the current RTL: `lp_sr_par_p2` and `lp_sr_par_p3` killed by `unit-cell_lp`, `lp_dot_res` by `unit-mul_lp`, and `lp_dot_code` survives for the reason of `lp_mul_code` |
| `make formal` | 88 tasks pass in the run above: the LP multiplier in four steps, the INT4 dot unit with its E2M1 conversion (depth 4, cover 5), and the DP multiplier's encoding, rows, compressor trees, carry-save pair and registers at reduced or full width; the operand port (unbounded); the B port into the held B stores of all stages in both layouts (unbounded, 4 LP lanes and 2 DP lanes, the LP task 658 s of process time); the drain (depth 9 to 12) and sequencer (depth 10 to 24); lane and row symmetry of two LP copies with block scales and `bt` at one stage (depth 30) and at two stages by two lanes (depth 34), with the APB inputs free and the same in both copies |
| `make mutants` | 91 planted faults (deliberate test bugs on copies) in the run above: 88 killed, m18 and m69 proved equivalent by eqy, m47 waived. The rows m76 to m86 are on the `bt` and `mx` decode lines of the sequencer, m87 to m97 on the write enable and `bt` lines of the held B store and the `mx` control of the stage, and m98 to m105 on the new unpack, alignment and dot unit lines of the block-scaled LP cell. m59 and m60 were removed because the new decode rewrote their lines, and m42 earlier for INT4 |
| `make elab`, `make lint` | No latch, loop, undriven or multiply driven net in either build, and slang and Verilator `-Wall` clean on both builds, in the run above |
| `make coverage` | On the data of the run above: 100% of lines and branches in every RTL file with points (the LP top level leaves the lane cell files to the unit runs), every testbench cover point hit apart from the counts that must stay at zero, and every checker cover hit except `c_failed_dropped` (unreachable with one upset) |
| `make synth` | Each part at 2.5 ns at the slow corner with no failing endpoint, and no cut path between layout parts with negative slack. On the current RTL and constraints: `synth-ctl` control part at 16 lanes 37,049 cells, 8,106 flops and 24 macros, 644 ps, the worst path ending at a cut output (`sbuf_bwr_beat`), and 660 ps from a cut input (`stg_rec_det` into the checker). `synth-lp_stage` LP stage at 4 lanes 133,505 cells, 9,041 flops, 194 ps from the cut input `stg_sb_in` into a multiplier slice, 471 ps to a cut output. `synth-dp_stage` DP stage at 1 lane 51,207 cells, 5,372 flops, 230 ps from `stg_sb_in` into the multiplier, 521 ps to a cut output. `synth-cell_lp` LP lane cell 28,972 cells, 1,292 flops, 375 ps, the worst path in the rounding residue check. The DP cell and the full-size tops have no cut ports, so their constraints did not change, but they were not synthesized again on the current RTL, and their figures are those of release 1.1, where they met 2.5 ns with no failing endpoint: `synth-cell_dp` DP lane cell 38,171 cells, 1,816 flops, 268 ps. `synth-lp_top` full-size LP top 356,283 cells, 79,614 flops and 24 macros beside 128 instances of the one cell model (3,863,355 cells with the cells), 344 ps. `synth-dp_top` full-size DP top 241,226 cells, 57,606 flops and 19 macros beside 32 cell models (1,462,666 with the cells), 670 ps. Slack is on data pins, because recovery and removal on the unbuffered reset nets are left to the layout |
| `make pnr-ctl` | On the current RTL and constraints. Control part at 4 lanes routed: 37,064 cells and 11 register-file macros at 27% utilization (die 30,961 um2), 0 router DRC violations, 0 unrouted nets. Worst setup slack 287 ps (WC) and 643 ps (BC), hold 25.7 ps and 2.5 ps, reset recovery 1,534 ps and 2,041 ps, removal 130 ps and 55 ps. Cut paths (634 inputs, 1,124 outputs): setup 287 ps from `stg_rec_det` into the checker and 504 ps to `rst_n_sync`, hold 25.7 ps (WC) and 11.5 ps (BC) from `drn_sb_in`, and 80.9 ps and 22.4 ps to `sbuf_bwr_data`. 47 minutes, peak 16.9 GB |
| `make pnr-lp_stage` | On the current RTL and constraints. LP stage at 1 lane routed: 36,647 cells at 35% utilization (die 14,831 um2), 0 router DRC violations, 0 unrouted nets. Worst setup slack 61 ps (WC) and 652 ps (BC), hold 0.8 ps and 5.0 ps, reset recovery 1,089 ps and 1,300 ps, removal 0.8 ps and 6.0 ps. Cut paths (1,022 inputs, 454 outputs): setup 61 ps from `stg_sb_in` into a multiplier slice and 481 ps to `stg_fpar_out`, hold 0.8 ps (WC, the removal of `rst_n`) and 5.0 ps (BC, `stg_sb_in` into its skew flop) from cut inputs, and 72.5 ps and 15.1 ps to `stg_a_out`. 48 minutes, peak 11.8 GB |
| `make pnr-dp_stage` | On the current RTL and constraints, with the setup repair aimed at 20 ps (`SETUP_SLACK_MARGIN` in `syn/config.mk`). DP stage at 1 lane routed: 54,907 cells at 37% utilization (die 21,645 um2), 0 router DRC violations, 0 unrouted nets. Worst setup slack 31.1 ps (WC, from the cut input `stg_p_in` into the aligner of the lane cell) and 657 ps (BC), hold 12.3 ps and 7.7 ps (both from `stg_sb_in` into its skew flop), reset recovery 790 ps and 1,017 ps, removal 18.8 ps and 12.2 ps. Cut paths (1,346 inputs, 787 outputs): setup 491 ps to `stg_fpar_out`, hold 66.1 ps (WC) and 13.2 ps (BC) to `stg_rec_type`. 2.06 hours on a machine shared with other builds, peak 17.9 GB |
| `make gate-reset` | On the current RTL and constraints: the LP control part's netlist (16 lanes) started from X in Icarus leaves reset with all 28 outputs of `erm_ctl` known in each of the 32 cycles checked, the data outputs (the held B write's scales with its valid, the A row scales with the row's valid) while their valid is high. The synchronized reset was released 3 cycles after `rst_n` |
| `make gate-ctl` | On the current RTL and constraints, built with width and port connection warnings as errors. The DP control part's netlist beside its RTL in `dp_directed`: 32 instructions, 91 beats, 318 cycles compared (91 A rows, 91 C rows, 91 beats, 128 held B writes, 8 APB reads), no mismatch and no assertion failure. 13 minutes and 3.3 GB |
| `make gate-ctl-lp` | On the current RTL and constraints, built with width and port connection warnings as errors. The LP control part's netlist (16 lanes) beside its RTL in `bf16_directed`: 25 instructions, 54 beats, 364 cycles compared (54 A rows, 54 C rows, 54 result beats, 200 held B writes, 8 APB reads), no mismatch and no assertion failure. 34 minutes with three compile jobs (`JOBS=3`), its Verilator process at 8.4 GB |
| `make gate-rows`, `make gate-rows-lp` | On the current RTL and constraints. `make gate-rows`: the DP control netlist (4 lanes) beside its RTL in Icarus over an instruction with C and one with C = 0 and `bt`, every stage 0 row with its A scales equal and known in the cycle the stage reads it, and 8 of 8 held B writes (4 with `bt`, scales and their parity included) equal. `make gate-rows-lp`: the same check of the LP control netlist (16 lanes), with 16 of 16 held B writes equal, 8 of them with `bt` |

## Known issues

Each item is an open limit of the design or of its verification, with its
reason. None is a known data corruption or hang within the fault model of
the interface document (section "Fault model").

- Some sign-off runs were not repeated on the RTL with the transposed B load
  and the block-scaled formats: `make synth` of the DP cell and the two
  full-size tops, `make fault-full-lp` and `make probes`. Their rows under
  "Measured results" give the release 1.1 figures and say so, and no check
  point of the new scale and `bt` registers has a probe yet.
- No run times the assembled array. The paths between layout parts are
  signed off through the cut budgets of the SDC, whose 200 ps for the wire
  and clock skew between two parts is an allowance that no layout of two
  neighbouring parts has checked. The routed hold margins are small: in the
  LP stage 0.8 ps at WC (the removal of `rst_n`) and 5.0 ps at BC (from
  `stg_sb_in`), both at cut inputs, and in the control part 2.5 ps at BC
  inside the part.
- The LP top-level simulation was not made cheaper. A profile of `make
  top-build-lp` and of `review_retire` found the Verilator step at 630 s and
  10.1 GB, the C++ compile at about 2,900 s of CPU, and a run at 4.4 to 4.9 ms
  per cycle, 81% of it in the code of the 128 separately generated LP cells.
  Two threads per model halve one run alone but made four runs side by side
  four times slower, and other optimization levels compiled slower for no
  gain. Verilator generates the cell once per instance because it merges
  only functions of identical text, and the inlined submodules of every cell
  carry their own constants and numbered temporaries. The DP top level, the
  cell and stage unit benches and the symmetry bench therefore keep the cell
  submodules out of line (`no_inline`) and build without case tables. The
  same setting on the LP top level built 784 MB of C++ and passed all 55 LP
  runs with the same reports, but those runs took 7.4 to 10.7 ms per cycle
  (`review_retire` 7.8 ms) on a machine loaded with a layout and proofs. No
  LP binary of the current settings ran beside it, so the LP build keeps
  its inlined cells until a side-by-side run shows whether the setting is
  faster.
- The raw counts of the unit coverage move with the inlining of the cell
  submodules, although every log and the set of hit points stay the same.
  Line and branch points of the combinational cell logic count evaluations,
  so their counts follow the evaluation order. A few cover properties of the
  cell checkers (`c_wrap`, `c_below_grid`, `c_tiny_on_grid` and `c_sr_float`
  in `unit-stage` and `unit-sym`) also gain or lose one or two hits, which
  points to a sampling that depends on the order of evaluation at the clock
  edge. Its cause was not found. The coverage report counts a point as hit
  or not, so its result does not change.
- The scale registers of the A skew, the banks and the cell are found by the
  block-scaled fault test through name patterns over the flop list, and the
  stored scale bits of the A hold RAM and the held B store by their values.
  The bt copies in the B write's voted address are flipped by `review_bt_vote`
  and `dp_review_bt_vote` the same way.
- No reduced-lane top-level build runs `bt`. The three-copy LP block of
  `unit-sym` (2 lanes, 1 stage) draws `bt` and `mx` at random, and the proof
  `bt` runs the B port and held B stores at 4 LP lanes and 2 DP lanes.
- The layout is run at reduced sizes, as the requirements allow for a block
  past 40,000 cells: the control part at 4 lanes and both stages at 1 lane.
  The control part at its full 16 lanes (33,988 cells and 24 macros in `make
  synth` at the time, 36,480 cells on the current RTL, 4,594 port bits) was
  placed, its clock tree built and globally routed with no overflow, but its
  detailed route needed more than the 24 GB of this machine. Alone with 2
  threads it ended the first pass with 10,095 violations at 23.8 GB and did
  not finish. The LP stage at 4 lanes is 124,876 cells on the current RTL
  (`make synth-lp_stage`), past the about 60,000 cells that fit, and 2 lanes
  was not tried.
- An LP lane cell is 28,972 cells (`make synth-cell_lp`, 27,400 before the
  block-scaled formats and 24,350 before stochastic rounding and INT4) against the architecture's 8,000, and a DP
  cell 38,171 (`make synth-cell_dp`) against 15,000, after two area passes. The byte-format multiplier slices are still
  12 bits wide.
- The INT4 dot unit's pair is proved with two element positions free at a
  time and the others zero (depth 4), because with three free positions a
  task takes minutes and with eight it did not finish in 55 minutes. A fault
  that needs three or more non-zero elements is seen only by the bound
  checker's twins and the unit tests.
- The stochastic round-up decision, like the round-to-nearest one, is
  combinational and no check sees a wrong decision. The fault model has
  register upsets only, and every register that feeds the decision has
  parity or residue.
- `make ci` took 2,787 s in the clean-clone run of the measured results,
  over the limit of 45 minutes by 87 s and the aim of 30. The run is bound by
  CPU (17,284 s of user CPU time on 8 cores), and its last 7 minutes are a
  tail: the tests and coverage had ended by 2,440 s at the latest, while the
  elaboration, which waits for the lint and both Verilator steps and then for
  a free job slot, and the two `bt` proofs, which ran at low priority for
  1,614 s (DP) and 1,882 s (LP) of clock time, ended after them. Starting
  those three earlier is the next step, and it was not tried in this run.
  The largest parts of the CPU time are the mutation campaign (91 mutants,
  each built and run against a unit bench), the proofs (`bt_lp_prove` alone
  658 s of process time in this run), the LP top-level build and its 55
  runs at about 5 ms per cycle.
- In the LP run of `reset_short` 11 of the 24 pulses land on a `c_zero`
  instruction issued behind a C-carrying one (every kind at least three
  times), because the C port runs ahead of the B port and the test looks for
  the pair at the last C beat.
- `make test` runs `unit-seq` at seed 13 only. Seeds 1 to 20 pass in
  `make unit-seq-seeds`, run one at a time and with `-j3`. The bench writes
  its flop lists into the folder it is started in, so two runs started in one
  folder overwrite each other's lists as well as their logs and can fail.
- No top-level test aims a flip at the copies of `sr` and the seed in the
  voted slot records and the command queue. `unit-seq` flips every bit of the
  three slot record copies once (phase `recflip`) and each of the 64 command
  bits and the parity of a queued command once (phase `cmdflip`), `sr` and the
  seed included, while `review_slot_records` and the campaigns reach them by
  random draws only. The LP stage bench runs stage 2 with lanes 0 and 1, so the
  other stage and lane numbers reach H only through the cell bench's ports and
  the top-level tests.
- The proofs are bounded except the operand port's. The symmetry proofs run
  one LP instruction of at most two rows on two lanes and one or two stages
  (depths 30 and 34) with the lane cell replaced by the same abstract function
  in both copies, only bit 0 of every operand byte free and state without
  reset starting at zero. They are not DP proofs, they never see a check fire,
  a replay or a reset in traffic, they do not compare the APB read data or the
  interrupt, and they do not see a leak of never-written contents. The DP
  multiplier's M1 tree is proved at 2 and 3 bits and the composed carry-save
  pair at 6 bits. The sequencer's 8-cycle issue progress bound is not shown
  to be tight.
- Inside `erm_dpas` the reset assertion `a_reset_first` sees the synchronized
  reset, whose flops start at random values in Verilator, so a top-level run
  that never pulled `rst_n` low would be caught only about half the time.
- In the Verilator model the flops on the synchronized reset start at
  random values, and when that reset is already low at time zero they never
  see it fall, so they take it only at the first rising edge of `clk`. The
  power-up pulse of `reset_short` and `dp_reset_short`, given before the
  clock starts, therefore checks the outputs from the first edge on, not
  while the clock is still. The two tests give the power-up pulse without a clock edge only
  (`+powerup=0`); one and two edges are taken by `+powerup=1` and `2` but
  are not in `make test`.
- The proofs keep `rst_n` high after their first cycle. A copy of the
  sequencer, drain, operand port and B port harnesses with `rst_n` free after
  the first cycle passed every task at the same depths, but it is not a
  make target, so `make formal` does not check a reset in mid-trace.
- The vote twins (no repair without an upset) are off in `unit-seq`,
  `unit-drain` and `unit-drain_wait` (`+erm_upsets`), because those tests
  upset voted copies with their checkers on. They run in every other test.
- A flip of the output register's poison or flag bits while a TLAST beat
  waits changes `FLAGS` or `CNT_CORR` as the interface document states, and
  the receiver sees the beat's parity error.
- The log of a random campaign does not name the row a flip was aimed at, so
  the report's count by row kind replays the campaign's draws. A change to the
  draws in the testbench that is not made in the report too fails the report
  instead of miscounting.
- The campaigns flip registers only, so combinational faults are in none.
  Their result FIFO trials flip words at random addresses, and only one of
  them (in `make fault-full-lp`) has landed in a word that was still to be
  read, so the FIFO's read parity is measured mainly by `review_fifo_live`.
- Check-point probes (`make probes`): six checks survive their tie-off,
  because another check always sees the same single fault (verification
  document, section "Check-point probes"). Three LP and three DP residue
  checks are isolated only by the forced faults of the cell testbenches, not
  by a register flip. `unit-mul_dp` passes with the DP digit or row parity
  tied off, and only the cell sweep kills those probes. With the DP triple
  check tied off, flips of `mul_y3_m1` change the product by multiples of 3,
  which the design document's list of multiplier escape classes does not
  name. `dp_add_sign` is killed by a single sampled flip.
- Mutation campaign: m47 is waived (its saturating shift is reached, but only
  where the result cannot change, which is argued and not proved). The first
  draw (seed `ermine`) was made from RTL that is in no commit, and the file
  lists of the draws `lp-residue` and `dp-cell` were not recorded, so these
  three draws cannot be repeated. Every row still matches its line and
  operator. `erm_ctl.v` holds only instances and wiring, so no line is drawn
  there. m52 reads a variable before it is assigned, so its kill depends on
  the simulator's value for it.
- The flop list of the fault tests relies on the `--keep-hierarchy` and
  `--blackboxed-module` options of the Yosys slang front end, which its help
  calls experimental. A change there fails the list rather than giving a
  wrong one.
- The gate-level lockstep runs one short test per build, with no replay,
  fault or poison.
- The DP cell's 3B multiple is formed in the cell at M0 for every row instead
  of at bank load, because bank load would need the format and flush mode at
  preload.
- The documents and scripts are still long for their content: the design
  document is 972 lines and the verification plan 1,220, and the 14 Python
  scripts of the checks, campaigns and reports are 2,495 lines, six of them
  over 150.
