# Ermine-DPAS

Ermine-DPAS is a dot-product-accumulate systolic array for the matrix block of
an accelerator. One instruction computes R = A*B + C for 1 to 8 rows. B is
held in an array of 8 stages by 16 lanes, rows of A and C stream through it
one per cycle, and each row leaves as one 512-bit result beat. Parity and
residue checks travel with the data, and a failed check replays the
instruction from its held operands.

```
  cmd 64b ──► erm_seq ─────────────── issue, preload ──────────────┐
               ▲  │ fill pointers                                 │
  A 256b ──►┐  │  ▼                                                ▼
  B 512b ──►├─ erm_stage_buf ──► A, C hold RAMs ──► stage 0 ─► ... ─► stage 7 ─► erm_drain ──► R 512b + TUSER
  C 512b ──►┘        │ B beats                        ▲                 ▲         │  ▲
                     └──► erm_bhold x 8 (held B, banks)┘   records       │         │  │ history taps
                                                      └──────► erm_chk ◄─┘─────────┘  │
                                                                  │ restart, poison ──┘
  APB ◄──► erm_apb_regs (config, status, error log, counters) ──► irq
```

## Features

- LP build: 8 stages by 16 lanes, one row per cycle, BF16 and FP16 (two
  products per stage), E4M3, E5M2 and signed or unsigned INT8 (four products
  per stage), accumulating into FP32 or INT32.
- Fused DPn.5 per stage with one rounding to FP32 (round to nearest even), a
  48-bit alignment window with per-addend sticky bits, and radix-4 Booth
  multiplier slices with carry-save compressor trees.
- DP build: 8 stages by 4 lanes of binary64 or binary32 fused multiply-add,
  bit for bit as SoftFloat, with a radix-8 Booth multiplier.
- Denormal inputs and outputs honored or flushed per instruction, IEEE flags
  accumulated per instruction in TUSER.
- B held per slot and double-banked per stage, so back-to-back instructions
  issue without gaps. Ten instruction slots and a 64-row result FIFO.
- Byte parity from the operand ports to the result FIFO, slot-tagged B banks,
  sideband parity checked at every stage, the tag, row count and C = 0 bit of
  every queued command voted and parity over the rest, and an issue history
  that names the row of every detection. A failed check replays the
  instruction from its held operands, a second failure poisons the row and
  logs it.
- A mod-3 residue beside every product and sum of both cells, checked after
  the multiplier, the product resolve, alignment, the adder and rounding, and
  parity or duplication on every other cell register.
- The control state of the sequencer, checker, drain and operand staging in
  three voted copies, so an upset there is repaired in place and counted as
  corrected. The reset synchronizer is three voted chains.
- TLAST and TID framing checks on every operand port, so a misframed or stray
  packet never shifts later instructions.
- A bounded wait at the drain: a row that was issued and has not arrived
  within 88 cycles (two upsets that no check can see) leaves poisoned in its
  place, is logged as type 16, and the rows after it are restarted in order.
- APB4 registers with an error log, counters and a level interrupt. The C
  header is `rtl/erm_dpas_regs.h`.

The specification is in `doc/interface.rst` (ports and registers) and
`doc/design.rst` (microarchitecture and arithmetic). The test plan is in
`doc/verification.rst`, and the design review in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, shared definitions `erm_dpas_defs.vh`, file lists `erm_dpas_lp.f` and `erm_dpas_dp.f`, C header |
| `rtl/sva/` | Bound SystemVerilog checkers and their file lists |
| `rtl/lint/` | Verilator waivers, each with its reason |
| `dv/model/` | Python reference model, vector generator and its self-checks |
| `dv/tb/` | Top-level testbench for both builds |
| `dv/unit/` | Unit testbenches of the sequencer, drain, staging, registers, multiplier and both cells |
| `dv/formal/` | SymbiYosys proofs of the multipliers, an operand port, the drain and the sequencer |
| `dv/fault/` | Fault campaign and the flip library of the fault tests |
| `dv/coverage/` | Line and branch coverage rules, exclusions and report |
| `dv/mutants/` | Mutation campaign (deliberate test bugs applied to copies) |
| `dv/tests/cases/` | Hand-written directed inputs |
| `syn/` | Elaboration script, synthesis config, SDC and timing report of the three layout parts |
| `doc/` | Specification, design, verification plan, design review |

## Building and testing

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on the LP and DP builds),
`make test` (the reference model's self-checks, the unit testbenches, the
top-level tests of both builds and a short fault campaign of each build),
`make elab` (Yosys finds no latch, loop, undriven or multiply driven net in
either build), `make formal` (the SymbiYosys proofs) and `make mutants` (the
mutation campaign). Lint, elaboration and the proofs run beside the tests.
`.ci/run` installs what is needed and calls it. Python packages (softfloatpy,
ml-dtypes, NumPy, pinned in `dv/model/requirements.txt`) are installed into
`build/venv`. The tools (Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys with yices and bitwuzla, eqy) are expected on the PATH. `make ci`
takes well over the half hour it aims at, because the cell unit tests flip
every cell register and build with VPI access, and the two top-level builds
are large (the LP build took 25 minutes and 7.6 GB on this machine with
`JOBS=3`).

Outside `make ci`: `make faults` runs the full fault campaign of both builds
(3,000 trials each, in the same binaries as the tests) and `make faults-short`
the short ones again, `make coverage` measures line and branch coverage, and
`make synth` runs the flow's synthesis and pre-placement timing of the three
layout parts (it needs the OpenROAD flow scripts in `$FLOW_HOME`).

## Measured results

Every figure below was measured by the make target named with it, on the LP
build unless it says DP.

| Target | Result |
|---|---|
| `make test` | 66 tests: the model's self-checks, 9 unit testbenches, 54 top-level tests over both builds (28 LP, 26 DP) and the two short fault campaigns. A failing one would be on `dv/known_failures.txt` and in the known issues below, and the list is empty |
| `make test` (`top-run-rate`, `top-run-dp_rate`) | 99.35% (LP, 8,000 rows in 8,052 cycles) and 99.34% (DP, 8,000 rows in 8,053 cycles) of peak over 1,000 back-to-back repeat-8 instructions with no output stall, against a target of 97% |
| `make test` (`top-run-bf16_stall`, `top-run-dp_stall`) | Every result correct with 30% random stall on every port at once |
| `make test` (`top-run-fault_transient`, `top-run-dp_fault_transient`) | Single-bit flips in live rows (A skew, sideband, B bank, cell result, flags path) all corrected, replay latency 42 cycles (LP, 24 flips) and at most 43 cycles (DP, 23 flips) against a limit of 48 |
| `make test` (`top-run-fault_double`, `top-run-fault_hold` and their DP twins) | Second failures during a replay and flips in the hold RAMs and held B store leave poisoned, logged and counted, with every other beat exact |
| `make test` (`top-run-fault_cell`, `top-run-dp_fault_cell`) | Flips of multiplier, aligner, adder and rounder registers of live rows at the top: every one that changed a result corrected with no wrong beat, replay latency 42 cycles (LP, 45 flips) and 43 cycles (DP, 50 flips) against a limit of 48 |
| `make test` (`top-run-review_*`) | LP: a fault at stage 7's last check, preload marks and bank tags, slot poison across a replay, `CTRL.enable` cleared in flight, reset during APB, same-cycle register outcomes, result FIFO flags, and flips of every protected control class (voted copies, slot records, drain slot table, B routing, framing, reset synchronizer, checker, stage failed bits and records) in traffic, each ending exact, repaired or poisoned and logged as the specification says. The DP twins pass too |
| `make test` (`unit-seq`) | Every one of the 750 slot record bits and 150 checker bits flipped in traffic and repaired with no row changed; an issue history parity error at every cycle of a sweep replayed within 42 cycles; each of the 64 command bits and the parity bit flipped in a queued command, the 12 key bits repaired and the other 53 flips poisoned and logged, with all 180 commands retired |
| `make test` (`unit-drain`) | Every bit of every drain slot table entry flipped on a live instruction, once alone (360 flips) and once beside a second flip in the same entry (360): its remaining rows leave poisoned with the right tag and TLAST, nothing hangs; every voted control bit flipped twice and repaired |
| `make test` (`unit-drain_wait`) | Sequencer, checker, drain and registers together: a failed row whose record was lost is replayed, a single fault is accepted within 79 cycles against the wait limit of 88, and a row copy that no check sees leaves poisoned after 88 cycles, logged as type 16, with the rows after it reissued in order |
| `make test` (`unit-stage_buf`) | No beat taken without an accepted instruction that needs it; 392 flips of the voted staging copies and the reset synchronizer chains in traffic, every beat exact |
| `make test` (`unit-cell_lp`) | 1,000,000 random rows over every format and mode with every check silent, 102,937 rows against the model, and every one of 10,331 result-altering flips of the cell's 1,376 register bits detected |
| `make test` (`unit-cell_dp`) | 850,000 random FMAs with every check silent, 200,471 against softfloatpy, and every one of 6,050 result-altering flips of the cell's 1,817 register bits over seven operations detected (5,511 by a cell check, 539 by the result parity) |
| `make test` (`unit-mul_lp`, `unit-mul_dp`) | Over a million products each with the residue check silent, and every flip of every multiplier register bit that changes the product detected |
| `make test` (`model-check`) | Every pair of E4M3 and of E5M2 values, 200,000 sampled BF16 and FP16 pairs, INT8 chains against NumPy, binary64 and binary32 chains against softfloatpy, and every LP stage within the error bound |
| `make formal` | 54 tasks in about 5 minutes with `-j3`: the LP multiplier steps and the radix-8 encoder and rows at reduced widths; an operand port, unbounded (no beat taken without a fill pointer, every kept beat written once, in order, to its slot and beat); the drain (order, nothing lost or duplicated, retire once, credits) to depth 9 to 12; the sequencer (slot ownership, issue order, fill pointers, progress within 8 cycles) to depth 14 (24 for progress) |
| `make mutants` | 38 planted faults (30 drawn first, 11 of them since removed because their lines are gone, then 19 more, 10 of them from the LP residue lines and the DP cell files). m18 survives and is proved equivalent by eqy, m47 survives and is waived (its saturating shift was reached by no vector, and it is not proved equivalent), and every other row is killed by its unit test |
| `make synth-lp_stage` | Before placement at the slow corner against 2.5 ns: LP stage part (4 lanes with its held B store) 132,885 cells, 7,927 flops, worst slack 426 ps, no failing endpoint |
| `make synth-dp_stage` | DP stage part (1 lane) 60,392 cells, 5,299 flops, worst slack 650 ps. Measured before the check of the DP adder's sign positions |
| `make synth-ctl` | Control and staging 32,054 cells, 7,096 flops, 24 register-file macros, worst slack 1,117 ps (an A port TID through the framing into the voted sequencer state, with the 500 ps input delay). Every one of the 1,692 flops of the 12 voted registers is kept, and `make synth-keep-check` shows that the count fails without the keep attributes. Measured before the voted command key and the drain wait |
| `make test` (`top-run-faults_short_lp`, `top-run-faults_short_dp`) | 300 trials per build at seed 101: no silent flip in a checked class, LP 79 of 79 and DP 75 of 75 result-altering datapath flips detected, worst replay 42 (LP) and 43 (DP) cycles against 48 |
| `make faults` (`fault-full-dp`) | 3,000 trials at seed 202 in 231 s: 541 of 542 result-altering flips drawn uniformly over the DP datapath bits detected (99.82%, one-sided 95% lower bound 99.13%, against a target of 99%). The miss is in the result port register, as are all 13 silent trials of the run. Control 37 of 37. Worst replay 43 cycles over 744 corrected trials |
| `make faults` (`fault-full-lp`) | 3,000 trials at seed 202 in 29 minutes (beside a CI run): 766 of 767 result-altering flips drawn uniformly over the LP datapath bits detected (99.87%, one-sided 95% lower bound 99.38%, against a target of 99%). The miss is in the result port register, as are all 9 silent trials of the run. Control 19 of 19. Worst replay 44 cycles over 979 corrected trials (a flip of the sequencer's issue sideband). Measured before the drain's wait stopped using the pointer's valid bit, a change that the DP rerun showed no effect of |
| `make lint`, `make elab` | Clean on the LP and DP builds |

## Known issues

Each line is a known gap, a missed or unmet target, or a feature not yet
built. No test is on the known-failures list.

- The result port register (533 bits in LP, 277 in DP) sits after the last
  check, and a flip there while a beat is on the port leaves undetected. In
  `make faults` it is every silent trial of both builds (9 of 3,000 LP trials
  and 13 of 3,000 DP trials, each time the only datapath miss of the uniform
  draws). The drain section of the design document explains why it cannot be
  closed without a combinational check on the port or byte parity on the port.
- The campaigns flip registers only, with a workload of six instructions per
  trial and the result port always ready, so every beat bypasses the result
  FIFO and the campaigns do not measure the FIFO's parity. Combinational
  faults, including the vote and next-state logic and the exponent,
  normalization and special-value logic in front of the parity of the cell
  registers, are in no campaign.
- A row copy that no check can see (two upsets) is given up after 88 cycles,
  written poisoned and logged as type 16, and the rows after it reissued. The
  wait for a row not yet issued is not bounded, because it waits for the
  operand ports or the result port, and a row copy lost in row 0 of the
  oldest slot while all ten slots are issued is not given up either, because
  the drain cannot tell it from that wait. Two flips in voted copies of the drain's expected row can
  repeat beats, and three flips in one slot table entry can give a wrong beat
  count. The drain proofs (depth 12) do not reach the timeout.
- A flip of a queued command's tag, row count or C = 0 bit is repaired by the
  sequencer's vote. At the top these bits are flipped only among the random
  control bits of `review_ctl_state`, and `review_slot_records` now hits the
  parity-protected bits alone.
- The residue checks set the worst paths before placement (`make synth`). In
  the LP stage part it is the adder's magnitude register through normalize,
  round and the rounding residue check into the flags parity, 426 ps of slack
  at 4 lanes. In the DP part it is the multiplier's operand residue at M0, 650
  ps. At 16 lanes the record tree is two levels deeper, and placement will
  take more.
- An LP lane measures about 33,000 cells in `make synth` against the
  architecture's figure of 8,000, and a DP cell about 47,000 against 15,000.
  Before the residue checks an LP lane was 19,000 cells, so the cell
  arithmetic alone is over the plan, and the mod-3 trees add about 10,000
  cells per LP lane. Removing the idle staging flops (about 2,600) did not
  touch the cells, so the plan's figure is missed.
- `make synth-lp_stage` has not been rerun since the voted copies and the copy
  count were added, and `make synth-ctl` and `make synth-dp_stage` ran before
  the voted command key, the drain wait and the DP adder's sign-position
  check. The copy count covers the control part only. The reset synchronizer
  is in no synthesis part, and the stage bits held with their complement are
  not counted.
- `make pnr` does not exist, so no part has been placed or routed, and hold
  timing is measured only on the operand port paths of `make synth-ctl`, with
  an ideal clock. `syn/erm_syn_ctl.v` repeats the wiring of `erm_dpas` for the
  control-and-staging part and must follow any change of it.
- `make coverage` has not completed and is not in `make ci`. The unit and DP
  runs reach 1,109 of 1,109 lines and 509 of 510 branches of the RTL files
  with coverage points, but the LP top-level coverage build ran out of memory
  on the shared machine (over 5.6 GB in its Verilator step), so there are no
  LP runs and no LP cover points (doc/verification.rst, section Coverage).
- The drain and sequencer proofs are bounded (depth 9 to 24), mostly on a
  three-slot, four-row configuration, and the sequencer proofs leave out
  restarts and upsets. The operand port proof is unbounded but runs at 16 data
  bits and assumes that the fill pointer holds while a packet is open.
- The DP cell's 3B multiple is formed in the cell at M0 for every row. The
  synthesis run shows it off the critical path (637 cells, 1.57 ns), and
  moving it to bank load would need the format and flush mode at preload, so
  it stays.
- The fault tests, the campaign and the staging flip test switch every bound
  checker off around a flip, because Verilator's `$assertoff` acts on the
  whole model.
- Mutant m47 (the saturating right shift of the DP normalize step) survives
  and is waived, because no vector reaches that shift. It is not proved
  equivalent.
- The sequencer, checker and drain each write out their three voted copies and
  the vote, where the operand staging uses the shared `erm_stage_buf_vote`
  module. The drain proof's harness repeats part of the drain unit test's
  model, and `dv/unit/drain_wait` repeats the wiring of the sequencer and
  drain unit testbenches.
- `make ci` takes far longer than the half hour it aims at. On a clean clone
  `.ci/run` took 76 minutes up to the end of `make test`, lint, elaboration
  and the proofs, and `make mutants` runs after them.
