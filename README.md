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
| `dv/tb/` | Top-level testbench |
| `dv/unit/` | Unit testbenches of the sequencer, drain, staging, registers, multiplier and both cells |
| `dv/formal/` | SymbiYosys proofs of the LP multiplier |
| `dv/mutants/` | Mutation campaign (deliberate test bugs applied to copies) |
| `dv/tests/cases/` | Hand-written directed inputs |
| `syn/` | Yosys elaboration script |
| `doc/` | Specification, design, verification plan, design review |

## Building and testing

The test command is

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on the LP and DP builds),
`make test` (the reference model's self-checks, the unit testbenches and the
top-level tests), `make elab` (Yosys finds no latch, loop, undriven or multiply
driven net in either build) and `make mutants` (the mutation campaign).
`.ci/run` installs what is needed and calls it. Python packages (softfloatpy,
ml-dtypes, NumPy, pinned in `dv/model/requirements.txt`) are installed into
`build/venv`. The tools (Verilator 5.052, slang, Yosys with read_slang,
SymbiYosys, eqy) are expected on the PATH. `make formal` runs the multiplier
proofs, which are not yet part of `make ci`.

## Measured results

Every figure below was measured on the LP build by the make target named with
it.

| Target | Result |
|---|---|
| `make test` | 19 passed, 0 failed: the model's self-checks, 8 unit testbenches and 11 top-level tests |
| `make test` (`top-run-rate`) | 99.35% of peak MAC rate (8,000 rows in 8,052 cycles) over 1,000 back-to-back repeat-8 BF16 instructions with no output stall, against a target of 97% |
| `make test` (`top-run-bf16_stall`) | Every result correct with 30% random stall on every port at once |
| `make test` (`top-run-fault_transient`) | 24 single-bit flips in live rows (A skew, sideband, B bank, cell result, flags path) all corrected, replay latency 42 cycles for every one against a limit of 48 |
| `make test` (`top-run-fault_double`, `top-run-fault_hold`) | Second failures during a replay and flips in the hold RAMs and held B store leave poisoned, logged and counted, with every other beat exact |
| `make test` (`model-check`) | Every pair of E4M3 and of E5M2 values, 200,000 sampled BF16 and FP16 pairs, INT8 chains against NumPy, DP chains against softfloatpy, and every LP stage of every vector set within the error bound |
| `make mutants` | 29 of 30 planted faults killed, the survivor proved equivalent by eqy |
| `make formal` | Booth encoding, partial products, compressor reduction and the carry-save result of the LP multiplier proved by k-induction at reduced widths |
| `make lint`, `make elab` | Clean on the LP and DP builds |

Not yet measured: fault detection over every datapath register (target 99% of
result-altering single-bit flips), area and timing at 400 MHz, and layout. The
known issues below say why.

## Known issues

Each line is a known gap, a missed or unmeasured target, or a feature not yet
built. No test is failing.

- Residue checks are not built. The mod-3 residue through the multiplier,
  alignment, adder tree and rounding (check types 6 to 9) is the next build
  step, so a flip in those registers is not yet detected.
- The fault campaign over every datapath register, with its printed miss list,
  is not built. The fault tests flip chosen registers only, never the issue
  history, the result FIFO or the control state at the top level, and they
  switch the bound checkers off around each flip because Verilator's
  `$assertoff` acts on the whole model.
- The DP build is linted, elaborated and its cell tested against softfloatpy,
  but no top-level test runs it, because the testbench is built for the LP port
  widths. Its 3B multiple is computed in the cell at M0 rather than once at
  bank preload.
- Some control state has no parity: the sequencer's issue pointer, ISN counter,
  slot head and tail, fill pointers, spacing counter and bank bit, the drain's
  expected pointer, flag accumulator and arrival failed bit, and the cells'
  flag registers. A flip there is not detected.
- The flags of a beat that is poisoned at the result FIFO read have already
  been ORed into the TUSER flags of later beats of its instruction.
- The second entry of each operand skid buffer never fills, because the framing
  takes a beat in every cycle that a slot waits for it (about 1,700 flops that
  do no work). C is delayed after the hold RAM read as data (about 1,150
  flops), where delaying the read address would do.
- `make synth` and `make pnr` do not exist yet, so area and timing are
  unmeasured. A Yosys estimate made outside the make targets put one LP lane
  near 20,000 cells, well above the architecture's figure of 8,000.
- `make formal` covers the LP multiplier only. The ordering and progress proofs
  of the sequencer, checker and drain, the row and column symmetry proofs, the
  radix-8 multiplier proofs and the coverage target are not written, and
  `make formal` is not yet part of `make ci`.
- A failing bound assertion ends a simulation with Verilator's abort message
  instead of `TEST FAILED`. The make rules still count it as a failure.
- Not tested at the top level: clearing `CTRL.enable` with instructions in
  flight, reset during an APB transfer, and the same-cycle register outcomes,
  which only the register unit test covers.
