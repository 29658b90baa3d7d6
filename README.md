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
| `dv/formal/` | SymbiYosys proofs of the LP multiplier and the radix-8 encoder and rows |
| `dv/fault/` | Fault campaign and the flip library of the fault tests |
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
top-level tests of both builds and the short fault campaigns), `make elab`
(Yosys finds no latch, loop, undriven or multiply driven net in either build)
and `make mutants` (the mutation campaign). `.ci/run` installs what is needed
and calls it. Python packages (softfloatpy, ml-dtypes, NumPy, pinned in
`dv/model/requirements.txt`) are installed into `build/venv`. The tools
(Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy) are expected
on the PATH. `make ci` takes well over the half hour it aims at, because the
cell unit tests flip every cell register and build with VPI access, and the
fault campaign builds its own top-level binaries.

Outside `make ci`: `make formal` runs the multiplier proofs, `make faults` the
full fault campaign of both builds, and `make synth` the flow's synthesis and
pre-placement timing of the three layout parts (it needs the OpenROAD flow
scripts in `$FLOW_HOME`).

## Measured results

Every figure below was measured by the make target named with it, on the LP
build unless it says DP.

| Target | Result |
|---|---|
| `make test` | 49 tests: the model's self-checks, 8 unit testbenches, 38 top-level tests over both builds and the two short fault campaigns. The failing ones are on `dv/known_failures.txt` and in the known issues below |
| `make test` (`top-run-rate`, `top-run-dp_rate`) | 99.35% (LP, 8,000 rows in 8,052 cycles) and 99.34% (DP, 8,000 rows in 8,053 cycles) of peak over 1,000 back-to-back repeat-8 instructions with no output stall, against a target of 97% |
| `make test` (`top-run-bf16_stall`, `top-run-dp_stall`) | Every result correct with 30% random stall on every port at once |
| `make test` (`top-run-fault_transient`, `top-run-dp_fault_transient`) | Single-bit flips in live rows (A skew, sideband, B bank, cell result, flags path) all corrected, replay latency 42 cycles (LP, 24 flips) and at most 43 cycles (DP, 23 flips) against a limit of 48 |
| `make test` (`top-run-fault_double`, `top-run-fault_hold` and their DP twins) | Second failures during a replay and flips in the hold RAMs and held B store leave poisoned, logged and counted, with every other beat exact |
| `make test` (`unit-cell_lp`) | 1,000,000 random rows over every format and mode with every check silent, 102,937 rows against the model, and every one of 10,331 result-altering flips of the cell's 1,376 register bits detected |
| `make test` (`unit-cell_dp`) | 850,000 random FMAs with every check silent, 200,421 against softfloatpy, and every one of 3,768 result-altering flips of the cell's 1,817 register bits detected (3,383 by a cell check, 385 by the result parity) |
| `make test` (`top-run-fault_cell`, `top-run-dp_fault_cell`) | Flips of multiplier, aligner, adder and rounder registers of live rows at the top: every one that changed a result corrected with no wrong beat, replay latency 42 cycles (LP, 45 flips) and 43 cycles (DP, 50 flips) against a limit of 48 |
| `make test` (`unit-mul_lp`, `unit-mul_dp`) | Over a million products each with the residue check silent, and every flip of every multiplier register bit that changes the product detected |
| `make test` (`model-check`) | Every pair of E4M3 and of E5M2 values, 200,000 sampled BF16 and FP16 pairs, INT8 chains against NumPy, binary64 and binary32 chains against softfloatpy, and every LP stage within the error bound |
| `make faults` (`fault-full-lp`) | Run before the cell residue checks landed, 3,000 trials at seed 202: 47 of 80 result-altering flips in datapath registers detected (58.8%, one-sided 95% lower bound 48.9%), worst replay latency 52 cycles after an issue-history parity error. Not yet rerun on this RTL |
| `make synth` | Before placement at the slow corner against 2.5 ns, no failing endpoint: LP stage part (4 lanes with its held B store) 130,291 cells, 7,925 flops, worst slack 228 ps; DP stage part (1 lane) 60,316 cells, 5,296 flops, 641 ps; control and staging 35,124 cells, 6,981 flops, 24 register-file macros, 1,134 ps |
| `make mutants` | 40 planted faults (30 drawn first, 9 of them since removed because their lines are gone, then 19 more, 10 of them from the LP residue lines and the DP cell files). m18 survives and is proved equivalent by eqy, m47 survives and is waived (its saturating shift was reached by no vector, and it is not proved equivalent), and every other row is killed by its unit test |
| `make formal` | Booth encoding, partial products, compressor reduction and the carry-save result of the LP multiplier, and the radix-8 encoder (widths up to 53) and rows (widths 5 to 8), proved at reduced widths |
| `make lint`, `make elab` | Clean on the LP and DP builds |

## Known issues

Each line is a known gap, a missed or unmet target, a failing test or a
feature not yet built.

- Fault detection misses the 99% target. The last full campaign (`make faults`,
  58.8% over the LP datapath) ran before the cell residue checks landed and has
  not been rerun. Its misses were the cell registers that had no check then, the
  sequencer slot records and drain slot table (a flip hangs or leaves a silent
  beat where the specification says it poisons), B beat routing in staging, the
  drain's pointers and counters, the reset synchronizer, the output register (4
  of 38 hits silent) and the rounding flags register. The replay after an
  issue-history parity error took 52 cycles, above the 48-cycle limit. The DP
  campaign has not been run on this RTL.
- `top-run-faults_short_lp` and `top-run-faults_short_dp` are on the
  known-failures list. On the RTL before the residue checks the LP one failed,
  as it is meant to, on silent flips in classes that the coverage tables call
  checked (the slot records and the drain slot table among them). Neither has
  been run on this RTL, so CI does not yet stop on them.
- `top-run-review_enable` fails. With `CTRL.enable` cleared, each operand port
  takes one beat of the first instruction that was not accepted, because its
  ready does not count the beat already held in its register slice.
  `top-run-dp_review_enable` fails the same way.
- `top-run-dp_review_regs` fails in the testbench: its result FIFO flip finds
  no FIFO entry behind the port in the DP build, so the FIFO part of the
  register test does not run there. The LP test passes.
- `top-run-fault_cell_double` and `top-run-dp_fault_cell_double` failed on the
  testbench's expectation for the cell's output registers, whose flips spoil
  the result parity and are reported as type 4 by the next stage or the drain.
  The testbench now expects that, but the two tests have not been rerun, so
  they stay on the known-failures list. They can also blame a record of the
  first fault's dead row copy on the second flip.
- Parity on the cell registers is formed from the value written, so it covers
  a flip of the register but not the exponent, normalization and
  special-value logic in front of it. Combinational faults are not in any
  campaign.
- The residue checks now set the worst paths before placement (`make synth`).
  In the LP stage part it is the P3 rounding residue check into the stage's
  record and failed-bit logic, 228 ps of slack at 4 lanes, where the datapath
  alone had 891 ps. In the DP part it is the multiplier's operand residue at M0,
  641 ps against 697 ps for the datapath alone. At 16 lanes the record tree is
  two levels deeper, and placement will take more, so the LP path may need its
  check registered before the record.
- An LP lane measures about 32,500 cells in `make synth` against the
  architecture's figure of 8,000, and a DP cell about 47,000 against 15,000.
  Before the residue checks an LP lane was 19,000 cells, so the cell arithmetic
  alone is over the plan, and the mod-3 trees add about 9,500 cells per LP lane.
  Removing the idle staging flops (about 2,600) did not touch the cells, so the
  plan's figure is missed.
- `make pnr` does not exist, so no part has been placed or routed, and hold
  timing is unmeasured. `syn/erm_syn_ctl.v` repeats the wiring of `erm_dpas`
  for the control-and-staging part and must follow any change of it.
- An upset of one bit in two of the three voted control copies before an edge
  is outvoted and not detected. A flip in the sequencer's or drain's next-state
  logic is not detected.
- The DP cell's 3B multiple is formed in the cell at M0 for every row. The
  synthesis run shows it off the critical path (637 cells, 1.57 ns), and moving
  it to bank load would need the format and flush mode at preload, so it stays.
- `make formal` covers the multipliers only. The ordering and progress proofs
  of the sequencer, checker and drain, the row and column symmetry proofs, the
  DP compressor configuration at full width and the coverage target are not
  written, and `make formal` is not part of `make ci`.
- The fault tests switch every bound checker off around a flip, because
  Verilator's `$assertoff` acts on the whole model.
- Mutant m47 (the saturating right shift of the DP normalize step) survives
  and is waived, because no vector reaches that shift. It is not proved
  equivalent.
- `make ci` takes far longer than the half hour it aims at.
