# wisent-mbist

wisent-mbist is a memory built-in self-test and repair block in Verilog-2005 for
up to 64 SRAM and ROM macros that sit outside it. Memories of one shape form a
cluster, and each cluster has its own at-speed March controller, a broadcast
spine, a thin collar per memory and an IEEE 1500 wrapper. Clusters whose memories carry
spare rows and columns also have a fail CAM, a redundancy analysis (BIRA) engine
and a serial repair chain, and one fuse controller stores proven repairs in an
eFuse array and loads them at power-on. An IEEE 1149.1 TAP, one wrapper serial
port per cluster and an APB4 slave reach one register map. The design is aimed
at least area at 450 MHz on ASAP7. This README describes version 1.2, which
adds transparent in-field test of idle memories to version 1.1 (ROM BIST and
the isolation and layout-closure changes after version 1.0). See Release status
for its misses and open figures.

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

- Four memory shapes: 2048x72 single-port with SECDED 64+8 (Hsiao code) in the
  collar and two spare rows and two spare columns, 512x128 with one read and one
  write port and one spare row and two spare columns, 256x32 single-port
  without spares, and a 2048x32 ROM with one read port.
- Two variants over one core. `wm_mbist_full` has the TAP, the WSPs, APB, the
  repair logic and the eFuse port. `wm_mbist_lean` has TAP and WSP access,
  pass/fail and diagnosis, ROM BIST included, and no APB, repair or eFuse logic.
  Both ship a default build and a reduced build (see Builds below), so their
  areas compare directly.
- ROM BIST. Each ROM collar compresses every test read into a 32-bit MISR
  (x^32 + x^22 + x^2 + x + 1). The ROM read algorithm reads every word up and
  then down, and the controller ends it with a signature check against the
  memory's field of the `ROM_SIGNATURE` parameter, whose fail is logged like a
  read's. STOP_AT and the readout return partial signatures, so software can
  bisect to the first wrong word by reruns. Any other algorithm, order or
  background on a ROM controller, and ROM read on an SRAM controller, is
  refused at the start.
- In-field test of idle memories while the chip runs, in a Full build with
  the top parameter `INFIELD` at 1 (the Full reduced build; the default builds
  leave it at 0 and carry none of it). On a programmed period or a kick, the
  in-field sequencer picks the next eligible memory round robin, borrows it
  through a four-phase handshake on `ift_req` and `ift_gnt`, and tests it alone
  on its controller. An SRAM is tested by transparent March C- with signature
  prediction: a prediction pass reads every word five times, the test pass
  writes the complement of each word just read, and the parity and bit 0 of
  every read, returned on two lines, are compressed into two 32-bit signatures
  that must agree. Every word is inverted four times, so a memory is handed
  back with its original contents, after a preemption or an abort too. A ROM
  is tested by ROM read and its signature. Results (sticky fail bits, last
  memory and outcome, count) and two interrupts are the in-field test's own,
  and the boot and manufacturing results are left untouched.
- IEEE 1149.1 TAP with IDCODE, BYPASS, a segment-select register and private
  instructions that chain the selected wrappers. IEEE 1500 wrappers with WS_BYPASS,
  WS_PRELOAD, WS_SAFE, WS_CLAMP, WS_INTEST on the SECDED logic and register
  access. Two-bit transfer cells on every macro enable and clock-gate enable,
  passed through clk synchronizers.
- Register access over APB and over every wrapper through a four-phase crossing
  that survives a reset of either clock domain alone. A refused WDR_REG update
  is reported by the REFUSED bit of the next capture.
- March controllers with 20-bit microcode, MATS+, March C-, March SS and March SS
  with two retention pauses in ROM, user programs in a shared 24-element store,
  fast-row, fast-column and complement orders, four data backgrounds from per-shape
  scramble tables, one op per cycle and element prefetch.
- Per-memory power weights and a budget, with at most one admission per cycle.
- Diagnosis FIFO with start at the Nth fail, stop-on-fail, drop counting,
  stop-at an element, address and op, and bit-level readout in 32-bit windows.
- Repair phase after the pass/fail batches of a run with CFG.REPAIR set: for each
  failing memory, a spare pass that test-maps the unused spares in two mappings
  (so that every spare cell a repair can use is read), a main pass, the analysis,
  a tentative repair and a verifying rerun. Each pass runs group sub-runs over
  eight I/Os and one-hot sub-runs only inside failing groups.
- One fail CAM per repairable cluster, sized so that every map the spares can
  repair fits, with must-repair rows and columns found on the fly and overflow
  meaning unrepairable. The requirements ask for a fail CAM per collar. It is
  built per cluster instead, because per-collar storage (about 4,400 bits)
  cannot fit the area target, and the feature and its overflow rule stand.
- Spare records of crossing lines and forbidden spare pairs, and a BIRA engine
  that takes must-repair lines first and then every order of the remaining spares
  in parallel, one cell per cycle, with the choice of physical spare checked
  against the records. A crossing line that a new spare leaves open is served by
  a free spare of the other kind where that spare is itself valid. A new spare on
  a line that a used spare serves supersedes it tentatively, and a failed or
  aborted verify puts the old spare back as it was.
- A bit-serial repair chain per repairable cluster: a shift-register segment per
  memory that drives its repair ports directly, with one bypass multiplexer and
  one clock gate per segment. An access rotates only its target segment and a
  merge window, so no other memory's ports ever move.
- Fuse records with zero skip, a commit bit right after the start bit, parity,
  cumulative programming that never programs a blown bit and touches only the
  memories with pending spares (a flag per memory outside the chain), and a
  power-on load that applies every committed record before `func_rst_n` is
  released.
- Functional isolation with safe values and a per-memory `test_active` output.
  Requests drop at the isolating edge and the outputs hold 0 from the next one,
  so a read the macro took at that edge still returns its word. The wrapper
  holds and the isolation of a fuse access reach the collars through registered
  copies, and each S72 collar registers its own INTEST enable.
- One cluster module per cluster (wrapper, controller, spine, collars of its
  shape and, where the shape has spares, the fail CAM, BIRA and repair chain)
  under a core that holds the shared units.
- Configuration registers, diagnosis FIFO entries and the program store held in
  latches behind a registered write.

## Builds

| build | file list and parameters | clusters (shape x memories) | ROM |
|---|---|---|---|
| Full default | `rtl/full_default.f`, the top's default parameters | S72 x 8, S72 x 8, T128 x 16, S32 x 16 | none |
| Full reduced | `rtl/full_reduced.f`, `rtl/full_reduced.params` (`INFIELD=1`) | S72 x 1, T128 x 1, S32 x 1, R32 x 1 | global memory 3, with the signature of `dv/tests/cases/rom_image.hex` |
| Lean default | `rtl/lean_default.f`, the top's default parameters | as Full default | none |
| Lean reduced | `rtl/lean_reduced.f`, `rtl/lean_reduced.params` | as Full reduced | as Full reduced |

Both tops have the R32 port group (`fr32_*`, `mr32_*`) after the S32 group. It
is sized by the number of ROMs, with one field kept in a build without a ROM,
whose outputs are 0 and whose inputs are ignored. The testbench also builds the
reduced file lists without the ROM cluster (`build/sim_norom/Vtb` and
`build/simlean_norom/Vtb`), for the tests of an absent controller only.

The Full top has the in-field handshake group `ift_req` and `ift_gnt`, one bit
per memory when `INFIELD` is 1 and one bit otherwise, with `ift_req` at 0 and
`ift_gnt` ignored. If you integrate in-field test, you set `INFIELD` to 1 and
connect each memory's request and grant to the agent that owns the memory in
the system. That agent raises the grant once it has stopped accessing the
memory and keeps the memory idle until the request falls, and it can take the
memory back early by dropping the grant. The Lean top has no in-field test.

If you integrate a ROM, you give the top its expected signature in the
2048-bit parameter `ROM_SIGNATURE`, whose field `k` (bits `32k+31:32k`) belongs
to global memory `k`. Fields of SRAMs are not used. You compute a field from a
hex image of the ROM, 2,048 lines of 8 hex digits with address 0 first:

```
python3 scripts/rom_signature.py rom_image.hex
```

The script prints the signature as 8 hex digits, using the reference model's
MISR. For the test image it prints `14db70f1`, which the reduced builds carry
as `ROM_SIGNATURE=2048'h14db70f1_00000000_00000000_00000000` (field 3). A ROM
whose field does not match its contents ends FAIL.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang,
SymbiYosys with Yices and Bitwuzla, Python 3 and OpenOCD. `make synth`,
`make pnr` and `make gls` also need OpenSTA, OpenROAD, Icarus Verilog and the
ASAP7 platform of the OpenROAD flow scripts in `$FLOW_HOME`.

The test command, which CI runs through `.ci/run`, is:

```
make lint test-mutants elab formal
```

`make test-mutants` runs the whole test list of `make test` and every row of
`make mutants` in one set of job slots, and gives the same results as the two
targets run one after the other. The compile processes of every build take
their slots from the same make jobserver (GNU make 4.4 or later, else each
build gets a fixed number of compile jobs), so the wall-clock time-outs never
measure an overloaded machine. A mutant starts once its test has passed
unmodified in the same run, and a row whose recorded build rebuilds its model
whole starts its build at once. The dearest chains of work start first, by the
CPU seconds recorded in `dv/tests/cpu_seconds.txt` and
`dv/mutants/cpu_seconds.txt`. `.ci/run` starts `test-mutants`, `lint`, `elab`
and `formal` at once, with `test-mutants` at niceness 10, so that the proofs,
whose time-outs are wall-clock limits, keep their share of the machine. A test
that runs several processes at once, such as `repair_cases_fresh` with its two
workers, holds one job slot for each (`jobs=` in `dv/tests/list.txt`).

The runner stops a build after 1,800 s (`BUILD_TIMEOUT` in
`scripts/run_tests.py`), and a fresh clone builds every model cold. Verilator
inlines every task into the process that calls it, so each test runner process
of `tb_top` becomes one coroutine, up to 20 MB of C++ for the isolation tests.
gcc needs about ten minutes of CPU to compile that file at -O1 and 49 s at -O0,
so the files that hold only testbench processes are compiled like the cold code,
without optimization (`dv/tb/tb_objects.mk`). The design logic keeps -O1. A
per-task `no_inline` is no way out, because Verilator 5.052 refuses it in a
configuration file and, for a task that drives module signals, in the
metacomment too (IMPURE). The table gives the cold build of each model alone
with eight compile jobs and the compiler cache disabled, on this machine while
other builds kept its load between 13 and 25. The runner column comes
from `python3 scripts/run_tests.py -j 8` on a fresh compiler cache with 18 tests
across all seven models, which built every model at once in the runner's eight
job slots and passed every test in 552 s. The last column gives the earlier
figures, the one of `build/sim_reduced/Vtb` from the same kind of build
and the others as the runner recorded them in `dv/tests/cpu_seconds.txt`.

| model | wall time alone | CPU time alone | wall time in the runner | CPU time with the processes at -O1 |
|---|---|---|---|---|
| `build/sim_reduced/Vtb` | 296 s | 313 s | 345 s | 1,375 s (597 s wall on eight jobs) |
| `build/sim_default/Vtb` | 507 s | 464 s | 489 s | 1,050 s |
| `build/simlean_reduced/Vtb` | 183 s | 211 s | 276 s | 926 s |
| `build/simlean_default/Vtb` | 233 s | 295 s | 328 s | 230 s (already at -O0) |
| `build/sim_norom/Vtb` | 199 s | 250 s | 314 s | 227 s (already at -O0) |
| `build/simlean_norom/Vtb` | 152 s | 193 s | 249 s | 172 s (already at -O0) |

The unit benches do not use `tb_top` and build in 3 s to 128 s of CPU.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of both variants, Verible format check, and a check that every coverage line waiver names exactly one line and every unit waiver an existing unit |
| `make test` | every line of `dv/tests/list.txt`, longest first, closing with passed and failed counts |
| `make elab` | Yosys reads both builds of both variants and fails on a latch, loop, undriven or multiply driven net |
| `make test-mutants` | `make test` and `make mutants` in one set of job slots, as CI runs them |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy, and the proofs of the equivalent ones; it fails on a row whose line has moved (the row must name its line again), that does not build, or that has no passing test to run against |
| `make formal` | the SymbiYosys unit proofs of `formal/`, each with a five-minute limit |
| `make coverage` | line, branch and covergroup coverage of every simulation test on instrumented builds, per unit; not in CI, about 22 minutes with `COV_JOBS=8 COV_SIM_JOBS=4` on eight free cores |
| `make detect` | detection of the strongest algorithm per shape and of the ROM fault models by the reference model |
| `make bira` | the repair-analysis unit testbench on two sets of 2,000 repairable maps per shape and the special maps, with both BIRA figures and every miss |
| `make synth` | area per unit and per collar from a run that keeps the hierarchy, then the flattened netlists of the layout flow's synthesis before and after buffering by OpenROAD's `repair_design` and `repair_timing -hold`: the buffered Full area against the target, the Lean areas, the hold buffers, and slack per clock with ideal clocks (setup and recovery at the slow corner, hold and removal at both corners), failing on negative or missing slack, and last the area per collar of every shape, the ROM collar included, from a hierarchical run of the Full reduced build, and the in-field additions of that build (each collar shape, each spine, the sequencer with its register fields, and every module that grew) against a second hierarchical run of it at `INFIELD` 0 |
| `make pnr` | the OpenROAD flow on the Full and then the Lean reduced build (one memory per shape, the ROM cluster included) through detailed route, and a report per layout of cells, area, utilization, setup and hold slack per clock at both corners on the extracted layout, router DRC violations, unrouted nets, antenna violations by net, and the minimum and maximum delay of every port; `make pnr-full_reduced` and `make pnr-lean_reduced` lay out one build, and `make pnr-report-full_reduced` and `make pnr-report-lean_reduced` report an existing layout again |
| `make gls` | the layout flow's netlist of each default build simulated in Icarus from X: reset, control outputs known, TAP, registers, MATS+ with and without a fault on one memory of each SRAM shape, the S72 functional port through SECDED, the T128 functional ports, and the unused R32 port group at 0 with its inputs driven to ones; it shares the flow synthesis in `build/flow_synth_full` and `build/flow_synth_lean` with `make synth` |

The three flows use the platform's xp drive strengths, because both reduced
layouts with them are routed without DRC violations and meet timing at both
corners. `PNR_XP_CELLS=0` on the command line of `make synth`, `make pnr` or
`make gls` leaves them out, as the platform's list of cells not to use does. `NUM_CORES` sets the number of OpenROAD threads, by default the
number of cores up to four.

## Measured results

The test, mutant, CI and synthesis figures were measured on this RTL, and so
were the gate-level figures. The area of the
counter resets was measured apart, on the RTL before the in-field test. The coverage
figures belong to the version 1.1 RTL. The layout rows with the xp cells
describe this RTL and constraints, the Full reduced build with the in-field
test, and those without them the reduced builds of three clusters, before the
ROM cluster was added and before the macro ports took their full budget (see
the known issues).

| figure | result | target | measured by |
|---|---|---|---|
| test time, MATS+, S72 / T128 / S32 | 10,248 / 2,572 / 1,288 cycles | 10,272 / 2,592 / 1,312 | `make test` (`bist_test_time_a0`) |
| test time, March C- | 20,490 / 5,131 / 2,569 cycles | 20,536 / 5,176 / 2,616 | `make test` (`bist_test_time_a1`) |
| test time, March SS | 45,066 / 11,275 / 5,641 cycles | 45,112 / 11,320 / 5,688 | `make test` (`bist_test_time_a2`) |
| test time, March SS-R, pauses included in both columns | 180,234 / 45,067 / 22,537 cycles | 180,288 / 45,120 / 22,592 | `make test` (`bist_test_time_a3`) |
| detection of March SS-R over the covered fault classes, S72 / T128 / S32 | 100% / 100% / 100% | 99% | `make detect` |
| detection counting intra-word coupling between cells of one class | 96.2% / 96.9% / 94.9% | none | `make detect` |
| test time, ROM read on R32 | 4,109 cycles | 4,120 cycles | `make test` (`rom_pass`) |
| detection of the ROM fault models by the signature (every I/O stuck-at and word line, every cell by linearity checked on 512 sampled cells, 512 sampled addresses per decoder fault) | 67,843 of the 67,843 faults that change a read value (67,904 injected), 0 aliasing | every one | `make detect` |
| standard-cell area of one ROM collar, reduced build (of which the MISR register 11.04 um2) | 29.70 um2 | none | `make synth` |
| in-field detection of transparent March C- with signature prediction over random contents, covered classes (stuck-at, transition, read-destructive, incorrect read, inversion and idempotent coupling between words, address decoder), S72 / T128 / S32 | 11,620 of 11,620 / 13,412 of 13,412 / 10,340 of 10,340 (100%), 0 aliasing | 99% | `make detect` |
| in-field detection printed apart: state coupling between words; inversion, idempotent and state coupling inside one word; deceptive read-destructive | 100%; 100%, about 51%, about 51%; about 50% | none | `make detect` |
| in-field test time, S72 / T128 / S32 / R32 | 28,678 / 7,176 / 3,589 / 4,104 cycles | 28,760 / 7,256 / 3,672 / 4,120 | `make test` (`ift_pass`) |
| in-field preemption latency, grant fall to `ift_req` fall, worst over every phase, S72 / T128 / S32 / R32 | 8,203 / 2,063 / 1,033 / 17 cycles | 8,224 / 2,080 / 1,056 / 32 | `make test` (`ift_preempt_*`) |
| fault-free memories holding exactly their original words after an in-field end other than a hold or a reset (pass, preemption and abort in every element) | every end checked, every word | all | `make test` (`ift_pass`, `ift_preempt_*`, `ift_abort_*`, `ift_cases_*`) |
| in-field additions in the Full reduced build, hierarchical run at `INFIELD` 1 against 0: S72 / T128 / S32 collar, sequencer with its registers, whole build | +14.96 / +38.13 / +10.34 um2 each, 134.57 um2, +251.16 um2 | none | `make synth` |
| memories under test at once, default build, budget admitting all | 48 | 48 | `make test` (`bist_default_all`) |
| BIRA, random repairable maps repaired, S72 / T128 | 2,000 / 2,000 of 2,000 (100% / 100%) | 99.5% | `make bira` (`bira_unit`) |
| BIRA, repairable maps with at least one spare defect, S72 / T128 | 1,993 / 1,991 of 2,000 (99.65% / 99.55%) | 99.5% | `make bira` (`bira_unit`) |
| repair phase, one failing S72 cell under MATS+ (36 runs) | 369,788 cycles | 370,912 | `make test` (`repair_single`) |
| repair phase, one failing T128 cell (50 runs) | 129,396 cycles | 130,676 | `make test` (`repair_single`) |
| repair phase, DR-13 case on S72 | 1,026,046 cycles | 1,028,832 (100 runs) | `make test` (`repair_dr13`) |
| repair phase, dead word line on T128 (298 runs) | 768,740 cycles | 775,476 | `make test` (`repair_sa_wl`) |
| repair phase, T128 row with fails in eight groups under the one-element user program ⇑(wD,rD,w~D,r~D) (162 runs) | 335,188 cycles | 336,340 | `make test` (`repair_program_t128`) |
| repair phase, the same program on memory 16 of the default build, fails in five groups (114 runs) | 236,035 cycles | 236,884 | `make test` (`repair_program_default`) |
| power-on load, reduced build, blank array / two records | 451 / 708 cycles | 576 / 893 | `make test` (`fuse_load_time`) |
| power-on load, default build, blank array / one S72 record / one T128 record | 451 / 887 / 1,005 cycles | 576 / 1,084 / 1,189 | `make test` (`fuse_load_time_s72_default`, `fuse_load_time_t128_default`) |
| fuse bits after two insertions and a supersede | 88 bits used, 30 blown | 2,048 | `make test` (`fuse_two_insertions_reboot`) |
| standard-cell area, flattened Full default netlist of the layout flow after `repair_design` and the hold repair (85,348 cells) | 9,108 um2 | 7,081 um2 | `make synth` |
| the same netlist after `repair_design` alone (76,980 cells), as synthesized (71,907 cells), and the run that keeps the hierarchy | 8,254 / 7,119 / 7,075 um2 | none | `make synth` |
| hold buffers that `repair_timing -hold` inserts, Full / Lean default | 8,368 cells, 854 um2 / 5,931 cells, 605 um2, all HB4xp67 | none | `make synth` |
| Full default with the xp drive strengths left out, on the RTL before the lag counter's op index had a reset and before the hold repair: after `repair_design`, as synthesized, run that keeps the hierarchy | 9,527 / 8,304 / 7,896 um2 | 7,081 um2 on the buffered netlist | `make synth PNR_XP_CELLS=0` |
| standard-cell area, Lean default: after `repair_design` and the hold repair (64,093 cells), after `repair_design` alone (58,162 cells), flattened (54,109 cells), run that keeps the hierarchy | 6,697 / 6,092 / 5,101 / 5,399 um2 | none | `make synth` |
| area of the asynchronous resets on every counter and index that sequences a state machine or decides when something ends (engine, lag counter, diagnosis, BIRA, scheduler), against version 1.1, measured on the RTL before the in-field test and the two repair-abort fixes and before the hold repair: Full after `repair_design` / synthesized / hierarchical, Lean the same | +68.0 / +71.9 / +65.1 um2, +40.1 / +38.1 / +34.5 um2 | none | `make synth` |
| worst slack after `repair_design` and the hold repair, ideal clocks, Full default: setup at the slow corner, clk 2.22 ns, tck 20 ns, paths under a maximum-delay exception; hold at the slow / fast corner, clk, tck; recovery; removal at the slow / fast corner | 0 ps (a program-store latch borrowing), +5,587 ps, +320 ps; +50.2 / +0.6 ps, +66.6 / +30.1 ps; +1,840 ps; +292 / +143 ps; total negative slack 0 | 0 | `make synth` |
| the same for the Lean default | 0 ps, +5,622 ps, +286 ps; +50.2 / +2.2 ps, +66.6 / +30.1 ps; +1,855 ps; +281 / +139 ps; total negative slack 0 | 0 | `make synth` |
| worst clk hold slack of the synthesized netlist, before buffering, slow / fast corner: Full, Lean | -33.1 / -94.5 ps (1,558 / 5,440 endpoints), -32.3 / -93.8 ps (568 / 4,464 endpoints) | none | `make synth` |
| ports with a minimum and a maximum delay, Full / Lean | 17,360 of 17,360 (the one-bit `ift_req` and `ift_gnt` included), 16,241 of 16,241 | all | `make synth` |
| Full reduced layout (one memory per shape, four clusters with the ROM, `INFIELD` at 1), routed: cells, standard-cell area, utilization | 31,876 cells, 3,638 um2, 48.7% (946 hold buffers, 96.5 um2) | none | `make pnr-full_reduced` |
| the same layout: router DRC violations, unrouted nets, antenna violations, data ports with a minimum and a maximum delay | 0, 0, 0, 1,347 of 1,347 | 0, 0, 0, all | `make pnr-full_reduced` |
| the same layout on extracted parasitics with propagated clocks, worst setup / hold slack at the slow corner: clk 2.22 ns, tck 20 ns, paths under a maximum-delay exception, recovery / removal | 0 ps (a program-store latch borrowing) / +41.9 ps, +5,541 / +65.2 ps, +209 ps, +1,286 / +174 ps; total negative slack 0 in every group | 0 | `make pnr-full_reduced` |
| the same at the fast corner | 0 ps (the same latch) / +18.2 ps, +5,780 / +29.4 ps, +803 ps, +1,733 / +86 ps; total negative slack 0 | 0 | `make pnr-full_reduced` |
| Lean reduced layout (one memory per shape, four clusters with the ROM), routed: cells, standard-cell area, utilization | 18,571 cells, 2,129 um2, 48.2% (444 hold buffers, 45.3 um2) | none | `make pnr-lean_reduced` |
| the same layout: router DRC violations, unrouted nets, antenna violations, data ports with a minimum and a maximum delay | 0, 0, 0, 1,137 of 1,137 | 0, 0, 0, all | `make pnr-lean_reduced` |
| the same layout, worst setup / hold slack at the slow corner: clk, tck, maximum-delay paths, recovery / removal | 0 ps (the same latch) / +34.7 ps, +5,578 / +64.0 ps, +205 ps, +1,536 / +77 ps; total negative slack 0 | 0 | `make pnr-lean_reduced` |
| the same at the fast corner | 0 ps / +16.8 ps, +5,797 / +28.4 ps, +804 ps, +1,879 / +32 ps; total negative slack 0 | 0 | `make pnr-lean_reduced` |
| Full reduced layout with the xp drive strengths left out (three clusters, before the ROM), routed: cells, standard-cell area, utilization | 25,707 cells, 3,185 um2, 45.3% (848 hold buffers, 62 um2) | none | `make pnr-full_reduced PNR_XP_CELLS=0` |
| the same layout: router DRC violations, unrouted nets, antenna violations, data ports with a minimum and a maximum delay | 0, 0, 0, 1,241 of 1,241 | 0, 0, 0, all | `make pnr-full_reduced PNR_XP_CELLS=0` |
| the same layout on extracted parasitics with propagated clocks, worst setup / hold slack at the slow corner: clk 2.22 ns, tck 20 ns, paths under a maximum-delay exception, recovery / removal | 0 ps (a program-store latch borrowing) / +31.7 ps, +5,609 / +66.4 ps, +317 ps, +1,480 / +161 ps; total negative slack 0 in every group | 0 | `make pnr-full_reduced PNR_XP_CELLS=0` |
| the same at the fast corner | 0 ps (the same latch) / +13.9 ps, +5,810 / +29.9 ps, +849 ps, +1,806 / +88 ps; total negative slack 0 | 0 | `make pnr-full_reduced PNR_XP_CELLS=0` |
| Lean reduced layout with the xp drive strengths left out (three clusters, before the ROM), routed: cells, standard-cell area, utilization | 14,259 cells, 1,844 um2, 45.3% (37 hold buffers, 2.7 um2) | none | `make pnr-lean_reduced PNR_XP_CELLS=0` |
| the same layout: router DRC violations, unrouted nets, antenna violations, data ports with a minimum and a maximum delay | 0, 0, 0, 1,039 of 1,039 | 0, 0, 0, all | `make pnr-lean_reduced PNR_XP_CELLS=0` |
| the same layout, worst setup / hold slack at the slow corner: clk, tck, maximum-delay paths, recovery / removal | 0 ps (the same latch) / +37.4 ps, +5,616 / +64.3 ps, +362 ps, +1,520 / +167 ps; total negative slack 0 | 0 | `make pnr-lean_reduced PNR_XP_CELLS=0` |
| the same at the fast corner | 0 ps / +10.5 ps, +5,815 / +28.6 ps, +870 ps, +1,866 / +76 ps; total negative slack 0 | 0 | `make pnr-lean_reduced PNR_XP_CELLS=0` |
| gate-level simulation of the layout flow's netlists from X in Icarus: Full (71,907 cells, the one-bit in-field ports included) and Lean (54,109 cells) | both pass, 0 errors, 0 X reports, no unknown control output after reset, Full in 114 s and Lean in 107 s | pass | `make gls` |
| line and branch coverage per unit over the whole list, Full and Lean builds merged, on the version 1.1 RTL and test list | every unit at 90% or with each miss waived, lowest `wm_repair_seq` 93.1% / 93.7%, the ROM collar 25 of 25 lines and 14 of 14 branches; every covergroup bin hit (run x shape x order x background 180/180, repair outcome x shape 12/12, CAM overflow by op 6/6, fuse errors 4/4, reset x programming phase 18/18, reset x load phase 15/15, ROM runs 7/7, ROM refusals 5/5, ROM collar events 6/6, resets in a ROM run 3/3) | 90% | `make coverage` |
| unit proofs: diagnosis FIFO, register crossing, fail CAM, repair chain, fuse controller (blown, commit) | 12 tasks proved, 68 s beside the tests and mutants in `.ci/run` | all proved within 5 min | `make formal` |
| tests | 337 of 337 passed, none listed known failing | all pass | `make test` in `.ci/run` |
| CI from a clean clone with an empty HOME, eight cores, beside a `make pnr-lean_reduced` with seven threads / earlier alone | 27 min 2 s (1,622 s; lint 78 s, elab 75 s and formal 87 s beside the tests and mutants), 10,652 s of CPU for the tests and mutants / 22 min 57 s (1,377 s, 330 tests, on the RTL before the start refusal during a REPAIR_SEL read) | under 30 min | `.ci/run` |
| mutants, deliberate one-line test bugs applied to copies | 37 killed, 3 proved equivalent (m011, m023, m031), of 40 (20 control, 20 datapath; m037 to m046 from the ROM work) | all killed, at most two waived | `make mutants` in `.ci/run` |

Test time is counted from the first cycle a macro port of the cluster carries a
test read or write to the rise of `irq` for the controller's DONE, on the reduced
build with one batch. The test-time target is `k*W + 8*(E+1)` plus the pause
cycles. In the concurrent runs of the default build, each batch is checked from
its first access to the release of its collars.

The repair-phase bound is the specification's `S*(k*W + 8*(E+2) + P) +
6*(2*L + 8) + 256` for `S` algorithm runs and segment length `L`. Every repair
test prints each repaired memory's cycles against it. A pass costs `G + 8*F` runs
for `G` groups of eight I/Os (9 on S72, 16 on T128) and `F` failing groups, and
the second mapping of the spare pass one group and its one-hot sub-runs if it
fails. One failing cell outside that group costs `2*(G + 8) + 2` runs with the
verify rerun: 36 on S72 and 50 on T128. Under March C- at 450 MHz that is about
1.6 ms for an S72 memory and 0.6 ms for a T128 memory, and under March SS-R the
two pauses of every run are repeated. The power-on load bound is
`64*(T + 4) + A*(3*L + 24) + 64*S + 64 + C` for an eFuse read latency `T`, `A`
applied and `S` skipped records, and the clearing pass `C` (`N*L` cycles for
`N` memories) of the longest chain that receives a record, because the load
waits for it in its first access of each chain.

The BIRA figure counts two sets of 2,000 repairable maps per shape: maps whose
defects fall on the main array and the spares in proportion to their cell
counts, and maps with at least one defect on a spare. Every miss of the second
set is a map in which a new spare forms a forbidden pair with a used spare.
Exhaustive search repairs those by moving the used spare's line to another
physical spare, which the specified analysis does not do.

The area target is judged on the flattened Full default netlist of the layout
flow's synthesis (area-oriented mapping, slow-corner ASAP7 RVT cells, xp drive
strengths included) after OpenROAD's `repair_design` has buffered it for
fanout, slew and capacitance without placement and `repair_timing -hold` has
buffered it for hold, and `make synth` times that same netlist. Plain
`repair_design` leaves cells without a location alone, so its pre-placement
round does the buffering, with wires that add no load. The hold repair uses the
layout flow's hold margin (`HOLD_SLACK_MARGIN`, 0 by default) and works on both
corners, so the judged area carries the delay cells that the macro ports'
minimum output delay of -150 ps needs. The table per unit comes from the
`make synth` run that keeps the hierarchy, whose sum is 7,075 um2. The
allowances are for that run.

| part | area, um2 | allowance, um2 |
|---|---|---|
| 48 collars (test mux, compare, isolation, readout mask, pipeline flops) | 1,861 | 2,100 |
| 16 SECDED encoder and decoder pairs with their INTEST multiplexers | 922 | 1,000 |
| spines and return lines | 148 | 100 |
| four controllers with FIFO, fetch, repair sequencer and program store | 1,276 | 1,170 |
| TAP, 1500 network, wrappers, WBR cells, INTEST registers | 339 | 320 |
| register map, APB, scheduler | 662 | 600 |
| three fail CAMs with spare records, three BIRA engines | 976 | 700 |
| repair chains | 538 | 430 |
| fuse controller | 189 | 180 |
| top-level synchronizers and glue | 165 | 100 |

One collar measures 54.5 um2 on S72 (plus 57.6 um2 for its SECDED pair),
45.6 um2 on T128 and 16.3 um2 on S32. The ROM collar, which only the reduced
builds hold, measures 29.7 um2 in the hierarchical run of the Full reduced
build that `make synth` also makes, 11.0 um2 of it the MISR. The flattened
netlist holds 71,907 cells, 1,188 of them BUFx2.

The in-field additions are measured in the Full reduced build, whose
hierarchical run at `INFIELD` 1 is compared with a second run of the same build
at `INFIELD` 0. Each figure is the area at 1 minus the area at 0, with every
submodule of the instance included.

| part | added, um2 |
|---|---|
| S72 collar, with its test path and SECDED pair | 14.96 |
| T128 collar | 38.13 |
| S32 collar | 10.34 |
| ROM collar | 0.00 |
| spine of each SRAM cluster | 0.34 |
| sequencer (`wm_infield_seq` with its signature and count registers) | 111.45 |
| in-field register fields (control, period, grant wait, eligible mask) | 10.60 |
| rest of the register map (sticky fail bits, decode, read data, interrupts, arbitration) | 12.52 |
| whole build | 251.16 |

The controllers take most of the remainder (53.0 um2 over four). Units without
in-field logic move by up to 2.3 um2 either way between the two runs.

The formal proofs of `make formal`, each a harness around the unit's RTL. The
clock gates become enables of single-clock flops (`formalff -declockgate`), and
each proof carries invariants that are proved with it.

| proof | property | engine | result and time in `.ci/run` |
|---|---|---|---|
| diagnosis FIFO, 2 collars, 8 address bits, depth 4 | count equal to the pointer difference, entries match a reference queue | k-induction, Bitwuzla | proved in 2 s, cover reached in 1 s |
| register crossing | without resets each request performed exactly once with its shifted fields, with one fall of each reset no phantom or repeated access | abc pdr, multiclock | proved in 71 s and 78 s, covers reached in 6 s and 1 s |
| fail CAM, T128 shape | no cell that fits is lost, overflow only for a map no choice of spares repairs | k-induction, Bitwuzla | proved in 50 s, cover reached in 45 s |
| repair chain, three T128 memories | a segment that is not the target never changes | k-induction, Bitwuzla | proved in 1 s, cover at step 158 in 70 s |
| fuse controller, `blown`, one T128 memory | no pulse on a bit that reads as blown, with any contents and a core reset at any time | k-induction, depth 12 | proved in 25 s |
| fuse controller, `commit`, one T128 memory, one programming run | COMMIT blown only when the array holds the whole verified record | k-induction, depth 4 | proved in 71 s |

The whole of `make formal` took 79 s with eight jobs beside the tests and mutants. The
latch entries of the diagnosis FIFO and of the fail CAM are replaced by a cycle
model of a latch word loaded from a flop on the same edge, so the latch timing
itself is left to static timing. The CAM is not proved at the S72
shape, the fuse controller not with S72 records or several memories, and the
chain not with more than three memories (each `.sby` gives its reason).

## Known issues

Each line gives an open point and its reason.

- The area target is missed. The buffered, flattened Full default measures
  9,108 um2 against 7,081 um2 (`make synth`, xp drive strengths used). As
  synthesized it measures 7,119 um2, the pre-placement round of
  `repair_design` adds 1,134 um2 and the hold repair 854 um2. The hold repair
  inserts 8,368 HB4xp67 delay cells for the minimum output delay of -150 ps on
  the macro control and repair ports. Before it, 5,440 endpoints fail hold at
  the fast corner and 1,558 at the slow corner. On an earlier netlist without
  the xp cells, a trace of the changes of `repair_design` found 7,192 inserted
  buffers, all from its gain buffering and none for a slew, capacitance or
  fanout violation (827 um2, of which 515 um2 on nets of more than ten loads),
  and 11,315 upsized cells, nearly all driving output ports against the SDC's
  port load (385 um2). The largest sources are per-bit selects that the
  specification requires (the S72 INTEST enable, the T128 output hold,
  `test_active` into the macro multiplexers, the class values into the write
  data). Eight of the ten rows of the run that keeps the hierarchy are over
  their allowances, and that run sums to 7,075 um2 against 6,700 um2. The
  three largest overruns are the fail CAMs and BIRA engines (976 against 700
  um2), the repair chains (538 against 430 um2) and the controllers (1,276
  against 1,170 um2). The rest of the CAM row is the BIRA feed multiplexer and
  the per-order marks, and the controller row is the program-store read
  multiplexer, the readout window and the engine's element register. The best
  figure after `repair_design` alone is 8,170 um2, on the RTL before the fetch
  pointer and the lag counter's op index had their resets. The asynchronous
  resets on every counter and index that sequences a state machine or decides
  when something ends (the engine's op index, pause counters and last-element
  flags, the lag counter's last op index, the diagnosis skip, bit and hold
  counters, the BIRA counters and per-order marks and the scheduler's batch
  weights) add 68.0 um2 to the figure after `repair_design`, 71.9 um2 to the
  synthesized one and 65.1 um2 to the run that keeps the hierarchy
  (`make synth`, against version 1.1), and 40.1, 38.1 and 34.5 um2 to Lean. These
  figures were measured before the two small fixes of the repair sequencer and
  the engine for an abort in the cycle that picks a memory and in a
  command-only batch (a few gates, no flop).
- The S72 collar's INTEST enable is one flop per collar, set only under the
  collar's output hold and cleared a cycle before the hold ends, and the SDC
  declares one false path from each such flop to its own collar's `f72_rdata`,
  `f72_sec` and `f72_ded`. The flop samples the wrapper's COLLAR field, a
  `tck`-side value, without a synchronizer; a metastable sample can only set or
  clear the enable while the outputs are held, so it is harmless, and the
  crossing is bounded by the SDC's INTEST maximum delay.
- `make pnr` lays out the reduced builds only, as the requirements allow for
  blocks past 40,000 cells, because a die sized for the 17,358 pins of the
  Full default places the collars far from their memories' pins. Both reduced
  layouts ran on this RTL and constraints, the Full one in 46 min and the Lean
  one in 55 min (beside `.ci/run`) with seven OpenROAD threads. The first
  Full layout of this RTL, repairing hold without a margin, ended routed and
  clean but with three hold misses at the fast corner, worst -4.7 ps, on the
  S32 feed-through paths from `f32_me` and `f32_we` to the macro ports, whose
  minimum output delay is now -150 ps. They met hold on the global route
  estimate, and no repair step follows detailed route. The layouts therefore
  repair hold with a 20 ps margin (`HOLD_SLACK_MARGIN` in
  `syn/pnr/reduced.mk`), which the second Full layout passed with. The
  first Lean layout with the ROM cluster ended with one metal spacing violation on M5 between `clk`
  and `m128_din[28]`, whose pins the pin placer had put one track apart, inside
  the non-default spacing rule that clock tree synthesis gives the clock's root
  net. The Lean layout therefore places its pins two tracks apart, and passed
  with that. The Full layout keeps one track and passed with it, which depends
  on where its pins land. The layouts without the xp cells ran on reduced
  builds of three clusters, before the ROM cluster was added, with the
  earlier macro port delays (read data 220 / 100 ps, controls -50 ps
  minimum).
- The macro port delays take the fakeram7 clock-to-output of 218 ps and its
  setup and hold of 50 ps, each widened by 100 ps for wiring and clock skew,
  so the macro controls and repair ports must hold 150 ps after the edge.
  Wiring delay helps hold, so only the skew part of the margin is needed
  there, but no skew at the macros is specified, so the full 100 ps is
  applied. It costs the Full default 854 um2 of hold buffers in `make synth`
  and the Full reduced layout 946 hold buffers (96.5 um2, 373 before).
- The xp drive strengths are used in synthesis, layout and the gate-level
  run, against the platform's list of cells not to use, which excludes them to
  ease congestion and pin access. Both reduced layouts with them are routed
  with 0 DRC and 0 antenna violations and meet setup and hold at both corners,
  which is the condition for using them (with the ROM cluster, and without the
  xp cells on the earlier three-cluster builds as well). Two reset-free flops
  stayed unknown in a gate-level run from X with these cells (bit 0 of a
  controller's fetch pointer and of its lag counter's op index), because the
  mapping built their loads with the flop's own output on two paths, 0 in
  silicon but X in a four-valued simulation. Both now have a reset, and so
  does every other counter or index that sequences a state machine or decides
  when something ends, the engine's op index, pause counters and last-element
  flags included. The flops below keep a synchronous load without a reset,
  because the area rules leave address, payload and signature fields and
  fields whose valid bit is reset without one. None of them is read before
  its load.

  | flops | rule |
  |---|---|
  | address counters of the engine and the lag counter, and the lag counter's direction bit | address |
  | lag counter's element index, which only goes into a diagnosis entry | payload |
  | ROM MISR | signature, reset-free by the specification |
  | BIRA spare counts left after the must-repair lines, accepted spares, crossing and superseded flags | read only in analysis states after a start, or under `bira_ok`, both reset |
  | scheduler candidate index and weight | valid bit `cand_valid_q` reset |

- The timing of the default builds in `make synth` is read with ideal clocks
  and wires that add no load, so hold is checked and repaired before clock
  tree synthesis and the clock tree's insertion delay is not in the setup
  figures. The hold buffer count is therefore an estimate, and the layout
  repairs hold again after clock tree synthesis. Before buffering, the worst
  paths start at the core reset synchronizer, whose output is unbuffered
  (-20,323 ps recovery). The worst clk setup slack before buffering is
  -17,795 ps.
- `make coverage` over the whole test list on the six simulation builds and
  the unit benches (236 simulations, all passing) meets 90% of lines
  and branches in every unit or waives each miss with its reason in
  `dv/coverage/waivers.txt`, and every covergroup bin is hit. These lines are
  neither hit nor waived:
  - `wm_repair_seq.v` (93.1% of lines, 93.7% of branches): aborts that land
    in SQ_NEXT, ENABLE, the check of the main pass and the analysis. That
    figure predates `repair_abort_next` and `repair_abort_states`, whose
    aborts now land in each of these states (the checker's record shows it),
    and `make coverage` has not been run since.
  - `wm_fuse_ctrl.v` (94.4%, 95.3%): a decode that meets the end of the array
    inside a record, a verify mismatch within one record of the end, the skip
    of a commit pass, programming of a memory whose pending flag is set
    without a record, a REPAIR_SEL read of a memory without spares, and the
    default arm of the state case.
  - `wm_sched.v` (96.0%, 96.8%): a result of ABORTED formed while a memory is
    testing outside a batch end, and a PASS taken when a memory is checked
    before its batch ends.
  - `wm_prog_store.v` (98.3%, 97.5%): the default arm of the 24-entry
    ROM case, which no index reaches.
  - `wm_repair_an.v` (98.3%, 96.7%): the second spare mapping stepping past a
    row that a used spare row already serves.
- `make gls` runs MATS+ on one memory of each SRAM shape and the S72 and T128
  functional ports at gate level, with zero delay and no SDF. Several memories
  of one controller, the other algorithms, the repair phase, fuse programming,
  ECC INTEST and the WSP ports run only in the RTL tests. It is not in CI,
  because synthesizing both netlists takes about 14 minutes of CPU time.
- `efuse_bit` has no reset. It is unknown from power-up until the third `clk`
  edge of the first `rst_n` assertion, and keeps its last value if `clk` is
  stopped during a reset. `efuse_pgm` is low throughout, so the macro never
  acts on it.
- The address hold after a pulse that `rst_n` cuts in its first cycle, or
  after a reset in the cycle after a pulse, is proved on the fuse controller
  with one T128 memory (`make formal`); `fuse_cut_pulse` simulates cuts in the
  first and last cycle of START and COMMIT pulses.
- The ROM work was drawn ten mutant rows (m037 to m046, five control and five
  datapath, from the lines that `git blame` gives to its commits), against
  about one that the table's density would give; the table's header says how.
  Four of them (m042 to m045) sit on lines the SRAM controllers share and are
  killed through the SRAM lanes of `march_unit`, and the line that drops a ROM
  batch's fails after an early end has no row.
- Some ROM behaviour has no top-level test. No build holds more than one ROM
  in a cluster, so a check bitmap of several collars and the ENABLE of one ROM
  collar beside another are not checked. That a read dropped by a hold leaves
  the MISR unchanged is checked in `collar_r32_unit` only, because the
  controller drops the fails of a batch that a hold ends and a readout needs a
  STOP_AT stop. `run_err_priority` combines causes 1, 3, 4 and 5 but not
  cause 2 (power-on repair not finished) with another.
- A ROM batch that a stop ends early drops every fail it returns, the
  signature check included, so a faulty ROM held in the last cycles of its
  run ends ABORTED rather than FAIL. Reads dropped at the collar would
  otherwise return MISR bits as fails and fail a good ROM.
- The BIRA misses a map in which a new spare forms a forbidden pair with a used
  spare that could move to another physical spare. It repairs 99.65% of the S72
  and 99.55% of the T128 maps with spare defects, the second one miss above the
  target.
- An abort that arrives during the final segment write of a passing verify
  leaves the new spares' addresses in their out-of-service fields, because no
  copy of the old addresses is kept then (the specification says so).
- The analysis reads the CAM in entry order, so with several covers the chosen
  one can depend on the arrival order of the cells. Results are valid and
  deterministic for a given stream.
- The repair-phase cycles stay within the bound by under 1%.
- Intra-word idempotent and state coupling faults between two cells of one class
  are detected at about 50%, because a March test over two class values always
  writes both cells alike. They are outside the classes counted for the detection
  target and are printed separately by `make detect`.
- The admission order under a budget that several controllers compete for
  depends on timing. The model generates only schedules that do not depend on it.
- ECC INTEST needs `clk` running and the core out of reset, because the collar
  switches to the stimulus only after the synchronized mode reaches it.
- In Verilator, the repair chain checker compares segment values taken from its
  port, because a value copied into a local net inside the checker was sampled a
  cycle late and reported a change after the access had ended. For the same
  reason, the register-access checks that look one `tck` edge ahead are excused
  at the edge after a reset pulse that fell between two edges.
- The time-outs of the test list and the runner's 1,800 s build limit are
  wall-clock limits. On a machine shared with other work at a load of about
  30, tests such as `repair_hold_verify`, `reg_walk_tap` and `reg_walk_wsp` and
  the simulation builds have run out of time with no error found. In `.ci/run`
  on eight cores `cases_fresh` has run past its 300 s: its search of the
  random repair maps judged about 230 candidates, a few of which take the
  model tens of seconds. It now judges only the draws that the committed maps
  came from (`RANDOM_DRAWS` in `dv/model/repair_cases.py`, 24 s alone on this
  machine beside a layout) and fails if one of them no longer has its wanted
  model result. That the draws are the first such ones from the seed is checked
  only by `python3 dv/model/repair_cases.py --search` (about four minutes on
  four cores), which CI does not run.
- `.ci/run` from a clean clone with an empty HOME took 1,622 s (27 min 2 s)
  on eight cores with 337 tests, beside the Lean reduced layout, and earlier
  1,377 s (22 min 57 s) alone with 330 tests, and 1,832 s (30 min 32 s) beside
  a `make synth` with other simulations running too, on the RTL before the
  in-field test (293 tests). The tests and mutants used 10,652 s of CPU,
  because a fresh clone compiles every simulation model cold and three mutants
  rebuild one whole, so on a machine with two cores CI would take about an
  hour and a half.
- The testbench processes compiled at -O0 slow the tests down, because every
  wait resumes the coroutine through unoptimized library code. Run alone on a
  machine at a load of about 15, `repair_dr13` went from 37 s to 64 s of
  CPU and `reg_walk_tap` from 139 s to 188 s, both well inside their
  time-outs of 900 s and 1,200 s.
- Mutants m011, m023 and m031 survive every test because they are equivalent.
  `make mutants` proves each with `scripts/prove_equivalent.py`, a k-induction
  over a miter of the original and the mutated module from one common state
  under reset, with the mutated register left free. A module without a clock
  is proved inside the nearest module around it that has one, and an analysis
  order inside `wm_bira`, which bounds its spare counts (m023).
- The default builds leave `INFIELD` at 0, and their `make synth` area moved by
  under 2 um2 against the same RTL without the in-field work, which is within
  synthesis noise (hierarchical and flattened runs compared once).
- No mutant rows have been drawn for the in-field lines yet, `make coverage`
  has not been run since the in-field units were added (their line and branch
  figures and the new cover points are not measured), and `make gls` runs the
  default builds only, which carry no in-field logic.
- Transparent March C- has no pause, so retention faults are out of its reach
  (0% in `make detect`). Deceptive read-destructive faults are detected about
  half the time, because TMC- never reads a word twice in a row, and
  idempotent and state coupling between two bits of one word depend on the
  contents (about 51%). These are printed apart and are not counted in the
  detection figure.
- The in-field sequencer checks a memory's weight against BUDGET itself
  instead of passing it through the scheduler, which the specification
  explains. The register map model knows that in-field registers exist only in
  the Full reduced build by a list in `dv/model/regmap.py`, not from
  `rtl/full_reduced.params`.
- Under `+verilator+rand+reset+2` the synchronized core reset can start low
  with no falling edge, so flops with an asynchronous reset hold random values
  until the first `clk` edge, and `ift_req` can read high there in simulation.
  The in-field system model ignores the handshake while `rst_n` or
  `func_rst_n` is low. In silicon the flops are cleared while the reset is low.
- A stop in SQ_NEXT while the repair sequencer is still stepping past memories
  that passed ends the repair phase, and the failing memories after it end
  FAIL. The specification does not say otherwise, and no test aims an abort
  there.

## Release status

This is version 1.2. Every feature of the requirements is built, and the
specification and the test plan describe this RTL. Every feature of version 1.0
is tested at the top level, and so are ROM BIST in the reduced builds of both
variants and the in-field test in the Full reduced build. One target is missed
and listed with its causes under the known issues: the area of the Full
default. The in-field test is laid out in the Full reduced build, and its
mutant rows and coverage figures are still to come (see the known issues).

| requirement target | status | measured by |
|---|---|---|
| test time `k*W` plus at most 8 cycles per element transition, every shape, under the budget | met on every shape, 4,109 cycles against 4,120 for ROM read | `make test` |
| detection of at least 99% by the strongest algorithm | met | `make detect` |
| every single ROM fault that changes a read value fails the signature check, aliasing printed | met in the model for every I/O, word-line and cell fault, and for the decoder faults at 512 sampled addresses per class; 0 aliasing | `make detect` |
| ROM BIST at the top level: signature check, diagnosis by STOP_AT and readout, refusals, isolation, holds and resets on the ROM cluster, Full and Lean | passes, 58 top-level tests | `make test` (`rom_*`, `lean_rom_*`, `run_err_priority`, `lean_run_err_priority`) |
| in-field detection of at least 99% of the classes TMC- covers, every SRAM shape, misses and aliasing printed | met, 100% on every shape, 0 aliasing | `make detect` |
| in-field test time `14W + 8*11` on every SRAM shape and `2W + 8*3` on the ROM, preemption within `4W + 32` and 32 cycles, original contents after every end but a hold or a reset | met | `make test` (`ift_pass`, `ift_preempt_*`, `ift_cases_*`) |
| in-field test at the top level: handshake orderings, period, kick, round robin, grant wait, preemption, abort, holds with the loss acknowledge, resets, arbitration against run starts and fuse programming, weight, repaired memory, results kept | passes, 32 top-level tests | `make test` (`ift_*`) |
| in-field test laid out with `INFIELD` at 1 | met, routed with 0 DRC and 0 antenna violations, setup and hold met at both corners | `make pnr-full_reduced` |
| BIRA at least 99.5% of 2,000 random repairable maps per shape against exhaustive search | met on both sets | `make bira` |
| area of the Full default at most 7,081 um2, per collar reported | missed, 9,108 um2 after `repair_design` and the hold repair; ROM collar 29.70 um2; in-field additions per collar shape reported | `make synth` |
| OpenOCD access over remote_bitbang | passes | `make test` (`openocd`) |
| ECC logic against the model's vectors, SECDED INTEST | passes | `make test` (`func_secded`, `secded_intest`) |
| repaired memories pass a rerun | passes | `make test` (`repair_*`) |
| two test insertions and a reboot reproduce the merged repair | passes | `make test` (`fuse_two_insertions_reboot`) |
| synthesized netlist passes a top-level test and leaves reset from X with every control output known | passes, Full and Lean | `make gls` |
| unit proofs of the CAM, chain, fuse controller, crossing and FIFO | proved | `make formal` |
| 30 mutants, half in control logic, each killed or proved equivalent | 40 rows, 37 killed, 3 proved equivalent | `make mutants` |
| 90% of lines and branches per unit, every exclusion with a reason, the test plan's cover points | met on the version 1.1 RTL: every unit at 90% or each miss waived, the ROM collar and the ROM lines of the engine, lag counter and program store at 100%, every bin hit; not run since the counter resets and the in-field units were added | `make coverage` |
| CI within half an hour | met, 27 min 2 s on eight cores with 337 tests beside a layout (158 tests in version 1.0); 22 min 57 s alone with 330 tests on the RTL before the REPAIR_SEL start refusal | `.ci/run` |
| `make pnr` on both variants, routed, clean, timing met at both corners | met on both reduced builds of this RTL with the ROM cluster, the Full one with the in-field test (routed, 0 DRC, 0 antenna, setup and hold met at both corners, the Full one at its second attempt with the 20 ps hold margin), and without the xp cells on the earlier three-cluster builds | `make pnr-full_reduced`, `make pnr-lean_reduced` |

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one module per file, include files in `rtl/include`, file lists `full_default.f`, `full_reduced.f`, `lean_default.f` and `lean_reduced.f` |
| `dv/` | reference model, testbench, bound checkers, covergroups, unit testbenches (controller, repair analysis, repair chain, ROM collar, ROM model), gate-level testbench with its SRAM and eFuse models, OpenOCD test, generated cases, mutant table, coverage waivers |
| `doc/` | specification, test plan, design review |
| `syn/` | synthesis, timing and area report, SDC, flow configuration of the default-build synthesis and of the reduced layouts, and the layout report |
| `formal/` | SymbiYosys proof harnesses of `make formal` |
| `sw/` | C register header for both variants |
| `scripts/` | lint, elaboration, test runner, coverage, formal, mutant, equivalence and gate-level simulation scripts |
