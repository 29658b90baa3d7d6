# Ermine-DPAS

Ermine-DPAS is a dot-product-accumulate systolic array for the matrix block of
an accelerator. One instruction computes R = A*B + C for 1 to 8 rows. B is held
in an array of 8 stages by 16 lanes, rows of A and C stream through it one per
cycle, and each row leaves as one 512-bit result beat. Parity and residue
checks travel with the data, and a failed check replays the instruction from
its held operands.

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
  sideband parity checked at every stage, parity over every command from
  acceptance to issue, and an issue history that names the row of every
  detection. A failed check replays the instruction from its held operands, a
  second failure poisons the row and logs it.
- A mod-3 residue beside every product and sum of both cells, checked after
  the multiplier, the product resolve, alignment, the adder and rounding, and
  parity or duplication on every other cell register.
- The control state of the sequencer, checker, drain and operand staging in
  three voted copies, so an upset there is repaired in place and counted as
  corrected. The reset synchronizer is three voted chains.
- TLAST and TID framing checks on every operand port, so a misframed or stray
  packet never shifts later instructions.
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
`make test` (the reference model's self-checks, the unit testbenches and the
top-level tests of both builds), `make elab` (Yosys finds no latch, loop,
undriven or multiply driven net in either build), `make formal` (the
SymbiYosys proofs) and `make mutants` (the mutation campaign). Lint,
elaboration and the proofs run beside the tests. `.ci/run` installs what is
needed and calls it. Python packages (softfloatpy, ml-dtypes, NumPy, pinned in
`dv/model/requirements.txt`) are installed into `build/venv`. The tools
(Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices and
bitwuzla, eqy) are expected on the PATH. `make ci` takes well over the half
hour it aims at, because the cell unit tests flip every cell register and
build with VPI access, and the two top-level builds are large.

Outside `make ci`: `make faults` runs the full fault campaign of both builds
and `make faults-short` the short one, `make coverage` measures line and branch
coverage, and `make synth` runs the flow's synthesis and pre-placement timing
of the three layout parts (it needs the OpenROAD flow scripts in
`$FLOW_HOME`).

## Measured results

Every figure below was measured by the make target named with it, on the LP
build unless it says DP.

| Target | Result |
|---|---|
| `make test` | 63 tests: the model's self-checks, 8 unit testbenches and 54 top-level tests over both builds (28 LP, 26 DP). The failing ones are on `dv/known_failures.txt` and in the known issues below |
| `make test` (`top-run-rate`, `top-run-dp_rate`) | 99.35% (LP, 8,000 rows in 8,052 cycles) and 99.34% (DP, 8,000 rows in 8,053 cycles) of peak over 1,000 back-to-back repeat-8 instructions with no output stall, against a target of 97% |
| `make test` (`top-run-bf16_stall`, `top-run-dp_stall`) | Every result correct with 30% random stall on every port at once |
| `make test` (`top-run-fault_transient`, `top-run-dp_fault_transient`) | Single-bit flips in live rows (A skew, sideband, B bank, cell result, flags path) all corrected, replay latency 42 cycles (LP, 24 flips) and at most 43 cycles (DP, 23 flips) against a limit of 48 |
| `make test` (`top-run-fault_double`, `top-run-fault_hold` and their DP twins) | Second failures during a replay and flips in the hold RAMs and held B store leave poisoned, logged and counted, with every other beat exact |
| `make test` (`top-run-fault_cell`, `top-run-dp_fault_cell`) | Flips of multiplier, aligner, adder and rounder registers of live rows at the top: every one that changed a result corrected with no wrong beat, replay latency 42 cycles (LP, 45 flips) and 43 cycles (DP, 50 flips) against a limit of 48 |
| `make test` (`top-run-review_*`) | LP: a fault at stage 7's last check, preload marks and bank tags, slot poison across a replay, `CTRL.enable` cleared in flight, reset during APB, same-cycle register outcomes, result FIFO flags, and flips of every protected control class (voted copies, slot records, drain slot table, B routing, framing, reset synchronizer, checker, stage failed bits and records) in traffic, each ending exact, repaired or poisoned and logged as the specification says. The DP twins pass too, except `dp_review_slot_records` (see the known issues) |
| `make test` (`unit-seq`) | Every one of the 750 slot record bits and 150 checker bits flipped in traffic and repaired with no row changed; an issue history parity error at every cycle of a sweep replayed within 42 cycles |
| `make test` (`unit-drain`) | Every bit of every drain slot table entry flipped on a live instruction: its remaining rows leave poisoned with the right tag and TLAST, nothing hangs; every voted control bit flipped twice and repaired |
| `make test` (`unit-stage_buf`) | No beat taken without an accepted instruction that needs it; 392 flips of the voted staging copies and the reset synchronizer chains in traffic, every beat exact |
| `make test` (`unit-cell_lp`) | 1,000,000 random rows over every format and mode with every check silent, 102,937 rows against the model, and every one of 10,331 result-altering flips of the cell's 1,376 register bits detected |
| `make test` (`unit-cell_dp`) | 850,000 random FMAs with every check silent, 200,421 against softfloatpy, and every one of 3,768 result-altering flips of the cell's 1,817 register bits detected (3,383 by a cell check, 385 by the result parity) |
| `make test` (`unit-mul_lp`, `unit-mul_dp`) | Over a million products each with the residue check silent, and every flip of every multiplier register bit that changes the product detected |
| `make test` (`model-check`) | Every pair of E4M3 and of E5M2 values, 200,000 sampled BF16 and FP16 pairs, INT8 chains against NumPy, binary64 and binary32 chains against softfloatpy, and every LP stage within the error bound |
| `make formal` | 54 tasks in about 5 minutes with `-j3`: the LP multiplier steps and the radix-8 encoder and rows at reduced widths; an operand port, unbounded (no beat taken without a fill pointer, every kept beat written once, in order, to its slot and beat); the drain (order, nothing lost or duplicated, retire once, credits) to depth 9 to 12; the sequencer (slot ownership, issue order, fill pointers, progress within 8 cycles) to depth 14 (24 for progress) |
| `make mutants` | 39 planted faults (30 drawn first, 10 of them since removed because their lines are gone, then 19 more, 10 of them from the LP residue lines and the DP cell files). m18 survives and is proved equivalent by eqy, m47 survives and is waived (its saturating shift was reached by no vector, and it is not proved equivalent), and every other row is killed by its unit test |
| `make synth-lp_stage` | Before placement at the slow corner against 2.5 ns: LP stage part (4 lanes with its held B store) 132,885 cells, 7,927 flops, worst slack 426 ps, no failing endpoint |
| `make synth` | DP stage part (1 lane) 60,316 cells, 5,296 flops, 641 ps; control and staging 35,124 cells, 6,981 flops, 24 register-file macros, 1,134 ps. Both measured before the voted slot records, checker and staging registers, and not rerun |
| `make faults` (`fault-full-lp`) | Run on the RTL before the cell residue checks and the voted control state, 3,000 trials at seed 202: 47 of 80 result-altering flips in datapath registers detected (58.8%, one-sided 95% lower bound 48.9%). Not rerun since |
| `make lint`, `make elab` | Clean on the LP and DP builds |

## Known issues

Each line is a known gap, a missed or unmet target, a failing test or a
feature not yet built.

- The fault detection target (99% of result-altering flips in datapath
  registers) is unmeasured on this RTL. The campaign's class file follows the
  design and aims flips at live rows, but neither build has completed a
  campaign: the campaign simulators (Verilator with VPI access to every flop)
  took over two hours to build on a loaded machine. For the same reason the
  short campaigns are in `make faults-short` and not in `make test`, so CI does
  not stop on a silent flip in a checked class. The last full LP run (58.8%)
  predates the residue checks and the voted control state.
- The result port register (533 bits in LP, 277 in DP) sits after the last
  check, and a flip there while a beat is on the port leaves undetected. The
  drain section of the design document explains why it cannot be closed
  without a combinational check on the port or byte parity on the port.
- `top-run-dp_review_slot_records` fails, and the fault is in the RTL of both
  builds. A flip in the tag field of a queued command fails the command's
  parity and poisons the instruction, but the fill pointers still carry the
  flipped tag. Every operand packet of the instruction is then dropped as a
  stray, the pointers never move on, and the block stops (in the test, the
  flip of `u_seq.cq_data_q[1]` bit 23 stopped traffic after 366 of 382
  beats). The LP twin passes only because its flips missed the tag bits. The
  fix is to let the fill pointers of a command that failed its parity take the
  next packet whatever its tag.
- A stage record lost beside an earlier fault leaves a failed, unpoisoned row
  that the drain never accepts, and the block stops. No single flip can cause
  this. Two flips in one drain slot table entry, or one in two voted copies of
  the same bit in one cycle, are not covered.
- Combinational faults, including the vote and next-state logic and the
  exponent, normalization and special-value logic in front of the parity of the
  cell registers, are not in any campaign.
- The residue checks set the worst paths before placement (`make synth`). In
  the LP stage part it is the adder's magnitude register through normalize,
  round and the rounding residue check into the flags parity, 426 ps of slack
  at 4 lanes. In the DP part it is the multiplier's operand residue at M0,
  641 ps against 697 ps for the datapath alone. At 16 lanes the record tree is
  two levels deeper, and placement will take more.
- An LP lane measures about 33,000 cells in `make synth` against the
  architecture's figure of 8,000, and a DP cell about 47,000 against 15,000.
  Before the residue checks an LP lane was 19,000 cells, so the cell arithmetic
  alone is over the plan, and the mod-3 trees add about 10,000 cells per LP
  lane. Removing the idle staging flops (about 2,600) did not touch the cells,
  so the plan's figure is missed.
- `make synth` has not been rerun for the DP stage and control parts since the
  voted copies were added. The keep attribute that stops synthesis from
  merging the three copies is in place, but no run counts the kept copies.
- `make pnr` does not exist, so no part has been placed or routed, and hold
  timing is unmeasured. `syn/erm_syn_ctl.v` repeats the wiring of `erm_dpas`
  for the control-and-staging part and must follow any change of it.
- The operand ports' done and bad outputs now depend on the port inputs through
  the framing into the sequencer's fill pointers in the same cycle. This path
  has not been timed.
- `make coverage` has not completed. Its top-level builds ran out of memory on
  a loaded machine, so there is no total and no cover point check. The unit
  runs that finished reach 99.9% of the lines and 99.7% of the branches of the
  files they cover (doc/verification.rst, section Coverage).
- The drain and sequencer proofs are bounded (depth 9 to 24), mostly on a
  three-slot, four-row configuration, and the sequencer proofs leave out
  restarts and upsets. The operand port proof is unbounded but runs at 16 data
  bits and assumes that the fill pointer holds while a packet is open.
- The DP cell's 3B multiple is formed in the cell at M0 for every row. The
  synthesis run shows it off the critical path (637 cells, 1.57 ns), and moving
  it to bank load would need the format and flush mode at preload, so it stays.
- The fault tests and the staging flip test switch every bound checker off
  around a flip, because Verilator's `$assertoff` acts on the whole model.
- Mutant m47 (the saturating right shift of the DP normalize step) survives
  and is waived, because no vector reaches that shift. It is not proved
  equivalent.
- The sequencer, checker and drain each write out their three voted copies
  and the vote, where the operand staging uses the shared
  `erm_stage_buf_vote` module. The drain proof's harness repeats part of the
  drain unit test's model.
- `make ci` takes far longer than the half hour it aims at: about 76 minutes
  for `.ci/run` on a clean clone.
