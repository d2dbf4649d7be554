# wisent-mbist

wisent-mbist is a memory built-in self-test block in Verilog-2005 for up to 64
SRAM macros that sit outside it. Memories of one shape form a cluster, and each
cluster has its own at-speed March controller, a broadcast spine, a thin collar
per memory and an IEEE 1500 wrapper. An IEEE 1149.1 TAP, one wrapper serial port
per cluster and an APB4 slave reach one register map. The design is aimed at
least area at 450 MHz on ASAP7.

The interface is specified in `doc/interface.rst`. The test plan is
`doc/verification.rst`, and the design review with its cases is
`doc/design_review.rst`.

```
            tck/tms/tdi/tdo        wsp[c]                 APB4
                 |                    |                     |
              +-----+   +-------------+------+         +---------+
              | TAP |---| 1500 network       |         | APB     |
              +-----+   | wrapper per cluster|         +----+----+
                        | WIR WBY WBR WDR_REG|              |
                        +---------+----------+              |
                                  | four-phase, tck -> clk  |
                        +---------v-------------------------v---+
                        | register map, arbiter, scheduler, irq |
                        +---+-----------+-----------+-----------+
                            |           |           |
                     +------v----+ +----v------+  program store
                     | controller| | controller|  (24 elements,
                     | cluster 0 | | cluster 3 |   one read port)
                     +-----+-----+ +-----+-----+
                           | spine (1 to 4 stages), return lines
                  +--------+--------+
                  |        |        |
               collar   collar   collar ...   one per memory
                  |        |        |
                SRAM     SRAM     SRAM        outside the block
```

## Features

- Three memory shapes: 2048x72 single-port with SECDED 64+8 in the collar,
  512x128 with one read and one write port, and 256x32 single-port.
- Default build of four clusters (8 + 8 x 2048x72, 16 x 512x128, 16 x 256x32)
  and a reduced build of one memory per shape, from the same RTL and the same
  packed cluster parameters.
- IEEE 1149.1 TAP with IDCODE, BYPASS, a segment-select register and private
  instructions that chain the selected wrappers. IEEE 1500 wrappers with WS_BYPASS,
  WS_PRELOAD, WS_SAFE, WS_CLAMP, WS_INTEST on the SECDED logic and register
  access. Two-bit transfer cells on every macro enable and clock-gate enable,
  passed through clk synchronizers.
- Register access over APB and over every wrapper through a four-phase crossing
  that survives a reset of either clock domain alone.
- March controllers with 20-bit microcode, MATS+, March C-, March SS and March SS
  with two retention pauses in ROM, user programs in a shared 24-element store,
  fast-row, fast-column and complement orders, four data backgrounds from per-shape
  scramble tables, one op per cycle and element prefetch.
- Per-memory power weights and a budget, with at most one admission per cycle.
- Diagnosis FIFO with start at the Nth fail, stop-on-fail, drop counting,
  stop-at an element, address and op, and bit-level readout in 32-bit windows.
- Functional isolation with safe values and a per-memory `test_active` output.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang,
Python 3 and OpenOCD. `make synth` also needs OpenSTA and the ASAP7 platform of
the OpenROAD flow scripts in `$FLOW_HOME`.

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of both variants, Verible format check |
| `make test` | every line of `dv/tests/list.txt`, closing with passed and failed counts |
| `make elab` | Yosys reads both builds of both variants and fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy |
| `make detect` | detection of the strongest algorithm per shape by the reference model |
| `make synth` | area per unit and per collar, and static timing at the slow corner, for the Full and Lean default builds, with the flattened Full total against the target |
| `make pnr` | the OpenROAD flow on the Full default build up to placement (`PNR_STEP=cts` for the clock tree), then slack at the slow corner |

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| test time, MATS+, S72 / T128 / S32 | 10,248 / 2,572 / 1,288 cycles | 10,272 / 2,592 / 1,312 | `make test` (`bist_test_time_a0`) |
| test time, March C- | 20,490 / 5,131 / 2,569 cycles | 20,536 / 5,176 / 2,616 | `make test` (`bist_test_time_a1`) |
| test time, March SS | 45,066 / 11,275 / 5,641 cycles | 45,112 / 11,320 / 5,688 | `make test` (`bist_test_time_a2`) |
| test time, March SS-R, pauses included in both columns | 180,234 / 45,067 / 22,537 cycles | 180,288 / 45,120 / 22,592 | `make test` (`bist_test_time_a3`) |
| detection of March SS-R over the covered fault classes, S72 / T128 / S32 | 100% / 100% / 100% | 99% | `make detect` |
| detection counting intra-word coupling between cells of one class | 96.2% / 96.9% / 94.9% | none | `make detect` |
| memories under test at once, default build, budget admitting all | 48 | 48 | `make test` (`bist_default_all`) |
| standard-cell area, flattened Full default netlist of the layout flow, without the repair units | 6,595 um2, incomplete | 7,081 um2 | `make synth` |
| worst setup slack, clk 2.22 ns, slow corner, before placement | -1,079 ps | 0 | `make synth` |
| worst setup slack, tck 20 ns, before placement | +5,551 ps | 0 | `make synth` |
| worst setup and hold slack, clk, slow corner, after placement and buffering | +30 ps / +67 ps | 0 | `make pnr`, step `3_4_place_resized` |
| worst setup and hold slack, tck, slow corner, after placement and buffering | +5,499 ps / +68 ps | 0 | `make pnr`, step `3_4_place_resized` |
| tests | 53 passed, 0 failed | all pass | `make test` |
| CI on two cores from a clean clone | 13 min 8 s | about 10 min | `.ci/run` |
| mutants, deliberate one-line test bugs applied to copies | 27 killed, 3 proved equivalent, of 30 | all killed, at most two waived | `make mutants` |

Test time is counted from the first cycle a macro port of the cluster carries a
test read or write to the rise of `irq` for the controller's DONE, on the reduced
build with one batch. The test-time target is `k*W + 8*(E+1)` plus the pause
cycles. In the concurrent runs of the default build, each batch is checked from
its first access to the release of its collars.

The area target is judged on the flattened netlist that the layout flow
synthesizes (area-oriented mapping, slow-corner ASAP7 RVT cells). The table per
unit comes from the `make synth` run that keeps the hierarchy, whose sum is
6,496 um2.

| part | area, um2 | allowance, um2 |
|---|---|---|
| 48 collars (test mux, compare, isolation, readout mask, pipeline flops) | 2,672 | 2,650 |
| 16 SECDED encoder and decoder pairs with their INTEST multiplexers | 1,200 | 1,000 |
| spines and return lines | 109 | 110 |
| four controllers with FIFO, fetch and program store | 1,282 | 1,150 |
| TAP, 1500 network, wrappers, WBR cells, INTEST registers | 370 | 330 |
| register map, APB, scheduler | 737 | 600 |
| three fail CAMs with spare records, three BIRA engines | not built | 450 |
| repair chains | not built | 400 |
| fuse controller | not built | 200 |
| top-level synchronizers and glue | 126 | 100 |

One collar measures 75.4 um2 on S72 (plus 75.0 um2 for its SECDED pair),
67.6 um2 on T128 and 24.1 um2 on S32.

The slack after placement is taken with both clocks ideal, before the clock
tree. No endpoint fails at the slow corner. The worst clk path into a flop runs
from `m72_dout` through the SECDED decoder to `f72_ded`. The program store
latches borrow time from their open phase and report a slack of zero.

## Known issues

Each line gives an open point and its reason.

- The fail CAMs, BIRA, the repair chains and the fuse controller are not built.
  The repair ports hold 0, the eFuse outputs hold their reset values, and
  `func_rst_n` and STATUS.REPAIR_READY follow the synchronized `rst_n`. The
  result codes REPAIRED and UNREPAIRABLE and the interrupts UNREPAIRABLE,
  FUSE_DONE and FUSE_ERR are never set. Their rules are in the specification and
  their cases in the test plan.
- The Lean variant is not built.
- The BIRA target (99.5% of 2,000 random repairable maps per shape) is not
  measured, because BIRA is not built.
- The area total is incomplete, because the repair units are not in the
  netlist. The flattened netlist without them measures 6,595 um2, which leaves
  486 um2 of the 7,081 um2 target for units allowed 1,050 um2. Every built row
  except the spines exceeds its allowance (table above).
- Timing before placement misses at 2.22 ns on unbuffered nets only. The worst
  clk paths run from the hold synchronizer to `test_active` and the T128 macro
  ports (277 loads, -1,079 ps), from the registered INTEST select through 136
  loads and the S72 decoder (-618 ps), and from `run_start` (248 loads, -96 ps).
  The flow buffers these nets, and after placement no path fails.
- The layout flow maps every asynchronous-reset flop to DFFASRHQNx1, whose unused
  set pin gets a tie cell at floorplan. The flow adds about 3,400 tie cells
  (about 150 um2) that the synthesized netlist does not count.
- Intra-word idempotent and state coupling faults between two cells of one class
  are detected at about 50%, because a March test over two class values always
  writes both cells alike. They are outside the classes counted for the detection
  target and are printed separately by `make detect`.
- Mutants m011, m023 and m031 survive every test because they are equivalent.
  `make mutants` proves each with `scripts/prove_equivalent.py`, a k-induction
  over a miter of the original and the mutated module from reset. eqy alone
  cannot show them, because the mutated value differs from the original in
  states that never read it.
- `make coverage` and `make formal` are not built.
- The admission order under a budget that several controllers compete for
  depends on timing. The model generates only schedules that do not depend on it.
- With STOP_ON_FAIL, the result of another batch memory whose only fails come
  from ops in flight after the stop is not defined. The model generates no such
  case.
- ECC INTEST needs `clk` running and the core out of reset, because the collar
  switches to the stimulus only after the synchronized mode reaches it.
- A WDR_REG scan without a capture cannot see that it was refused. Such scans are
  never issued while an access is pending, but the user gets no refusal bit.
- CI took 13 min 8 s on two cores from a clean clone with 20 mutant rows
  (`make test` 353 s with three cold Verilator builds, `make mutants` 428 s),
  against an aim of about ten minutes. With 30 rows, `make mutants` alone takes
  28 min 46 s on two cores when it also builds its four test binaries cold, and
  about 17 min when they are built. Every mutant copy rebuilds its test binary.
- The mutant table holds 30 rows, 18 of them in control logic rather than 15.
  Each draw of an odd count gives its extra row to control, and two of the three
  rows that left the table were datapath rows.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, include files in `rtl/include`, file lists `full_default.f`, `full_reduced.f`, `lean_default.f` and `lean_reduced.f` |
| `dv/` | reference model, testbench, bound checkers, unit testbench, OpenOCD test, generated cases |
| `doc/` | specification, test plan, design review |
| `syn/` | synthesis, area report and SDC |
| `sw/` | C register header |
| `scripts/` | lint, elaboration, test runner and mutant scripts |
