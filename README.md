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
- Byte parity from the operand ports to the result port, slot-tagged B banks,
  sideband parity checked at every stage, the tag, row count and C = 0 bit of
  every queued command voted and parity over the rest, and an issue history
  that names the row of every detection. A failed check replays the
  instruction from its held operands, and a second failure poisons the row and
  logs it.
- A mod-3 residue beside every product and sum of both cells, checked after
  the multiplier, the product resolve, alignment, the adder and rounding, and
  parity or duplication on every other cell register.
- End-to-end parity of every result beat in TUSER: the byte parity that the
  last stage made when it packed the row, carried through the result FIFO and
  the output register, and a parity bit over the beat's flags, poison, row and
  tag, so the writeback can check each beat.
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
| `dv/unit/` | Unit testbenches of the sequencer, drain, staging, registers, multipliers, both cells, and the symmetry testbench |
| `dv/formal/` | SymbiYosys proofs of the multipliers, an operand port, the drain, the sequencer, and row and column symmetry |
| `dv/fault/` | Fault campaign and the flip library of the fault tests |
| `dv/coverage/` | Line and branch coverage rules, exclusions and report |
| `dv/mutants/` | Mutation campaign (deliberate test bugs applied to copies) |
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
| `make pnr` | Layout of the control part, the DP stage at 1 lane and the LP stage at 1 lane, with a check of the routed reports |
| `make gate-reset`, `make gate-ctl` | The control part's netlist out of reset from X in Icarus, and beside its RTL in a DP top-level test |

## Measured results

Every figure below was measured by the make target named with it, on the
current RTL unless the row says otherwise.

| Target | Result |
|---|---|
RESULTS_TABLE

## Known issues

Each line is an open item with its reason. A release has every feature and no
known data corruption or hang, so the items marked as blocking keep this block
from a release.

KNOWN_ISSUES
