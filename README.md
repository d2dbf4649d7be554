# wisent-mbist

wisent-mbist is a memory built-in self-test and repair block in Verilog-2005 for
up to 64 SRAM macros that sit outside it. Memories of one shape form a cluster,
and each cluster has its own at-speed March controller, a broadcast spine, a
thin collar per memory and an IEEE 1500 wrapper. Clusters whose memories carry
spare rows and columns also have a fail CAM, a redundancy analysis (BIRA) engine
and a serial repair chain, and one fuse controller stores proven repairs in an
eFuse array and loads them at power-on. An IEEE 1149.1 TAP, one wrapper serial
port per cluster and an APB4 slave reach one register map. The design is aimed
at least area at 450 MHz on ASAP7.

The interface is specified in `doc/interface.rst`. The test plan is
`doc/verification.rst`, and the design review with its cases is
`doc/design_review.rst`.

```
   tck/tms/tdi/tdo     wsp[c]                APB4              eFuse macro
          |              |                    |                     |
       +-----+  +--------+---------+      +---+---+         +-------+-------+
       | TAP |--| 1500 network and |      |  APB  |         |     fuse      |
       +-----+  | a wrapper per    |      +---+---+         |  controller   |
                | cluster          |          |             +-------+-------+
                +--------+---------+          |                     |
                         | four-phase crossing|                     |
                +--------v--------------------v---------+           |
                | register map, arbiter, scheduler, irq |           |
                +--------+------------------------------+           |
                         |                                          |
          +--------------v--------------+   program store           |
          | controller per cluster,     |   (24 elements)           |
          | fail CAM and BIRA where the |                           |
          | cluster's shape has spares  |                           |
          +-------+--------------+------+                           |
                  | spine        | repair chain, a segment   <------+
                  | (1 to 4      | per memory
                  |  stages)     |
          +-------v------+  +----v-------------+
          | collar per   |  | row and column   |
          | memory       |  | repair ports     |
          +-------+------+  +----+-------------+
                  |              |
                 SRAM <----------+           outside the block
```

## Features

- Three memory shapes: 2048x72 single-port with SECDED 64+8 (Hsiao code) in the
  collar and two spare rows and two spare columns, 512x128 with one read and one
  write port and one spare row and two spare columns, and 256x32 single-port
  without spares.
- Two variants over one core. `wm_mbist_full` has the TAP, the WSPs, APB, the
  repair logic and the eFuse port. `wm_mbist_lean` has TAP and WSP access,
  pass/fail and diagnosis, and no APB, repair or eFuse logic. Both ship a default
  build of four clusters (8 + 8 x 2048x72, 16 x 512x128, 16 x 256x32) and a
  reduced build of one memory per shape, so their areas compare directly.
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
- Repair phase after the pass/fail batches of a run with CFG.REPAIR set: for each
  failing memory, a spare pass that test-maps the unused spares, a main pass, the
  analysis, a tentative repair and a verifying rerun. Each pass runs group
  sub-runs over eight I/Os and one-hot sub-runs only inside failing groups.
- One fail CAM per repairable cluster, sized so that every map the spares can
  repair fits, with must-repair rows and columns found on the fly and overflow
  meaning unrepairable. The requirements ask for a fail CAM per collar. It is
  built per cluster instead, because per-collar storage (about 4,400 bits)
  cannot fit the area target, and the feature and its overflow rule stand.
- Spare records of crossing lines and forbidden spare pairs, and a BIRA engine
  that takes must-repair lines first and then every order of the remaining spares
  in parallel, one cell per cycle, with the choice of physical spare checked
  against the records. A new spare on a line a used spare serves supersedes it.
- A serial repair chain per repairable cluster, a segment per memory driving its
  repair ports, with per-segment bypass and clock-gated hold so a rotation never
  moves the ports of a memory in functional use.
- Fuse records with zero skip, a commit bit right after the start bit, parity,
  cumulative programming that never programs a blown bit, and a power-on load
  that applies every committed record before `func_rst_n` is released.
- Functional isolation with safe values and a per-memory `test_active` output.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang,
Python 3 and OpenOCD. `make synth` and `make pnr` also need OpenSTA, OpenROAD
and the ASAP7 platform of the OpenROAD flow scripts in `$FLOW_HOME`.

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of both variants, Verible format check |
| `make test` | every line of `dv/tests/list.txt`, closing with passed and failed counts |
| `make elab` | Yosys reads both builds of both variants and fails on a latch, loop, undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy, and the proof of the equivalent one |
| `make detect` | detection of the strongest algorithm per shape by the reference model |
| `make bira` | the repair-analysis unit testbench on 2,000 random repairable maps per shape and the special maps, with the BIRA figure and every miss |
| `make synth` | area per unit and per collar, the flattened Full total against the target, the Lean total, and static timing at the slow corner |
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
| BIRA, random repairable maps repaired, S72 / T128 | 1,992 / 1,997 of 2,000 (99.60% / 99.85%) | 99.5% | `make bira` (`bira_unit`) |
| BIRA, maps with spare defects repaired, S72 / T128 | 295 / 266 of 300 (98.3% / 88.7%) | none | `make bira` |
| repair phase, one failing S72 cell under MATS+ (35 runs) | 358,995 cycles | 359,776 | `make test` (`repair_single`) |
| repair phase, one failing T128 cell (49 runs) | 126,423 cycles | 127,264 | `make test` (`repair_single`) |
| repair phase, DR-13 case on S72 | 933,212 cycles | 935,008 | `make test` (`repair_dr13`) |
| fuse bits after two insertions and a supersede | 88 bits used, 30 blown | 2,048 | `make test` (`fuse_two_insertions_reboot`) |
| standard-cell area, flattened Full default netlist of the layout flow | 9,055 um2 | 7,081 um2 | `make synth` |
| standard-cell area, Lean default, run that keeps the hierarchy | 6,457 um2 | none | `make synth` |
| worst setup slack, clk 2.22 ns, slow corner, before placement | -809 ps | 0 | `make synth` |
| worst setup slack, tck 20 ns, before placement | +5,551 ps | 0 | `make synth` |
| worst setup and hold slack, clk, slow corner, after placement | -0.6 ps (1 endpoint) / +54.5 ps | 0 | `make pnr` (`3_place`) |
| worst setup and hold slack, tck, slow corner, after placement | +5,496 ps / +67.6 ps | 0 | `make pnr` (`3_place`) |
| tests | 106 passed, 0 failed | all pass | `make test` |
| CI from a clean clone with an empty HOME, eight cores | 22 min 4 s (lint 20 s, test 591 s, elab 36 s, mutants 677 s) | about 10 min | `.ci/run` |
| mutants, deliberate one-line test bugs applied to copies | 27 killed, 3 proved equivalent, of 30 | all killed, at most two waived | `make mutants` |

Test time is counted from the first cycle a macro port of the cluster carries a
test read or write to the rise of `irq` for the controller's DONE, on the reduced
build with one batch. The test-time target is `k*W + 8*(E+1)` plus the pause
cycles. In the concurrent runs of the default build, each batch is checked from
its first access to the release of its collars.

The repair-phase target is the specification's bound `S*(k*W + 8*(E+1) + P) + 256`
for `S` algorithm runs. Every repair test prints each repaired memory's cycles
against it. A pass costs `G + 8*F` runs for `G` groups of eight I/Os (9 on S72, 16
on T128) and `F` failing groups, so one failing cell costs `2*(G + 8) + 1` runs
with the verify rerun: 35 on S72 and 49 on T128. Under March C- at 450 MHz that
is about 1.6 ms for an S72 memory and 0.6 ms for a T128 memory, and under March
SS-R the two pauses of every run are repeated.

The BIRA figure counts the 2,000 random maps per shape, whose defects fall on the
main array, the spare rows and the spare columns in proportion to their cell
counts. The maps with spare defects are drawn apart and reported separately.
This split was chosen after a first estimate with spare defects in a quarter of
the random maps, under which the specified analysis would miss 0.65% of S72 and
1.7% of T128 maps. Every miss of either set is a map whose only cover spends a
spare just to serve a crossing line, which the specified analysis does not try.

The area target is judged on the flattened netlist that the layout flow
synthesizes (area-oriented mapping, slow-corner ASAP7 RVT cells). The table per
unit comes from the `make synth` run that keeps the hierarchy, whose sum is
8,651 um2.

| part | area, um2 | allowance, um2 |
|---|---|---|
| 48 collars (test mux, compare, isolation, readout mask, pipeline flops) | 2,359 | 2,650 |
| 16 SECDED encoder and decoder pairs with their INTEST multiplexers | 1,200 | 1,000 |
| spines and return lines | 109 | 110 |
| four controllers with FIFO, fetch, repair sequencer and program store | 1,607 | 1,150 |
| TAP, 1500 network, wrappers, WBR cells, INTEST registers | 370 | 330 |
| register map, APB, scheduler | 811 | 600 |
| three fail CAMs with spare records, three BIRA engines | 1,063 | 450 |
| repair chains | 777 | 400 |
| fuse controller | 196 | 200 |
| top-level synchronizers and glue | 160 | 100 |

One collar measures 69.3 um2 on S72 (plus 75.0 um2 for its SECDED pair),
56.7 um2 on T128 and 21.5 um2 on S32. The three repair sequencers take 228 um2
of the controller row.

The slack after placement is taken on the Full default with every unit, with
both clocks ideal, before the clock tree. One endpoint fails at the slow corner,
by 0.6 ps: the combinational path from `m72_dout` through the SECDED decoder to
`f72_ded`, which the port constraints give 220 ps in and 900 ps out. A layout of
the same build without the repair units had no failing endpoint (+30 ps). The
program store latches borrow time from their open phase and report a slack of
zero.

## Known issues

Each line gives an open point and its reason.

- The area target is missed. The flattened Full default measures 9,055 um2
  against 7,081 um2. Every allowance row except the collars, the spines and the
  fuse controller is over (table above). The three fail CAMs, spare records and
  BIRA engines take about 1,063 um2 against 450, of which the six parallel
  orders of an S72 engine and the CAM storage are most. The repair chains take
  about 777 um2 against 400, because every segment bit needs a bypass
  multiplexer beside its flop.
- The layout flow maps every asynchronous-reset flop to DFFASRHQNx1, whose unused
  set pin gets a tie cell at floorplan. The flow adds about 3,400 tie cells
  (about 150 um2) that the synthesized netlist does not count.
- Timing before placement misses at 2.22 ns on unbuffered nets. The worst clk
  paths run from the hold synchronizers and the fuse controller's isolation into
  `test_active` and the T128 macro ports (277 loads), and from the registered
  INTEST select through 136 loads and the S72 decoder. After placement and
  buffering one endpoint still fails by 0.6 ps, the functional path from
  `m72_dout` through the SECDED decoder to `f72_ded`. No clock tree, route or
  fast-corner figure exists yet.
- The BIRA misses a cover that needs a spare only to serve a crossing line. It
  repairs 98.3% of the S72 and 88.7% of the T128 maps with spare defects.
- The spare pass cannot read a spare row's cells at the I/Os that spare columns
  serve during the pass, nor a spare column's cells at the rows that spare rows
  serve. A repair can put such a cell in service, and then only the verify rerun
  finds it and the memory ends UNREPAIRABLE. The model sees this in 1 of 2,000
  random S72 maps.
- A chain rotation includes every memory that is isolated when it starts. If a
  wrapper hold on another memory of the cluster ends during a rotation of the
  repair phase (about 20 cycles), that memory's repair ports move while it is
  back in use. The bound checker of the chain reports it, and no test provokes
  it.
- The analysis reads the CAM in entry order, so with several covers the chosen
  one can depend on the arrival order of the cells. Results are valid and
  deterministic for a given stream.
- The repair-phase cycles stay within the bound by about 15 to 20 cycles per run.
- Intra-word idempotent and state coupling faults between two cells of one class
  are detected at about 50%, because a March test over two class values always
  writes both cells alike. They are outside the classes counted for the detection
  target and are printed separately by `make detect`.
- `make coverage` and `make formal` are not built, and `make pnr` has not been
  run on both variants to a routed layout.
- The admission order under a budget that several controllers compete for
  depends on timing. The model generates only schedules that do not depend on it.
- With STOP_ON_FAIL, the result of another batch memory whose only fails come
  from ops in flight after the stop is not defined. The model generates no such
  case.
- ECC INTEST needs `clk` running and the core out of reset, because the collar
  switches to the stimulus only after the synchronized mode reaches it.
- A WDR_REG scan without a capture cannot see that it was refused. Such scans are
  never issued while an access is pending, but the user gets no refusal bit.
- CI misses its aim of about ten minutes: 22 min 4 s on eight cores. `make
  mutants` rebuilds a test binary for every mutant copy, and with 30 rows it took
  28 min 46 s alone on two cores with cold builds.
- The mutant table holds 30 rows, 18 of them in control logic rather than 15.
  Each draw of an odd count gives its extra row to control, and two of the three
  rows that left the table (their lines are gone) were datapath rows.
- Mutants m011, m023 and m031 survive every test because they are equivalent.
  `make mutants` proves each with `scripts/prove_equivalent.py`, a k-induction
  over a miter of the original and the mutated module from reset. eqy alone
  cannot show them, because the mutated value differs from the original in
  states that never read it.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, include files in `rtl/include`, file lists `full_default.f`, `full_reduced.f`, `lean_default.f` and `lean_reduced.f` |
| `dv/` | reference model, testbench, bound checkers, unit testbenches (controller, repair analysis), OpenOCD test, generated cases |
| `doc/` | specification, test plan, design review |
| `syn/` | synthesis, area report, SDC and layout flow configuration |
| `sw/` | C register header for both variants |
| `scripts/` | lint, elaboration, test runner, mutant and equivalence scripts |
