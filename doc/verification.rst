==========
Test plan
==========

The block is tested at the top level against one transaction-level reference
model. The model and the top-level tests are written from the interface
specification alone. Where the design and the specification disagree, the
specification decides which of the two is fixed. The March controller, the
repair analysis, the repair chain, the ROM collar and the testbench's ROM model
have unit testbenches of their own.

Environment
===========

.. list-table::
   :header-rows: 1

   * - part
     - location
     - contents
   * - reference model
     - ``dv/model``
     - Python model of the microcode, orders, backgrounds, scramble tables, fault
       classes, diagnosis, SECDED code, repair phase, fail CAM, redundancy
       analysis and fuse records, and of the ROM's MISR, read algorithm and
       fault models. It writes the expected files in ``dv/tests/cases`` and
       measures the detection target.
   * - testbench
     - ``dv/tb``
     - module-based SystemVerilog top ``tb_top`` with bus-functional tasks for
       JTAG, each WSP and APB, single-port and two-port SRAM models with spares,
       repair ports and fault injection in the main array and the spares, and an
       eFuse model with preloaded contents, bits that fail to blow, a program
       pulse cut short by ``rst_n`` that blows its bit or not, a blow-once
       check and a check of the bit address around every pulse. A ROM model
       reads its image from a hex file and takes cell, I/O, word line and
       decoder faults. The reduced builds place one ROM model
       (``g_r32[0].u_mem``) on memory 3, loaded from
       ``dv/tests/cases/rom_image.hex``. Compiled with ``WM_LEAN`` it holds the
       Lean top instead, with the SRAM repair inputs tied off and no APB or
       eFuse model.
   * - bound checkers
     - ``dv/sva``
     - handshake, FIFO, arbiter and isolation assertions bound into the design
   * - unit testbench
     - ``dv/unit/march``
     - the controller's op stream checked against the model cycle by cycle
   * - unit testbench
     - ``dv/unit/collar_r32``
     - the ROM collar alone: functional reads, two-step isolation, the MISR
       against a MISR of the bench's own, the signature check in its slot,
       the readout of the MISR bits and the wrapper holds
   * - unit testbench
     - ``dv/unit/collar_infield``
     - one spine per SRAM shape with two collars built for the in-field test,
       checked against the bench's own copy of the contents
   * - unit testbench
     - ``dv/unit/rom_model``
     - the testbench's ROM model read through its port and checked against the
       reference model's words and signatures
   * - unit testbench
     - ``dv/unit/bira``
     - the fail CAM, spare records and analysis fed with the model's fail
       streams, each result checked against the model's repair rules and its
       exhaustive search
   * - OpenOCD
     - ``dv/openocd``
     - remote_bitbang server in the testbench, OpenOCD reading IDCODE and
       shifting IR and DR

Every simulation starts from random initial state (Verilator ``--x-initial
unique`` with ``+verilator+rand+reset+2``) on a fixed seed named in the test
list, runs with assertions on, and has a cycle watchdog, so a hang fails. The
test list is ``dv/tests/list.txt``. ``make test`` runs every line of it and
closes with one line of passed and failed counts.

Invariants
==========

.. list-table::
   :header-rows: 1

   * - invariant
     - checked by
   * - functional outputs hold the safe value from the second cycle of
       isolation until ``test_active`` falls
     - port checker in ``tb_top``, active in every test, and cycle by cycle
       in the isolation tests
   * - a memory reported PASS holds no injected fault that the model says the
       run detects
     - result check after every BIST scenario
   * - a ROM that completes its batch ends FAIL exactly when the model's
       signature of its faulty image differs from the expected one, and PASS
       otherwise
     - result check after every ROM test, and the bound assertion in
       ``wm_ctrl`` that an R32 batch ending early without a fill stop fails no
       memory
   * - the summed weight of memories under test never exceeds BUDGET
     - port checker on ``test_active`` in the scheduler tests, and a bound
       assertion in the scheduler
   * - no register access is performed twice, performed late or lost across a
       reset of one domain
     - reset tests on every access path
   * - a repair never exceeds the spares and covers every failing cell
     - ``bira_unit``, every reported repair of the random and special maps.
       At the top level, after every REPAIRED of a repair script, the memory's
       repair ports are decoded against the model's fail map of the main pass,
       REPAIR_DATA and REPAIR_STATUS are compared with the model, and a later
       plain run must pass
   * - decoded fuse contents equal the merged solution
     - after every programming the eFuse array is compared bit by bit with the
       model's, and after every power-on load REPAIR_DATA and the repair ports
       of every repairable memory equal the model's merge of all records
   * - no blown bit is programmed again, and every pulse lasts 8 cycles
     - eFuse model, active in every test
   * - ``efuse_bit`` changes only at a ``clk`` edge at which ``efuse_pgm`` was
       low at that edge and the one before, never while ``efuse_pgm`` is high
       or as it falls, and not within one ``clk`` period of a pulse
     - eFuse model, on every change of either signal, active in every test
   * - an aborted repair leaves no test-mapped or tentative spare, and puts
       back every spare that it superseded
     - REPAIR_DATA and the repair ports after the abort, and the next
       programming writes no record for the memory
   * - the repair ports of a memory move only while it is isolated
     - port checker in ``tb_top`` on the ports in service in every repair and
       fuse test, and on every port bit during the programming and hold tests,
       with ``test_active`` required from the cycle before a change

Cover points
============

The points that the table gives a covergroup for are sampled in
``dv/tb/wm_cover.sv`` and judged by ``make coverage`` (`Coverage`_). The other
points are directed. The tests of their feature in `Test list`_ run and check
each of them, and no covergroup samples them.

.. list-table::
   :header-rows: 1
   :widths: 14 60 26

   * - area
     - cover points
     - covergroup
   * - TAP
     - every instruction, every TAP state, SEGSEL with one and with all clusters,
       TDO on the falling edge
     - none
   * - wrappers
     - every WIR instruction through the TAP and through each WSP, handover
       between them, SAFE, CLAMP, PRELOAD, INTEST, Update-Transfer-Update
     - none
   * - register path
     - every register read and written through APB and WDR_REG, APB and WDR
       writing one register in one cycle, unmapped address, wrong strobes,
       protected writes during a run, W1C against a hardware set, a
       shift-and-update scan refused while an access is pending and REFUSED
       shown by the next capture only, every word of the 4 KB space through
       APB, the TAP and a WSP against the model's register table, the
       registers of an absent controller, read data with an error response, a
       start with an invalid ALGO, several WSP controls at one edge
     - none
   * - resets
     - ``trst_n``, WRSTN and ``rst_n`` each alone during an access and during a
       run, an access in the first cycle after each reset, a short ``rst_n``
       pulse between ``tck`` edges, ``rst_n`` while ``tck`` is stopped, each
       of the three in every phase of the power-on load and of a programming,
       ``rst_n`` in the first, the last and a middle cycle of a program pulse
       of START, a data bit and COMMIT, and ``rst_n`` under each wrapper hold
     - ``cg_load_reset`` and ``cg_prog_reset`` for the phases of the power-on
       load and of a programming
   * - scheduler
     - single batch, several batches, a memory heavier than the budget, random
       weights and budgets, abort
     - none
   * - engine
     - every built-in algorithm and a user program under every order and
       background on each SRAM shape, a user program with pauses loaded over
       APB, the TAP and a WSP and its op stream at the macro ports of every
       shape, a PROG write refused during a run that uses the store, abort in
       mid-element, stop-on-fail, stop-at
     - ``cg_run`` for the algorithm, shape, order and background
   * - diagnosis
     - start at N, FIFO full with and without stop-on-fail, every readout window
       on S72 and T128, a batch memory whose only fail is in flight at the stop
     - none
   * - collars
     - functional traffic on every shape, SECDED correction and detection, a
       T128 same-address read and write, a run beside functional traffic,
       ``tck`` stopped in mid-shift during a run, a read in every cycle across
       the start and the end of each cause of isolation, writes and reads
       right after WS_INTEST ends
     - none
   * - repair
     - every repair outcome on S72 and on T128, CAM overflow at each op of an
       element, a single cell on S72 and T128, three cells in one S72 row, a
       column read back to back in fast-row order, a dead sense amplifier with
       a dead word line, a bad spare row, spare rows with different crossing
       I/Os, a fail that does not reproduce, abort in the spare pass and in
       the verify rerun, WS_SAFE through a WSP in the spare pass and through
       the TAP in the verify rerun, a failed verify rerun on S72 (over a fused
       spare column) and on T128, two failing memories of one batch,
       functional traffic beside a repair phase, a repair run entirely over the
       TAP's WDR_REG and over a WSP, random fault maps on S72 and T128, a spare
       row cell at a first-mapping spare column's I/O and a spare column cell
       at a first-mapping spare row's row, the analysis map that needs the
       second mapping, a supersede of a fused spare ended by an abort and by a
       failed verify rerun, a wrapper hold that ends during the write-back
       chain access while the cluster's other memories carry traffic
     - ``cg_repair`` for the outcomes and ``cg_overflow`` for the op of the
       overflowing cell
   * - fuses
     - no room, a bit that fails to blow, bad-parity, torn and impossible
       records at power-on, two insertions with a supersede and a power-on
       load, ``rst_n`` in mid-programming, refused requests during the
       power-on load, a run and a programming, functional traffic beside a
       programming, ``trst_n`` and WRSTN during a programming, ``rst_n``,
       ``trst_n`` and WRSTN during the power-on load, a programming after a
       failed verify rerun and after a wrapper hold, writing no record for that
       memory, a programming beside traffic on every memory without pending
       spares, a wrapper hold that ends during a programming's chain access,
       the power-on load time from a blank array and with records, the
       power-on load without isolation and under a wrapper hold, a record torn
       right after its MASK bits followed by a second insertion
     - ``cg_fuse_error`` for the four FUSE_STATUS flags
   * - ROM results and diagnosis
     - a ROM result read as PASS, as FAIL (which on a ROM only the signature
       check gives) and as ABORTED, an abort of the ROM controller while it is
       busy, a stop at a read of the up and of the down element, and a read of
       READOUT_DATA after a readout of window 0
     - ``cg_rom_run``
   * - ROM refusals
     - a start refused for another built-in algorithm, a user program, an
       order and a background on the R32 controller, and for ROM read on an
       SRAM controller
     - ``cg_rom_refusal``
   * - ROM collar
     - a matching and a failing signature check, WS_SAFE, WS_CLAMP and
       WS_INTEST arriving inside a batch, and isolation entry with a
       functional read accepted at the isolating edge
     - ``cg_rom_collar``
   * - ROM resets
     - ``rst_n``, ``trst_n`` and WRSTN asserted while the ROM controller is
       busy
     - ``cg_rom_reset``
   * - ROM, directed
     - a FAIL for each fault class, STOP_AT naming no read, a ROM batch beside
       SRAM batches under a budget, an abort and each wrapper hold swept across
       the last read, the SIGCHECK and the drain
     - none
   * - Lean variant
     - IDCODE and BUILD, the Full-only registers answering as unmapped,
       CFG.REPAIR, REPAIR_READY and ``func_rst_n`` after reset, built-in and
       user programs, stop-on-fail and readout, SECDED INTEST, the wrapper modes
       and OpenOCD over the TAP and the WSPs, each reset alone during a run with
       an access right after it, isolation entry and exit, wrapper holds
       across ``rst_n``, and ROM read with its refusals
     - those of the other rows, which are bound into the Lean builds too
   * - targets
     - test time on every shape, ROM read included, repair time of every repair
       script, power-on load time, detection of the strongest algorithm per
       shape
     - none

Targets
=======

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - measured by
   * - test time
     - ``k*W + 8*(E+1)`` cycles per batch on every shape, 4,120 for ROM read
     - ``make test`` (``bist_test_time_a0`` to ``bist_test_time_a3`` and
       ``rom_pass`` print each figure)
   * - repair time
     - ``S*(k*W + 8*(E+2) + P) + 6*(2*L + 8) + 256`` cycles per repaired memory
     - ``make test``, from the memory's second ``test_active`` window of a run
       (every repair script prints each figure)
   * - power-on load time
     - ``64*(T + 4) + A*(3*L + 24) + 64*S + 64 + C`` cycles, 576 for a blank
       array
     - ``fuse_load_time``, ``fuse_load_time_s72_default``,
       ``fuse_load_time_t128_default`` and ``fuse_pending_only``, from the
       ``rst_n`` release to the rise of ``func_rst_n``. The count includes the
       reset synchronizer, which the bound leaves out.
   * - detection
     - at least 99% of single faults per shape for March SS-R. Idempotent and
       state coupling between two cells of one class in one word are outside
       the theory of a March test over two class values, because both cells are
       always written alike. ``make detect`` prints them separately.
     - ``make detect``, also run by ``make test``
   * - ROM detection
     - every single fault of the ROM fault models that changes a read value
       changes the signature, each aliasing fault printed
     - ``make detect``, also run by ``make test``
   * - BIRA
     - 99.5% of 2,000 random repairable maps per shape, in each of two sets:
       defects placed by cell count, and at least one defect on a spare
     - ``make bira``, also run by ``make test`` as ``bira_unit``
   * - area
     - at most 7,081 um2 for the Full default
     - ``make synth``

Requirements and their tests
============================

Every feature and figure of the requirements is checked by the tests below,
except the area target and the layout, which ``make synth`` and ``make pnr``
measure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requirement
     - tests
   * - IEEE 1149.1 TAP with IDCODE, BYPASS and private instructions
     - ``tap_idcode``, ``tap_bypass``, ``tap_segsel``, ``tap_segsel_default``,
       ``tap_pause``, ``openocd``, ``lean_tap_idcode``, ``lean_tap_bypass``,
       ``lean_tap_segsel``, ``lean_tap_segsel_default``, ``lean_openocd``
   * - IEEE 1500 network, WIR, WBY, WBR segments, segment select, WSP per
       cluster
     - ``wrapper_access``, ``wrapper_access_default``, ``lean_wrapper_access``,
       ``wsp_control_priority``, ``bist_algo0_wsp``, ``reg_wdr_wsp``
   * - safe, clamp and transfer cells, SECDED INTEST
     - ``wrapper_hold``, ``lean_wrapper_hold``, ``secded_intest``,
       ``secded_intest_default``, ``lean_secded_intest``, ``bist_safe_abort``,
       ``iso_entry_intest``, ``iso_intest_exit``, ``hold_reset_safe``,
       ``hold_reset_clamp``, ``hold_reset_intest``
   * - March engine, built-in algorithms, user programs over 1500 and APB,
       pause elements
     - ``march_unit``, ``bist_algo0`` to ``bist_algo3``, ``bist_retention``,
       ``bist_program_apb``, ``bist_program_tap``, ``bist_program_wsp``,
       ``lean_program_tap``, ``run_algo_refused``
   * - address orders, backgrounds and scramble tables
     - ``march_unit``, ``cov_sweep_a0``, ``cov_sweep_a1``, ``cov_sweep_a2``,
       ``cov_sweep_a3``, ``cov_sweep_a33``
   * - collar test multiplexer, ECC bypass, spine stages, compare, isolation
     - ``func_traffic``, ``func_traffic_default``, ``func_secded``,
       ``bist_default_all``, ``bist_func_concurrent``, ``lean_func_traffic``,
       ``iso_entry_run``, ``iso_entry_safe``, ``iso_entry_clamp``,
       ``iso_entry_intest``, ``iso_entry_fuse``, ``iso_intest_exit``,
       ``lean_iso_entry_run``, ``lean_iso_entry_safe``,
       ``lean_iso_entry_clamp``, ``lean_iso_entry_intest``,
       ``lean_iso_intest_exit``, ``rom_iso_func_reads``,
       ``lean_rom_iso_func_reads``
   * - diagnosis FIFO, stop-on-fail, start at N, bit-level readout
     - ``bist_stop_on_fail``, ``bist_overflow``, ``bist_stop_in_flight``,
       ``bist_readout_s72``, ``bist_readout_t128``, ``lean_stop_on_fail_wsp``,
       ``lean_readout_s72_tap``, ``lean_readout_t128_wsp``
   * - fail CAM sized for every repairable map, overflow means unrepairable
     - ``bira_unit``, ``repair_overflow_mid``, ``repair_overflow_t128``,
       ``repair_column_fastrow``, ``repair_row_cells``
   * - BIRA with spares tested first, must-repair lines, every spare order
     - ``bira_unit``, ``repair_single``, ``repair_dr13``, ``repair_sa_wl``,
       ``repair_bad_spare_row``, ``repair_second_row``,
       ``repair_second_column``, ``repair_second_random``, ``repair_random``,
       ``repair_no_cover_s72``, ``repair_no_cover_t128``
   * - serial repair chain to every memory's repair ports
     - ``chain_unit``, ``repair_func_traffic``, ``repair_hold_chain``,
       ``repair_default``
   * - fuse programming, zero-skip records, cumulative repair that never
       reprograms a blown bit
     - ``fuse_two_insertions_reboot``, ``fuse_pending_only``,
       ``fuse_func_traffic``, ``fuse_full``, ``fuse_verify_mismatch``,
       ``fuse_hold_chain``, ``repair_verify_fail``,
       ``repair_supersede_abort``, ``repair_supersede_verify_fail``,
       ``fuse_torn_mask_reboot``
   * - power-on read and broadcast before the functional reset release
     - ``fuse_load_time``, ``fuse_load_time_s72_default``,
       ``fuse_load_time_t128_default``, ``fuse_load_isolation``,
       ``fuse_bad_parity``, ``fuse_bad_index``, ``fuse_two_insertions_reboot``
   * - scheduler, power weights and budget, run control, status, interrupts
     - ``sched_random``, ``bist_default_batches``, ``bist_default_notrun``,
       ``bist_abort``, ``bist_abort_queued``, ``reg_run``, ``reg_collide``,
       ``rom_budget``, ``rom_iso_abort``
   * - APB4 slave
     - ``reg_apb``, ``reg_walk_apb``, ``reg_walk_default``,
       ``error_read_data_apb``, ``absent_controller_apb``
   * - register access through WDR_REG
     - ``reg_wdr_tap``, ``reg_wdr_wsp``, ``reg_walk_tap``, ``reg_walk_wsp``,
       ``wdr_refused``, ``error_read_data_tap``, ``absent_controller_tap``,
       ``absent_controller_wsp``, ``repair_tap``, ``repair_wsp``
   * - Lean variant
     - ``lean_regs_tap``, ``lean_regs_wsp``, ``lean_reset``,
       ``lean_algo0_tap``, ``lean_algo3_wsp``, ``lean_default_all_tap``,
       ``lean_reg_walk_tap``, ``lean_absent_controller_tap``,
       ``lean_absent_controller_wsp``, ``lean_error_read_data_wsp``,
       ``lean_hold_reset_safe``, ``lean_hold_reset_clamp``,
       ``lean_hold_reset_intest`` and the other Lean tests of the test list
   * - each reset alone, in mid-traffic, with an access right after it
     - ``reset_trst``, ``reset_wrstn``, ``reset_core``, ``reset_pulse``,
       ``reset_fuse``, ``reset_fuse_wrstn``, ``reset_load_rst``,
       ``reset_load_trst``, ``reset_load_wrstn``, ``reset_prog_rst``,
       ``reset_prog_rst_second``, ``reset_prog_trst``, ``reset_prog_wrstn``,
       ``fuse_torn_reset``, ``fuse_cut_pulse``, ``fuse_torn_mask_reboot``,
       ``lean_reset``, ``hold_reset_safe``, ``hold_reset_clamp``,
       ``hold_reset_intest``, ``lean_hold_reset_safe``,
       ``lean_hold_reset_clamp``, ``lean_hold_reset_intest``,
       ``rom_iso_reset_rst``, ``rom_iso_reset_trst``, ``rom_iso_reset_wrstn``,
       ``lean_rom_iso_reset_rst``, ``lean_rom_iso_reset_trst``,
       ``lean_rom_iso_reset_wrstn``
   * - corner case: a faulty spare row
     - ``repair_bad_spare_row``, ``repair_second_row``
   * - corner case: a fail CAM overflow mid-element
     - ``repair_overflow_mid``, ``repair_overflow_t128``
   * - corner case: cumulative repair where new fails conflict with fused
       spares
     - ``fuse_two_insertions_reboot``, ``repair_supersede_abort``,
       ``repair_supersede_verify_fail``, ``repair_all_spares_used``
   * - corner case: TCK stopping mid-DR-shift while BIST runs
     - ``tck_stop_run``
   * - corner case: same-address read and write on a two-port memory
     - ``func_t128_rw``
   * - test-time target
     - ``bist_test_time_a0`` to ``bist_test_time_a3``, ``bist_default_all``,
       ``rom_pass``
   * - detection target
     - ``model_detect``
   * - BIRA target
     - ``bira_unit``
   * - two insertions and a reboot reproduce the merged repair
     - ``fuse_two_insertions_reboot``, ``fuse_torn_mask_reboot``
   * - ROM test with a MISR signature
     - ``rom_model_selftest``, ``rom_cases_fresh``, ``rom_model_unit``,
       ``collar_r32_unit``, ``model_detect``, ``rom_pass``,
       ``rom_fault_cell``, ``rom_fault_io``, ``rom_fault_wordline``,
       ``rom_fault_decmap``, ``rom_fault_decand``, ``rom_fault_decor``,
       ``rom_fault_decnone``, ``rom_signature_readout``, ``rom_bisect``,
       ``rom_stop_none``, ``rom_refused``, ``rom_budget``, ``lean_rom_pass``,
       ``lean_rom_fault_cell``, ``lean_rom_fault_io``,
       ``lean_rom_fault_wordline``, ``lean_rom_fault_decmap``,
       ``lean_rom_fault_decand``, ``lean_rom_fault_decor``,
       ``lean_rom_fault_decnone``, ``lean_rom_signature_readout``,
       ``lean_rom_bisect``, ``lean_rom_stop_none``, ``lean_rom_refused``,
       ``lean_rom_budget``
   * - ROM BIST beside the SRAMs: isolation, resets, aborts and wrapper holds
     - ``rom_iso_func_reads``, ``rom_iso_abort``, ``rom_iso_reset_rst``,
       ``rom_iso_reset_trst``, ``rom_iso_reset_wrstn``, ``rom_iso_hold_safe``,
       ``rom_iso_hold_clamp``, ``rom_iso_hold_intest``,
       ``rom_hold_sweep_end_safe_tap``, ``rom_hold_sweep_end_safe_wsp``,
       ``rom_hold_sweep_end_clamp_tap``, ``rom_hold_sweep_end_clamp_wsp``,
       ``rom_hold_sweep_end_intest_tap``, ``rom_hold_sweep_end_intest_wsp``,
       ``rom_hold_sweep_end_abort``, ``lean_rom_iso_func_reads``,
       ``lean_rom_iso_abort``, ``lean_rom_iso_reset_rst``,
       ``lean_rom_iso_reset_trst``, ``lean_rom_iso_reset_wrstn``,
       ``lean_rom_iso_hold_safe``, ``lean_rom_iso_hold_clamp``,
       ``lean_rom_iso_hold_intest``, ``lean_rom_hold_sweep_end_safe_tap``,
       ``lean_rom_hold_sweep_end_safe_wsp``,
       ``lean_rom_hold_sweep_end_clamp_tap``,
       ``lean_rom_hold_sweep_end_clamp_wsp``,
       ``lean_rom_hold_sweep_end_intest_tap``,
       ``lean_rom_hold_sweep_end_intest_wsp``,
       ``lean_rom_hold_sweep_end_abort``
   * - behavioral SRAM models and the reference model
     - ``sram_vectors``, ``model_selftest``, ``cases_fresh``,
       ``repair_cases_fresh``, ``cover_cases_fresh``, ``regs_header``,
       ``secded_terms_fresh``

Test list
=========

Every line of ``dv/tests/list.txt`` is a test below. Unless it says otherwise a
test runs on the reduced Full build with its registers reached through APB.
Scenario and script files are in ``dv/tests/cases``.

.. list-table:: Reference model and unit testbenches
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``model_selftest``
     - the model's own checks of the microcode, SECDED code, fuse records and
       repair rules
   * - ``model_detect``
     - the detection target per shape, every miss printed
   * - ``cases_fresh``, ``repair_cases_fresh``, ``cover_cases_fresh``
     - the committed expected files equal what the model writes now
   * - ``regs_header``
     - the C register header against the model's register table
   * - ``secded_terms_fresh``
     - the committed SECDED parity term table equals what
       ``scripts/secded_terms.py`` writes now, each syndrome bit checked
       against its code column
   * - ``march_unit``
     - the controller's op streams cycle by cycle against the model, the ROM
       check, and the cases of `End of a run in the controller bench`_ and
       `In-field batches in the controller bench`_
   * - ``bira_unit``
     - the fail CAM, spare records and analysis on the model's maps, with
       both BIRA figures
   * - ``chain_unit``
     - the repair chain's accesses, with every segment that is not the target
       held
   * - ``rom_model_selftest``
     - the ROM model's MISR against polynomial division over GF(2), the
       polynomial's order, the fast-row order of R32, the read algorithm and
       the fault models on hand-made words
   * - ``rom_cases_fresh``
     - the committed ROM image and its expected files equal what
       ``dv/model/rom.py`` writes now
   * - ``rom_model_unit``
     - the testbench's ROM model against the reference model
   * - ``collar_infield_unit``
     - the SRAM collars in transparent mode, on S72, T128 and S32 spines with
       one collar at two stages and one at one stage: a prediction pass and a
       test pass of TMC- over the whole memory, with the contents checked
       after every element, the parity and bit 0 of every read on both return
       lines at the cluster's return latency, the complement on the macro's
       write data, single-bit words and their complements for the S72 parity
       taken from the syndrome, random reads and write pairs on both memories
       under WS_SAFE, WS_CLAMP (cells at 0) and WS_INTEST started at any cycle,
       with dropped reads, dropped writes and pairs split by a hold edge,
       keep-isolated pulses on a memory in functional use, and keep-isolated
       raised in a batch and held across RELEASE_ALL and a hold
   * - ``collar_r32_unit``
     - the ROM collar alone: functional reads outside test, the read accepted
       at the isolating edge, 0 from the second isolated cycle, the MISR of a
       batch against the bench's own MISR, a matching and a mismatching
       signature check, the MISR cleared by its ENABLE and kept through idle
       ops, the readout of the MISR bits, the MISR and the fail line across
       ``rst_n``, the macro port under WS_SAFE, WS_CLAMP and WS_INTEST, and
       under each hold (CLAMP with the cell at 0 and at 1) reads dropped inside
       a batch: no macro access, the slot carrying the OR of the MISR bits that
       one-hot and multi-bit ``iosel`` values select, a hold starting or ending
       between two back-to-back reads, and the MISR read out afterwards taking
       only the reads that reached the macro

.. list-table:: Test access
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``tap_idcode``
     - IDCODE after ``trst_n``, through the instruction and after
       Test-Logic-Reset by TMS, ``tdo_en`` in the shift states only
   * - ``tap_bypass``
     - BYPASS on its opcode and on every unused one
   * - ``tap_segsel``, ``tap_segsel_default``
     - the segment-select register and the WIR chain order with one, all and
       no clusters selected
   * - ``tap_pause``
     - Pause-IR and Pause-DR in mid-scan, resumed from Exit2
   * - ``wrapper_access``, ``wrapper_access_default``
     - WIR, WBY, WBR and WDR_REG through every WSP and through the TAP, and
       the handover of a wrapper between them
   * - ``wrapper_hold``
     - WS_PRELOAD, WS_CLAMP, Transfer-Update through a WSP,
       Update-Transfer-Update through the TAP, WS_SAFE, and the macro enables
       changing only on ``clk`` edges two to three cycles after the update
   * - ``wsp_control_priority``
     - UpdateWR, CaptureWR and ShiftWR at one edge issue the shifted WDR_REG
       request, CaptureWR and ShiftWR together capture, and ShiftWR and
       TransferDR together shift the WBR
   * - ``wdr_refused``
     - REFUSED after an update-only scan that meets a pending access, shown by
       the next capture only and cleared by WRSTN and ``trst_n``
   * - ``secded_intest``, ``secded_intest_default``
     - the model's SECDED vectors through WS_INTEST on every S72 collar
   * - ``openocd``
     - OpenOCD over remote_bitbang reads IDCODE and shifts IR and DR

.. list-table:: Registers
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``reg_apb``
     - every register's reset value, read-write bits, refused writes and
       unmapped words, write strobes, ``pprot`` and one wait state. In a build
       with in-field test the in-field registers are included
   * - ``reg_wdr_tap``, ``reg_wdr_wsp``
     - the same register checks through WDR_REG of every cluster
   * - ``reg_walk_apb``, ``reg_walk_tap``, ``reg_walk_wsp``,
       ``reg_walk_default``
     - every word of the 4 KB space read, written and read again against the
       model's register table, W1C and a programming with nothing pending. The
       reduced build's table has the in-field registers, BUILD.INFIELD and IRQ
       bits 10 and 11, and the default build's table has them unmapped or 0
   * - ``reg_run``
     - protected writes refused during a run, ``irq`` and W1C, a start during a
       run refused with RUN_ERR 1
   * - ``reg_collide``
     - APB and WDR_REG writing one register in one cycle, W1C against a
       hardware set, an APB write across ``rst_n``
   * - ``run_algo_refused``
     - starts refused with RUN_ERR 4 for invalid CFG.ALGO values on a
       controller with a selected memory, changing nothing else, a start
       accepted with the invalid value on an unselected controller, and the
       first and last program store elements as valid starts
   * - ``absent_controller_apb``, ``absent_controller_tap``,
       ``absent_controller_wsp``
     - the register block of controller 3 through each path on the
       three-cluster build (`Specification corner cases`_)
   * - ``error_read_data_apb``, ``error_read_data_tap``
     - read data that comes with an error response (`Specification corner
       cases`_)

.. list-table:: Resets
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``reset_trst``, ``reset_wrstn``, ``reset_core``
     - the reset alone during a register access on each path that it reaches
       and during a run, with an access right after it, and no repeated, late
       or lost access
   * - ``reset_pulse``
     - a short ``rst_n`` pulse between ``tck`` edges and ``rst_n`` while
       ``tck`` is stopped, with a WDR_REG write pending
   * - ``tck_stop_run``
     - ``tck`` stopped in mid-shift of IDCODE and of a WBR while a run goes on
   * - ``reset_fuse``, ``reset_fuse_wrstn``
     - ``trst_n`` and WRSTN during a programming, and ``rst_n``, ``trst_n`` and
       WRSTN during the power-on load (``fuse_reset_domains.txt``,
       ``fuse_wrstn.txt``)
   * - ``reset_load_rst``, ``reset_load_trst``, ``reset_load_wrstn``,
       ``reset_prog_rst``, ``reset_prog_rst_second``, ``reset_prog_trst``,
       ``reset_prog_wrstn``
     - each reset in every phase of the power-on load and of a programming
       (`Repair and fuse scripts`_)

.. list-table:: Runs, scheduler and diagnosis
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``bist_algo0``, ``bist_algo1``, ``bist_algo2``, ``bist_algo3``
     - one built-in algorithm on the three SRAM shapes with faults
       (``scn_algoN.txt``), results and diagnosis against the model, the ROM
       left unselected and NOT_RUN
   * - ``bist_algo1_tap``, ``bist_algo0_wsp``
     - the same scenarios with every register access through the TAP or a WSP
   * - ``bist_retention``
     - retention faults passed by March SS and failed by March SS-R
   * - ``bist_stop_on_fail``, ``bist_overflow``, ``bist_stop_in_flight``
     - stop-on-fail reruns with DIAG_START advanced, FIFO overflow and the
       DROPPED count, and a memory whose only fail is in flight at the stop
       (default build)
   * - ``bist_readout_s72``, ``bist_readout_t128``
     - a stop at a read and the readout of every 32-bit window
   * - ``bist_program_apb``, ``bist_program_tap``, ``bist_program_wsp``
     - the user program loaded through each path and its op stream at the
       macro ports of every shape
   * - ``bist_test_time_a0``, ``bist_test_time_a1``, ``bist_test_time_a2``,
       ``bist_test_time_a3``
     - the test time of each built-in algorithm on every shape against its
       bound, printed
   * - ``bist_abort``, ``bist_abort_queued``, ``bist_safe_abort``
     - ABORT of one controller in mid-element, of an idle controller and
       ABORT_ALL, an abort with memories still queued (default build), WS_SAFE
       through a WSP in mid-run and the start refused with RUN_ERR 5
   * - ``hold_sweep_end_safe_tap``, ``hold_sweep_end_safe_wsp``,
       ``hold_sweep_end_clamp_tap``, ``hold_sweep_end_clamp_wsp``,
       ``hold_sweep_end_intest_tap``, ``hold_sweep_end_intest_wsp``,
       ``hold_sweep_end_abort``, and the same names with ``s72_`` or
       ``s32_`` after ``hold_sweep_end_``
     - WS_SAFE, WS_CLAMP and WS_INTEST over the TAP and a WSP, and
       RUN_CTRL.ABORT, swept cycle by cycle across the last read and the drain
       of a T128, S72 or S32 run (`Holds at the end of a run`_)
   * - ``pause_end_1_abort``, ``pause_end_2_abort``, ``pause_end_3_abort``,
       ``pause_end_1_safe_wsp``, ``pause_end_2_safe_wsp``,
       ``pause_end_3_safe_wsp``
     - RUN_CTRL.ABORT and WS_SAFE through a WSP in the last element and in
       each of one, two or three trailing pause elements of a user program
       (`Programs that end in pauses`_)
   * - ``bist_default_all``, ``bist_default_batches``, ``bist_default_notrun``
     - the default build with all 48 memories under one budget, in batches of
       three, and with memories heavier than the budget
   * - ``sched_random``
     - random weights and budgets on the default build, the summed weight under
       test never above BUDGET
   * - ``cov_sweep_a0`` to ``cov_sweep_a3``, ``cov_sweep_a33``
     - every algorithm under every order and background on every SRAM shape
   * - ``func_traffic``, ``func_traffic_default``, ``func_t128_rw``,
       ``func_secded``
     - functional writes and reads on every memory, the T128 same-address read
       and write, and the model's SECDED vectors through the S72 collar
   * - ``bist_func_concurrent``
     - a run on one memory while another memory of its cluster carries
       traffic (default build)
   * - ``sram_vectors``
     - the behavioral SRAM models against the model's memory vectors

.. list-table:: Isolation (`Isolation tests`_)
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``iso_entry_run``
     - a run of every memory, aborted once each has entered isolation
   * - ``iso_entry_safe``, ``iso_entry_clamp``, ``iso_entry_intest``
     - the hold on every cluster through one TAP update, with the INTEST
       vectors of the model captured while the hold runs
   * - ``iso_intest_exit``
     - WS_INTEST entered and left with a write and a read of its address in
       turn on every memory
   * - ``iso_entry_fuse``
     - a REPAIR_SEL read of each repairable memory, then the programming of a
       T128 memory repaired beforehand
   * - ``hold_reset_safe``, ``hold_reset_clamp``, ``hold_reset_intest``
     - the hold on two clusters kept across ``rst_n``, the first read after
       the reset dropped on the held memories and taken on the free one,
       starts refused with RUN_ERR 2 during the power-on load and 5 after it

.. list-table:: ROM (`ROM test`_)
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``rom_pass``
     - ROM read on the good image ends PASS, every read at the macro port in
       the model's order with ``mr32_cken`` equal to ``mr32_me``, the test time
       against its bound (`Targets`_), printed, the other memories NOT_RUN,
       and functional reads before and after the run
   * - ``rom_fault_cell``, ``rom_fault_io``, ``rom_fault_wordline``,
       ``rom_fault_decmap``, ``rom_fault_decand``, ``rom_fault_decor``,
       ``rom_fault_decnone``
     - the model's fault cases of the class (``rom_top.txt``), at least one
       of which changes a read value, each failing case's first changed word
       read over the functional port (a flipped cell's word exactly), each run
       ending FAIL with one FIFO entry naming the check (element 2, op 0,
       address 0, collar 0), or PASS for a case that changes no read value,
       and the final signature read out against the model's
   * - ``rom_signature_readout``
     - STOP_AT on the last read of the down element and the readout of
       window 0 against the model's signature, the partial signatures after
       the first read of each element, and a full run that passes afterwards
   * - ``rom_bisect``
     - faulty ROMs searched by reruns with STOP_AT and readouts of the partial
       signature against the model's, ending at the model's first changed read
       and address in the model's number of runs
   * - ``rom_stop_none``
     - STOP_AT values that name no read of ROM read, each run ending as without
       them, PASS on the good image and FAIL with a failing fault case
   * - ``rom_refused``
     - the model's list of starts: refused with RUN_ERR 4 for every other
       built-in algorithm, user programs, every background and every order on
       the R32 controller, and for ROM read on each SRAM controller, each
       leaving STATUS, the results and IRQ_STATUS unchanged and no macro
       enable or ``test_active`` raised, and accepted starts beside them
   * - ``run_err_priority``
     - starts refused for several causes at once, each expecting the lowest
       code of the causes set up: a run active with an invalid CFG.ALGO, a
       held cluster and both, an invalid CFG.ALGO on a held cluster without a
       run, and fuse programming with each of those. Every refusal leaves
       STATUS, RESULT0 and IRQ_STATUS unchanged and starts no memory, and the
       run active during the refusals ends PASS without an abort
   * - ``rom_budget``
     - ROM and SRAM batches under budgets that admit some of each, the summed
       weight under test never above BUDGET, and which memories are under test
       at once as the model schedules them
   * - ``rom_iso_func_reads``
     - functional ROM reads in every cycle before, across and after the
       isolation of a run, each accepted read returning its image word, the
       read accepted at the isolating edge included, and 0 from the second
       isolated cycle (`Isolation tests`_)
   * - ``rom_iso_abort``
     - an abort of the ROM controller in mid-run on a faulty ROM (the model's
       first failing cell case, read back over the functional port), which
       ends ABORTED, then the same ROM without an abort, which ends FAIL with
       the check's FIFO entry, and the good ROM, which ends PASS
   * - ``rom_iso_reset_rst``, ``rom_iso_reset_trst``, ``rom_iso_reset_wrstn``
     - each reset alone in mid-run of the ROM with functional reads every
       cycle, then a start right after it. After ``rst_n`` the run is lost and
       the ROM free. An APB start in the first cycle after the release waits
       for the core and is refused with RUN_ERR 2 during the power-on load, and
       a start after ``func_rst_n`` rises (in Lean the first one) is accepted.
       After ``trst_n`` or WRSTN the run goes on to PASS, and a start through
       the wrapper that was reset (the TAP, or the ROM cluster's WSP) is
       refused with RUN_ERR 1. A run that passes follows in both cases
   * - ``rom_iso_hold_safe``, ``rom_iso_hold_clamp``, ``rom_iso_hold_intest``
     - each wrapper hold on the ROM cluster arriving in mid-run, over the TAP
       and then over the cluster's WSP, with functional reads every cycle, the
       ROM's macro enable (under WS_CLAMP the boundary cell's value loaded
       through WS_PRELOAD, with the address of the last read that the port
       carried in the model's order) and output in every cycle of the hold,
       and its result after it
   * - ``rom_hold_sweep_end_safe_tap``, ``rom_hold_sweep_end_safe_wsp``,
       ``rom_hold_sweep_end_clamp_tap``, ``rom_hold_sweep_end_clamp_wsp``,
       ``rom_hold_sweep_end_intest_tap``, ``rom_hold_sweep_end_intest_wsp``,
       ``rom_hold_sweep_end_abort``
     - WS_SAFE, WS_CLAMP and WS_INTEST over the TAP and a WSP, and
       RUN_CTRL.ABORT, swept cycle by cycle across the last read, the SIGCHECK
       and the drain on a faulty and a good ROM (`Holds at the end of a ROM
       run`_)

.. list-table:: Repair and fuses (scripts ``rep_*.txt``, ``fuse_*.txt`` and ``rsel_*.txt``)
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``repair_single``, ``repair_row_cells``, ``repair_column_fastrow``,
       ``repair_sa_wl``, ``repair_bad_spare_row``, ``repair_dr13``
     - repairs of a single cell on S72 and T128, three cells of one row, a
       column read in fast-row order, a dead sense amplifier and word line, a
       bad spare row and the DR-13 map, each followed by a plain run
   * - ``repair_second_row``, ``repair_second_column``, ``repair_second_random``
     - spare cells that only the second mapping of the spare pass reads
   * - ``repair_overflow_mid``, ``repair_overflow_t128``,
       ``repair_no_cover_s72``, ``repair_no_cover_t128``,
       ``repair_not_reproduced``, ``repair_not_reproduced_t128``
     - the CAM overflow, no-cover and not-reproduced outcomes on both shapes
   * - ``repair_abort_spare``, ``repair_abort_verify``,
       ``repair_abort_spare_t128``, ``repair_abort_verify_t128``,
       ``repair_abort_start``, ``repair_abort_sweep``,
       ``repair_abort_states``, ``repair_abort_next``
     - aborts in the spare pass and the verify rerun, then a programming that
       writes no record for the memory, and aborts in the first steps of a
       repair and in each short state of the sequencer, then a repair
   * - ``repair_hold_spare``, ``repair_hold_verify``, ``repair_hold_chain``
     - WS_SAFE through a WSP and through the TAP during a repair, and a hold
       that ends during a chain access beside traffic (default build)
   * - ``repair_verify_fail``, ``repair_verify_fail_t128``,
       ``repair_supersede_abort``, ``repair_supersede_verify_fail``
     - failed verify reruns and superseded fused spares restored, then a
       programming and a power-on load
   * - ``repair_all_spares_used``, ``repair_random``
     - a new fail with every spare fused, and random fault maps on both shapes
   * - ``repair_func_traffic``, ``repair_default``
     - a repair phase beside traffic on a neighbour, and two failing memories
       of one batch (default build)
   * - ``repair_program_t128``, ``repair_program_default``
     - a T128 row with fails in eight groups (reduced build) and in five groups
       (memory 16, default build) repaired under the one-element user program
       ⇑(wD,rD,w~D,r~D), whose short sub-runs test the repair-time bound
       closest
   * - ``repair_tap``, ``repair_wsp``
     - ``rep_single.txt`` with every register access through WDR_REG
   * - ``fuse_two_insertions_reboot``
     - two insertions with programming, a supersede of a fused spare column and
       a power-on load that reproduces the merged repair
   * - ``fuse_torn_reset``, ``fuse_cut_pulse``
     - ``rst_n`` just after a program pulse and in the first, the last and a
       middle cycle of one (`Specification corner cases`_)
   * - ``fuse_torn_mask_reboot``
     - ``rst_n`` right after the MASK bits of a record that follows a
       committed one, a second insertion whose record the programming
       appends after the torn one, and a power-on load that reproduces the
       model's merge
   * - ``fuse_full``, ``fuse_verify_mismatch``, ``fuse_bad_parity``,
       ``fuse_bad_index``
     - no room after a torn record, a bit that fails to blow, bad-parity, torn
       and impossible records at power-on, the impossible ones naming the S32
       memory and the ROM
   * - ``fuse_prog_refused``
     - a start, FUSE_CTRL and REPAIR_SEL refused during the power-on load, a
       run and a programming
   * - ``repair_sel_start``
     - a start over APB in the transfer after a REPAIR_SEL write, refused with
       RUN_ERR 3 while the read of a T128 memory whose fused spare row serves
       a row of the first writes is in progress (`Starts during a REPAIR_SEL
       read`_)
   * - ``repair_sel_start_wsp``
     - the same start through WDR_REG of the T128 cluster's WSP, refused with
       ERROR and RUN_ERR 3
   * - ``repair_sel_start_default``
     - the same start over APB and through the WSP of cluster 0 on S72
       memory 0 of the default build
   * - ``fuse_func_traffic``, ``fuse_pending_only``, ``fuse_hold_chain``
     - programming beside functional traffic, touching only the memories with
       pending spares, and a hold that ends in its chain access (default
       build)
   * - ``fuse_load_time``, ``fuse_load_isolation``
     - the power-on load time from a blank array and with records, and the
       load at the ports (`Specification corner cases`_)
   * - ``fuse_load_time_s72_default``, ``fuse_load_time_t128_default``
     - the power-on load time from a blank array and with one S72 or T128
       record, whose chain access waits for the clearing pass of a chain of 8
       or 16 memories (default build)

.. list-table:: Lean variant (reduced Lean build unless named default)
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it runs and checks
   * - ``lean_tap_idcode``, ``lean_tap_bypass``, ``lean_tap_segsel``,
       ``lean_tap_segsel_default``, ``lean_wrapper_access``,
       ``lean_wrapper_hold``, ``lean_openocd``
     - the test access tests of the same names, with the Lean IDCODE
   * - ``lean_regs_tap``, ``lean_regs_wsp``
     - ID, BUILD, the Full-only registers answering as unmapped, CFG.REPAIR,
       REPAIR_READY and ``func_rst_n`` across ``rst_n``
   * - ``lean_reg_walk_tap``
     - the register walk against the model's Lean table
   * - ``lean_reset``
     - each reset alone during a run and a register write, with an access
       right after it
   * - ``lean_algo0_tap``, ``lean_algo3_wsp``, ``lean_default_all_tap``,
       ``lean_stop_on_fail_wsp``, ``lean_readout_s72_tap``,
       ``lean_readout_t128_wsp``, ``lean_program_tap``
     - the scenarios and the user program through WDR_REG
   * - ``lean_func_traffic``, ``lean_secded_intest``
     - functional traffic and SECDED INTEST
   * - ``lean_absent_controller_tap``, ``lean_absent_controller_wsp``,
       ``lean_error_read_data_wsp``
     - the absent controller checks (three-cluster Lean build) and the error
       read data checks through WDR_REG
   * - ``lean_iso_entry_run``, ``lean_iso_entry_safe``,
       ``lean_iso_entry_clamp``, ``lean_iso_entry_intest``,
       ``lean_iso_intest_exit``
     - the isolation tests of the same names, the run started through the
       TAP's WDR_REG (`Isolation tests`_)
   * - ``lean_hold_reset_safe``, ``lean_hold_reset_clamp``,
       ``lean_hold_reset_intest``
     - the hold tests of the same names with the registers reached through
       the free cluster's WSP, and ``func_rst_n`` released 4 to 6 ``clk``
       edges after ``rst_n``
   * - ``lean_hold_sweep_end_safe_tap``, ``lean_hold_sweep_end_safe_wsp``,
       ``lean_hold_sweep_end_clamp_tap``, ``lean_hold_sweep_end_clamp_wsp``,
       ``lean_hold_sweep_end_intest_tap``, ``lean_hold_sweep_end_intest_wsp``,
       ``lean_hold_sweep_end_abort``, and the same names with ``s72_`` or
       ``s32_`` after ``lean_hold_sweep_end_``
     - the end-of-run sweeps of the same names with the registers reached
       through WDR_REG of another cluster's WSP (`Holds at the end of a run`_)
   * - ``lean_pause_end_1_abort``, ``lean_pause_end_2_abort``,
       ``lean_pause_end_3_abort``, ``lean_pause_end_1_safe_wsp``,
       ``lean_pause_end_2_safe_wsp``, ``lean_pause_end_3_safe_wsp``
     - the trailing pause tests of the same names with the registers reached
       through WDR_REG of cluster 0's WSP
   * - ``lean_rom_pass``, ``lean_rom_fault_cell``, ``lean_rom_bisect``,
       ``lean_rom_signature_readout``, ``lean_rom_budget``,
       ``lean_rom_refused``, ``lean_rom_stop_none``, ``lean_run_err_priority``
     - the ROM tests of the same names with the registers reached through
       WDR_REG of the TAP or a WSP
   * - ``lean_rom_iso_func_reads``, ``lean_rom_iso_abort``,
       ``lean_rom_iso_reset_rst``, ``lean_rom_iso_reset_trst``,
       ``lean_rom_iso_reset_wrstn``, ``lean_rom_iso_hold_safe``,
       ``lean_rom_iso_hold_clamp``, ``lean_rom_iso_hold_intest``,
       ``lean_rom_hold_sweep_end_safe_tap``,
       ``lean_rom_hold_sweep_end_safe_wsp``,
       ``lean_rom_hold_sweep_end_clamp_tap``,
       ``lean_rom_hold_sweep_end_clamp_wsp``,
       ``lean_rom_hold_sweep_end_intest_tap``,
       ``lean_rom_hold_sweep_end_intest_wsp``,
       ``lean_rom_hold_sweep_end_abort``
     - the ROM isolation, reset, hold and end-of-run sweep tests of the same
       names with the registers reached through WDR_REG of another cluster's
       WSP

Repair and fuse scripts
=======================

The repair and fuse tests run scripts that ``dv/model/repair_cases.py`` writes
into ``dv/tests/cases`` (``rep_*.txt``, ``fuse_*.txt`` and ``rsel_*.txt``, format in
``dv/model/formats.rst``). The model simulates every sub-run of both passes and
the verify rerun on its own memory, with the faults of the main array and the
spares, so the fail map, the spare records, the CAM contents, the chosen spares,
the result code, REPAIR_STATUS and the fuse bits all come from the model. The
testbench runs each step through APB and compares every expectation that
follows it.

The model's analysis takes the orders and assignments in the order the
specification gives, and its result is checked against the exhaustive search
and the repair rules of the repair analysis model before it is written.

The model runs both mappings of the spare pass, so every spare cell that a
repair can put in service has been read, and the verify rerun fails only on a
fail that appears after the main pass. The ``run_inject`` step of a script adds
such a fault to the SRAM model once the memory's repair ports show the
tentative segment, and the model adds it before its own verify rerun. Every
algorithm begins by writing every word, so the rerun does not depend on when
the fault arrives.

``repair_second_row`` and ``repair_second_column`` place a stuck spare cell where
the first mapping's crossings hide it. ``repair_second_random`` holds the one map of the
2,000 random S72 analysis maps (``gen_repair.py``, seed 7201, as drawn before the
analysis served crossing lines) whose repair needs the second mapping.
Under the first mapping alone each of them ends UNREPAIRABLE after a failed
verify rerun.

The hold tests end the hold once the target memory's repair ports start to
move in a chain access, by a WRSTN pulse (``repair_hold_chain``) or by an UpdateWR
of a WIR value shifted in beforehand (``fuse_hold_chain``). They fail when the
target's ports do not move again after the other memories have left
isolation, because the hold then did not end inside the access.

The script of ``repair_random`` holds fault maps drawn from a fixed seed by
``repair_cases.py``. Each map has one to four defects (cells, cells of one row
or one column, a dead word line or sense amplifier, and stuck cells in the spare
rows, the spare columns and their crossings) and starts from a blank segment
after a core reset. The generator keeps two repaired maps and one unrepairable
map per shape, drawn in order, and only maps on which the ordered analysis and
the exhaustive search agree. Maps whose repair phase needs more than 100
sub-runs are passed over to keep the test short. A map that the ordered analysis
repairs but the search cannot is an error of the generator.

The tests ``reset_load_rst``, ``reset_load_trst``, ``reset_load_wrstn``,
``reset_prog_rst``, ``reset_prog_rst_second``, ``reset_prog_trst`` and
``reset_prog_wrstn`` assert ``rst_n``, ``trst_n`` or
WRSTN in each phase of a power-on load of three records and of a programming
(phases in ``dv/model/formats.rst``), and log each phase with its coverage bin.
After ``rst_n`` the eFuse array must hold exactly the pulses blown before the
reset, with COMMIT only on records that were verified, and the power-on load
that follows must give the model's merge of the committed records on
REPAIR_DATA and on the repair ports. The load must read the 64 words once more,
and ``func_rst_n`` must rise once, with REPAIR_READY. After ``trst_n`` or WRSTN
the load or programming must end as without the reset, and the load within its
bound. Each reset is followed at once by an access in its domain, and while
``rst_n`` is asserted ``func_rst_n``, ``pready``, ``irq``, ``test_active``,
``efuse_rd``, ``efuse_pgm`` and every repair port VALID must be low. A later
repair, programming and plain run check that the next records go beyond a torn
one and that the fused spares repair the memory.

The tests ``repair_overflow_t128``, ``repair_no_cover_t128``,
``repair_not_reproduced_t128``, ``repair_abort_spare_t128`` and
``repair_abort_verify_t128`` give the T128 shape every outcome that the S72
tests give: CAM overflow, no cover, not reproduced and an abort in either step.
``repair_no_cover_s72`` gives S72 the no-cover outcome, which no other test
reaches on that shape. Every repair abort is checked against the repair sequencer's own record. The
sequencer's checker keeps the state in which the last stop landed and a count
of landings, and it names the states. The testbench samples the sequencer's
state on every falling edge of a run and keeps its timeline. Each abort passes
only if exactly one stop reached the sequencer and it landed where it was
aimed. The testbench prints each landing with its cycle and the count per state
so far, and ``abort_hits`` fails for every listed state that took no abort.
The same checker requires that every memory the sequencer picks for repair is
reported before the phase ends (``a_picked_memory_reported``), and that a stop
in the cycle that picks it reports it with outcome ABORTED
(``a_stop_at_pick_aborts``).

The first abort of ``repair_abort_start``, ``repair_abort_sweep``,
``repair_abort_states`` and ``repair_abort_next`` is written in the first cycle
of the tentative segment write, seen live, and must land in that write. Its
timeline from the start write to the landing, and the cycles the abort took to
land (3 over APB), then place every later abort of the script exactly. Each of
those must land in the aimed cycle, in the state that the timeline shows there,
and each later run must repeat the timeline up to its own landing.
``repair_abort_start`` aborts at 0 to 320 cycles from the first cycle of ENABLE
and at 100, 2,000 and 40,000 cycles from the start of the restore write, and
needs landings in ENABLE, READ, WRITE and SUB. ``repair_abort_sweep`` aborts at
every cycle from 3 before to 3 after the first cycle of MAP and of the first
SCAN, and needs landings in READ, MAP, WRITE, SCAN and SUB.
``repair_abort_states`` aborts in the first cycle of ENABLE, of the check of
the main pass and of the analysis, and ``repair_abort_next`` in SQ_NEXT. Every
abort must end ABORTED with the segment as read, and a last run repairs the
memory. The aborts of ``repair_abort_spare`` and ``repair_abort_verify`` must
land in the sub-run that the repair ports show.
``repair_all_spares_used``
loads a record that puts every T128 spare in service, so the repair of a new
fail skips the spare pass.

The ``repair_tap`` and ``repair_wsp`` tests run ``rep_single.txt`` with every
register access, the REPAIR_READY polls included, through WDR_REG of the TAP or
of one WSP.

Starts during a REPAIR_SEL read
-------------------------------

The ``rsel_start`` scripts load one committed record that puts spare row 0 of
the memory in service on a physical row that the third write of fast-row MATS+
reaches, and the main row under it has two stuck cells. A first plain run must
end PASS, which shows that the power-on load applied the record. That run
leaves the background in the spare row, so the test writes the complement of
that word through the functional port. The script then writes REPAIR_SEL with
GO for the memory and starts a run of that memory alone while the read is in
progress. A start that got through would send its first writes to the main row
while the segment rotates, and the memory would end FAIL on the old word.

Over APB the start is the transfer right after the REPAIR_SEL write, and a
REPAIR_SEL read right after the start must still show GO at 1, or the start
missed the read and the test fails. Through the WSP the REPAIR_SEL write is
issued over APB during the last shift of the start's scan, so it is performed
before the start's Update edge, which the test checks. APB reads of RUN_ERR
then follow until one shows 3, and the REPAIR_SEL read after it must show GO
at 1. The test fails when RUN_ERR never shows 3 within 400 cycles, because the
landing is then unknown.

The start must answer with PSLVERR or ERROR and leave RUN_ERR at 3. No macro
may carry an op from the REPAIR_SEL write until 256 cycles after GO reads 0,
STATUS and every RESULT register must be unchanged, and REPAIR_DATA and the
repair ports must show the model's segment. A later plain run must be accepted
and end PASS.

ROM test
========

Every ROM test uses one image, ``dv/tests/cases/rom_image.hex``, which
``dv/model/rom.py`` draws from a fixed seed (3203). It holds 1,984 random words
followed by 64 zero words, as in a ROM whose top is unused, so that some faults
change no read value. Running ``python3 dv/model/rom.py`` rewrites the image
and the three files derived from it. ``--check`` compares the committed files
with what the model writes now, and field 3 of ``ROM_SIGNATURE`` in
``rtl/full_reduced.params`` and ``rtl/lean_reduced.params`` with the image's
signature.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``rom_image.hex``
     - 2,048 words of 8 hex digits, address 0 first
   * - ``rom_expected.txt``
     - the signature, every read of the ROM read algorithm with its element,
       address, word and partial signature, one fault per fault class that
       changes a read value, with its signature, its first changed read and
       the partial signature there, and the fault cases of ``rom_model_unit``
   * - ``rom_signature.vh``
     - the signature as the define ``WM_ROM_IMAGE_SIGNATURE``, from which the
       testbench sets ``ROM_SIGNATURE``
   * - ``rom_top.txt``
     - the cases of the top-level ROM tests: the signature check's diagnosis
       entry, fault cases with their results and signatures, bisection probes
       with their partial signatures, STOP_AT values that name no read, starts
       with their RUN_ERR, and budget runs with the memories under test at once

The model and the testbench's ROM model combine faults in one order. A cell
flip changes the stored word, a dead word line reads 0 for the eight words of
its row, and the first decoder fault listed for an address decides which
words the address selects. Stuck I/Os then act on the word that leaves the
array. An AND or OR decoder fault selects the address's own word together with
one other word.

``make detect`` runs every I/O stuck at 0 and at 1, every word line, 512
sampled cells and 512 sampled addresses of each decoder fault (seed 3205)
through the 4,096 reads and the MISR, and prints per class the faults, those
that change a read value, those that change the signature and the aliasing
ones. Every one of the 65,536 cells is also covered through the linearity of
the MISR. A flipped cell changes the two reads of its address by the same
error word, so its signature changes by that word's contribution at the two
positions alone, which the model checks against the full run on the sampled
cells. A fault that changes a read value but not the signature is aliasing.
It is printed and fails the target. Because the polynomial is primitive,
two equal errors fewer than 2^32 - 1 reads apart never cancel, so a fault
confined to one address cannot alias.

``rom_model_unit`` reads the ROM model through its port in the order of the
read algorithm and computes the signature with a MISR of its own. It checks
every read word and partial signature against ``rom_expected.txt``, the output
hold while the macro is not enabled, the error that the model flags when
``cken`` differs from ``me``, and the signature and first changed read of every
fault case.

You can print the signature of any image with ``scripts/rom_signature.py
IMAGE``, which reads the hex file and uses the reference model's MISR.

At the top level the reduced builds hold the ROM as global memory 3, the only
memory of cluster 3, with three spine stages (``L`` = 3). The testbench sets
field 3 of ``ROM_SIGNATURE`` from ``rom_signature.vh``, so the good image ends
PASS. The top-level cases are in ``rom_top.txt``, which ``dv/model/rom.py``
writes with the other ROM files (faults drawn with seed 3206) and
``rom_cases_fresh`` checks. The fault tests inject the cases of their class one
at a time through the ROM model's tasks. A case whose signature differs must end
FAIL with one FIFO entry naming the check, and a case that changes no read value
must end PASS. A drawn fault whose signature aliases is listed in the file and
not used. The signatures, partial signatures, first changed reads, bisection
probes, refused starts and budget schedules that the tests expect all come from
the model.

Holds at the end of a ROM run
-----------------------------

The ``rom_hold_sweep_end`` lines sweep each wrapper hold and an abort cycle by
cycle across the last read, the SIGCHECK and the drain of a ROM batch, one run
per cycle on a faulty and on a good ROM, as the ``hold_sweep_end`` lines do on
T128, with the offsets counted from the last read issue in the same way. The
faulty ROM holds the model's first cell case that fails the check, and a
functional read of its cell must return the flipped word before the reference
run. The expected results follow from the specification's ROM runs, with
``t`` the cycle in which the SIGCHECK is in the controller's issue register,
one cycle after the last read. The cycle in which the controller sees the stop
is found as in the T128 sweeps.

.. list-table::
   :header-rows: 1

   * - stop seen by the controller
     - faulty ROM
     - good ROM
   * - up to ``t + L - 1``
     - ABORTED
     - ABORTED
   * - ``t + L`` or later
     - FAIL
     - PASS

Every run has exactly one allowed pair of results. A good ROM that ends FAIL
would show a check of a partial signature.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs in ``formal/``, ``JOBS`` (2 by
default) at a time, and prints each task's engine, bound, result and time,
followed by the count of passed and failed tasks. Each proof is a harness
around the unit's own RTL. A proof task passes only when its engine proves every
assertion, and a cover task only when every cover statement is reached, so an
over-constrained harness fails its cover task. A failure, an undecided engine,
a crash or a run over the time limit of a proof file (300 s, option
``--timeout`` of ``scripts/run_formal.py``) fails the target.

The FIFO, CAM, chain and fuse controller proofs run on one clock. The
``formalff -declockgate`` step of Yosys turns every flop behind a latch-based
clock gate (``wm_clk_gate``) into a flop with that gate's enable on the ungated
clock, which is how the gate behaves on a clean clock, so ``wm_gated_reg`` and
the directly gated registers are proved as written. The latch entries of the
FIFO and of the fail CAM are replaced by a cycle model
(``formal/wm_latch_reg_model.v``) that holds for data from a flop loaded on the
same edge, as in ``wm_diag`` and behind the staged write register of
``wm_fail_cam``. The crossing proof keeps the multiclock mode, because ``tck``
and ``clk`` are unrelated.

Each k-induction proof carries invariants of the unit's state as assertions of
its own, so they are proved along with the property.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - property
     - engine
   * - ``wm_diag``
     - diagnosis FIFO, 2 collars, 8 address bits
     - the count never exceeds 4 and equals the write pointer minus the read
       pointer, and the head is the oldest entry of a reference queue
     - k-induction, depth 2, smtbmc bitwuzla, with the stored entries equal to
       the reference queue from the read pointer on
   * - ``wm_reg_xing``
     - WDR_REG and the core side of the crossing, ``tck`` and ``clk`` free
       running with no relation
     - without a reset every request is performed exactly once, before the
       ``tck`` side sees it done, with the fields that were shifted in. With
       one fall of each reset at any time, no access is performed that was
       not requested and none twice
     - abc pdr, with ``scorr`` and ``dretime`` ahead of it for the reset task
   * - ``wm_fail_cam``
     - fail CAM of the T128 shape (1 spare row, 2 spare columns, 3 row
       entries), cells from four rows and four I/Os of fixed values, probes of
       any value
     - before an overflow every cell of an abstract fail map is held as a
       stored I/O, a must-repair row or a must-repair column. Every stored
       I/O is a cell of the map, every must-repair row has more than 2 I/Os
       and every must-repair column more than 1 row in the map. An overflow
       is flagged only for a map that no choice of 1 row and 2 columns repairs
     - k-induction, depth 2, smtbmc bitwuzla, with invariants of the CAM state
       (rows distinct, an I/O held by one row, none on a must-repair column,
       compare flags that match the stored fields)
   * - ``wm_repair_chain``
     - repair chain of 3 T128 memories
     - once the first access after reset is done, which waits for the
       clearing rotation, a segment that is not the target of the current
       access never changes, and a segment that no access has named reads zero
     - k-induction, depth 2, smtbmc bitwuzla, with invariants of the rotation
       (the top bits of the whole chain that the clearing pass has reached are
       zero, an access targets a named memory whose request is still held).
       The cover is checked from step 157, because the first access ends only
       after the clearing pass
   * - ``wm_fuse_ctrl``
     - fuse controller with one T128 memory, an abstract eFuse and chain
     - ``blown``: with any array contents and a core reset at any time, no
       pulse is started on a bit that is blown. ``commit``: in one programming
       run on a blank array whose pulses may fail, every pulse lies inside the
       one record, and COMMIT is blown only when every other bit of the array
       holds the record built from the segment. In both, ``efuse_bit``
       changes only at an edge with no pulse in the cycle before or after it
       and ``efuse_pgm`` low at the edge before, a pulse cut by ``rst_n``
       included. ``blown`` also proves it 0 after three ``clk`` edges in reset
     - ``blown``: k-induction, depth 12, smtbmc bitwuzla, with invariants of
       the eFuse port (a read in flight is for the cursor's word, the buffer
       holds the array from the cursor up, a pulse starts only on a bit read
       as 0). ``commit``: k-induction, depth 4, smtbmc bitwuzla, with
       invariants of the run (the walker's record offset equals the cursor,
       the segment copy is the segment turned by the address steps taken, the
       parity so far, and the array bits per pass: a subset of the record
       while blowing, equal to it below the cursor while verifying, and equal
       to it but for COMMIT from the commit pass on). Both add invariants of
       the address hold (its flops follow the pulse state, and ``efuse_bit``
       is the cursor while the controller waits to pulse)

The ``commit`` task asks for one programming run. A second run after a verify
error appends its record beyond the torn one, outside the window of the array
that the harness models, and repeated runs on any contents are the ``blown``
task's case.

The concurrent forms of these properties sit in the bound checkers where
they run in every test: the FIFO count and pointers in ``wm_diag_sva``, and
the single performance of a crossing access in ``wm_reg_xing_sva``
(``a_grant_acks``, ``a_no_valid_while_ack``, ``a_ack_hold`` and
``a_ack_drop`` together), and the blown-bit rule in ``wm_fuse_port_sva``
(``a_no_blown_bit``).

Stop on fail
============

``bist_stop_in_flight`` runs four S32 memories of one batch with STOP_ON_FAIL.
The first fills the FIFO, the second fails only on the read that follows the
filling read, the third has no fault and the fourth fails long after the stop.
The model counts a fail as issued before the stop when it is within three
positions of the filling op in the same element, because the fail latency is
at least four cycles. It refuses to generate a case whose result would depend
on the stop latency (a fail 4 to 24 positions after the filling op).

End of a run in the controller bench
====================================

The end-of-run lanes of ``march_unit`` run a controller alone against a
collar stub that returns each read's fail ``L + 3`` cycles after issue and
drops every read that a hold reaches before its collar. A hold seen in cycle
``h`` drops a read issued in cycle ``i`` when ``i + L >= h + 1``. The faulty
memory fails only the program's last read, and the good memory fails none.
Each case must end with the result that the end-of-run rule of the
specification gives, and the stop must land where it was aimed: ``c - t``
cycles after the last op for a stop after the last op, and in the named pause
element (CTRL_STATUS.STATE 4 and the element index) for a stop in a pause.

.. list-table::
   :header-rows: 1

   * - lanes
     - programs
     - stops, each as an abort and as a hold, faulty and good memory
   * - S72 (``L`` = 2), T128 (``L`` = 4), S32 (``L`` = 1 and 3)
     - ⇑(w0) ⇓(r0), which ends in a read, and ⇑(w0) ⇓(r0,w0), which ends in
       a write
     - none, ``t + L - 1``, ``t + L``
   * - S32 (``L`` = 1 and 4)
     - ⇑(w0) ⇓(r0) followed by one, two and three pauses of 14, 11 and 9
       cycles
     - none, ``t + L - 1`` and ``t + L`` (both in the first pause), and five
       cycles into every pause
   * - S32 (``L`` = 1 and 4)
     - ⇑(w0), two pauses, ⇓(r0), one pause
     - none, five cycles into each of the first two pauses (ops still to
       come), ``t + L - 1``, ``t + L``, and five cycles into the last pause

A stop in the first of three closing pauses makes the engine read ahead
through the second pause before it ends the batch, and a stop in the first of
two inner pauses makes it read ahead to the normal element behind them. The
bound checker ``a_end_follows_stop_rule`` decides the same rule independently
in every simulation. It counts the normal elements that the batch fetched and
those it finished before its first stop, so a batch must end early exactly when
a stop met an access still ahead of a collar or came while a fetched normal
element had ops left. ``a_late_stop_saw_end`` requires that a batch which a
stop leaves complete fetched the program's last element. The isolation and
release steps of a repair run the engine on commands alone, without a program,
so the engine ends such a batch early on any stop it sees. This is the stop
rule for a stop that comes before the first read or write.

In-field batches in the controller bench
========================================

The in-field lanes of ``march_unit`` launch in-field batches on controllers
built with ``INFIELD`` at 1, one lane per size of the SRAM lanes (S72 with
``L`` = 2, T128 with ``L`` = 4, S32 with ``L`` = 1 and 3) and one R32 lane
with ``L`` = 2. The bench builds the expected op stream itself from the TMC-
table and the fast-row order of the specification, or from ROM read. It keeps
each word of the memory under test as its parity and bit 0, returns both bits
of a read ``L + 3`` cycles after issue and inverts the word on a WRITE, which
must follow the read of the same address by one cycle. CFG, PAUSE, DIAG_START
and STOP_AT hold values that would change the stream (ALGO 1 to 3, ORDER 1 or
2, STOP_AT on the fourth read), so a controller that used them would fail.

Every case checks the following:

* one TRANSPARENT (SRAM) or ENABLE (R32) for ``ift_mem`` before the first op,
  and one RELEASE_ALL after the last op and more than ``L`` cycles before
  ``ift_end``
* the ops in order, with no idle cycle inside an element or in the prediction
  pass and at most two at the other element transitions
* one ``ift_ret_valid`` per read in issue order, ``L + 4`` cycles after the
  read's issue, with its element, parity and bit 0, every one before
  ``ift_end``
* ``ift_dirty`` high exactly from the first WRITE in the issue register to
  ``L - 1`` cycles after the last, checked up to the hold where there is one
* ``batch_done``, ``batch_checked``, ``fail_evt``, ``overflow_evt`` and
  ``repair_report`` low, ``batch_fail``, ``batch_early`` and ``list_stop`` low
  until the end, no FIFO entry, no program store fetch on an SRAM, and
  ``busy`` high up to the end
* ``ift_early``, ``ift_held``, ``ift_rom_fail`` and WRAPPER_ABORT as the case
  expects, and the words restored after every batch without a hold
* the test time within ``14W + 8*11`` or ``2W + 8*3`` cycles when the batch
  runs to its end
* the signatures, which the bench builds from the returned bits as the
  sequencer does. They must be equal on a good memory and differ on a memory
  whose bit 0 of one word is stuck at 1.

A stop or hold aimed at op ``n`` is raised in the cycle in which the engine
decides op ``n``. The case fails unless the op before it is in the issue
register in that cycle and CTRL_STATUS.ELEMENT names the element of op ``n``.
A stop aimed at the setup must find CTRL_STATUS.STATE 2, and a stop after the
last op must find STATE 5 in the cycle of the last op.

.. list-table::
   :header-rows: 1

   * - SRAM case
     - aimed at
     - expected end
   * - pass (twice), fault
     - nothing
     - all ``14W`` ops, not early
   * - stop in setup
     - first setup cycle
     - no op, early
   * - stop in prediction, stop in element 9
     - an inner op of a random element 0 to 4, or of element 9
     - no op from the aimed one, early
   * - stop at element 5, stop in element 5 or 6
     - the first op of element 5, or an inner op of element 5 or 6
     - all ops of element 6 and none after, early
   * - stop in element 7 or 8
     - an inner op of element 7 or 8
     - all ops of element 8 and none after, early
   * - stop after the last op
     - the cycle of the last op
     - all ops, not early
   * - hold in prediction, hold in element 6
     - an inner op of element 2 or 6
     - no op from the aimed one, early and held
   * - stop then hold
     - a stop in element 5, then a hold in element 6
     - no op from the hold, early and not held

The R32 lane runs a passing ROM, a failing check, a stop in the setup, a stop
at a random read (no SIGCHECK and no ROM fail), a stop in the cycle of the last
read (SIGCHECK sent and its fail reported) and a hold.

Holds at the end of a run
=========================

The ``hold_sweep_end`` test runs MATS+ (fast row, solid background) on the
memory of one SRAM shape, named by ``+SHAPE`` (``t128`` when it is not given).
It takes the memory of that shape with the deepest spine, which in the reduced
build has 4 stages on T128, 2 on S72 and 1 on S32. The fault is a stuck-at-0
cell at address 0, bit 77 on T128, bit 37 on S72 and bit 13 on S32. In the
model's op stream the rising element reads address 0 as 0, so only the last
read of the falling element finds the cell, whichever bit is stuck. You can confirm it with ``op_stream`` and ``run_stream`` of
the model, which return one failing read at the stream's last read position.
A reference run without a hold must end FAIL with one FIFO entry (element 2,
op 0, address 0), and the same run on a good memory must end PASS. Both runs
give the cycle of the last read issue and of DONE.

Each way of ending the run is then swept from eight cycles before the last
read issue to six cycles after DONE, one run per cycle on the faulty and on
the good memory, each after a full reset. The offset of a hold is the cycle of
its UpdateWR edge, and that of an abort is the cycle its APB write completes,
both counted from the last read issue. Because ``tck`` runs at a ninth of
``clk``, the start is moved against ``tck`` to reach every offset. A
calibration run in mid-run gives the path delay, and each run must land on the
offset it was aimed at. The hold is released 24 cycles after its update.

Each run has exactly one allowed pair of results, given by the end-of-run rule
of the specification. It depends on the cycle in which the controller sees the
stop, counted from the last read issue like the offset. A calibration run in
the first third of the run finds that cycle from the first op that the stop
removes from the macro port, compared with the reference run. A hold takes
effect at the collar in the cycle after the controller sees it, and an abort
stops the op after the one in the issue register. The calibration gives the
delay from the update edge, which must put the hold at the collars three or
four cycles after it, or from the abort's offset. Every sweep run that removes
an op must show the same delay. ``t`` is the issue of the last op, the final
write of MATS+ one cycle after the last read, and ``L`` is the spine depth.

.. list-table::
   :header-rows: 1

   * - stop seen by the controller
     - faulty memory
     - good memory
   * - up to ``t + L - 1``, the last read not compared
     - ABORTED
     - ABORTED
   * - up to ``t + L - 1``, the last read compared
     - FAIL
     - ABORTED
   * - ``t + L`` or later
     - FAIL
     - PASS

The last read is compared when it reached its collar before a hold took effect
there, or, for an abort, which drops no op, when it was issued before the
engine stopped.
Each line of the test list runs one way, named by its ``+HOLD`` argument.
Without the argument the test runs all seven.

The Lean forms reach the registers through WDR_REG of another cluster's WSP.
They start each run with one write of RUN_CTRL.START and take the rise of the
memory's ``test_active`` as its start. Every access and hold scan of Lean runs
on ``tck``, so they move the scans against ``clk`` by stretching the low phase
of one ``tck`` cycle by whole ``clk`` periods. An abort's offset is there the
first cycle in which the engine issues no op, counted from the last read issue.
Their calibration runs launch no earlier than 600 cycles after the start,
because the write of START returns about 450 cycles after ``test_active``
rises, which is later than a third of an S32 run.

Programs that end in pauses
===========================

The ``pause_end`` test loads MATS+ into program store elements 0 to 2,
followed by one, two or three pause elements (``+PAUSES``) of 256 cycles each,
and runs it from store element 0 (fast row, solid background) on the memory
of cluster 2, the S32 memory of the reduced build. ``t`` is the issue of the
final write of the falling element, the program's last op, taken from a run
without a stop as the last op at the macro port less the spine depth. That
run must end PASS, and its DONE must come at least the summed pause length
after ``t``.

A calibration run gives the delay from the launch of the stop to the cycle in
which the engine sees it. Each following run aims a stop at the middle of the
falling element and then at the middle of each trailing pause. The stop is
RUN_CTRL.ABORT or WS_SAFE through the cluster's WSP (``+HOLD``), released once
the controller is idle. The engine's bound checker records the first cycle in
which the engine sees the stop, with its pause and running state, and the
run fails unless the stop was seen in the element it was aimed at. The
windows below are counted from ``t`` with ``C`` = 256 and hold whatever the
element transitions cost within the specification's two idle cycles.

.. list-table::
   :header-rows: 1

   * - stop aimed at
     - the engine must see it
     - result of the good memory
   * - the falling element
     - running, from ``t - W + 1`` to ``t - 1``
     - ABORTED
   * - pause ``p``
     - in a pause, from ``t + 3 + (p - 1)(C + 2)`` to ``t + pC``
     - PASS

The expected result is taken from the end-of-run rule with the recorded
cycle, so the result of every pause is PASS. Every stopped run must also set
STATUS.ABORTED, and a hold must set CTRL_STATUS.WRAPPER_ABORT. The Lean forms
reach the registers through WDR_REG of cluster 0's WSP and start each run with
one WDR_REG write.

Specification corner cases
==========================

These tests check points that the specification states for the power-on load,
a reset in a program pulse, the registers of absent units and the read data of
an error response.

``fuse_load_isolation`` preloads two records and resets the core twice while a
port monitor runs from the assertion of ``rst_n`` to the rise of
``func_rst_n``. Without a hold, ``test_active`` must stay low on every memory,
and each memory takes a functional write and read that must reach its macro
port in the same cycle, the S32 word reading back. The second time WS_SAFE
holds the T128 cluster through its WSP. Its memory must show ``test_active``
from six cycles after the ``rst_n`` release (the reset and mode
synchronizers) until the hold ends, the other memories stay low, and the held
memory's record must still be applied. After each load the repair ports and
REPAIR_DATA must show the model's merge, and a plain run over cells that the
records repair must pass.

``fuse_cut_pulse`` asserts ``rst_n`` between ``clk`` edges in a program pulse
of a T128 record, once each on START, on a data bit and on COMMIT, with the
eFuse model blowing the cut bit or not. The six cuts land in pulse cycles 0, 7,
3, 6, 7 and 0, so START and COMMIT are each cut in their first and their last
cycle. ``efuse_pgm`` and ``efuse_rd`` must fall before the next ``clk`` edge,
and the eFuse model must have seen as many rising ``clk`` edges of the pulse as
the cycle it was cut in. ``efuse_bit`` must still hold the cut bit after the
first ``clk`` edge of the reset and be 0 after the third. The eFuse array,
FUSE_STATUS and the segments after the power-on load must equal the model's,
which applies the record only when COMMIT blew and starts the next record at
START when START did not blow. A repair then finds the lost spare again before
the next cut, and a last programming and power-on load check the append point.

The reduced builds have all four controllers, so ``absent_controller_apb``,
``absent_controller_tap``, ``absent_controller_wsp`` and their Lean forms run
on two test builds of the reduced file lists without the ROM cluster
(``build/sim_norom/Vtb`` and ``build/simlean_norom/Vtb``, define
``WM_BUILD_NOROM``). These have the clusters S72, T128 and S32 of the reduced
builds and no cluster 3, and their model is compiled without optimization
because they run only these tests. The tests write distinct settings to every
built controller, then read, write and read again every word of the block of
controller 3. Every register must read 0 without an error, writes to CFG,
PAUSE, DIAG_START and STOP_AT must be accepted and ignored, writes to
READOUT_CTRL and the read-only registers and every access to offsets +0x2C
to +0x3C (and REPAIR_STATUS in Lean) must answer with the error response. The
built controllers must keep their settings, and the absent controller's bits of
IRQ_ENABLE, STATUS and IRQ_STATUS must read 0 after a start with nothing
selected. CFG.REPAIR of every cluster without spares must read 0.

``error_read_data_apb`` reads ID and then each unmapped word of the model's
register table, and every unmapped read must answer with PSLVERR and
``prdata`` 0, while reads of mapped registers, write-only ones included, never
answer with an error. ``error_read_data_tap`` and ``lean_error_read_data_wsp``
read a sample of every 61st word the same way through WDR_REG and add a refused
write, a read while ``rst_n`` is asserted, the first capture after power-up
and the first capture after a core reset, each of which must show ERROR with
read data 0.

Isolation tests
===============

The isolation tests drive one functional request per SRAM in every cycle
and check each cycle against the specification's two-step isolation. The ROM
takes their holds without traffic, and its isolation is checked by the ROM
tests. A request
driven in a cycle with ``test_active`` low must appear on the macro port in
that cycle and is accepted at the next edge. A read so accepted must return
the memory model's word at its address in the next cycle, decoded on S72 by
the testbench's own SECDED code, which each test first checks against the
model's vectors. This holds for the read accepted at the edge at which
``test_active`` rises. From the second cycle of an isolation until
``test_active`` falls the outputs must read 0, and in every other cycle they
must equal the decode of the macro's read data. Under a hold or a fuse access
the macro port must stay disabled, and a dropped write must leave the stored
word. Each memory must see a read at every entry edge, cycles at the safe
value, and requests checked in the first two cycles after every exit.

The hold tests load a decoder stimulus into the INTEST register through
WS_PRELOAD before the hold, so that a stimulus that reached the functional
outputs would show as a corrected word. One TAP update holds every cluster, and
every memory must be isolated on the third or fourth ``clk`` edge after it and
free on the third or fourth edge after the update that ends it. After
WS_INTEST the S72 memory must leave isolation one or two edges after the
others.

The tests reach the memories' contents through the models' backdoor, which
holds the first memory of each shape only, so they run on the reduced builds.
A new shape adds its case to the accessors at the top of
``dv/tb/tests_isolation.svh``.

``rom_iso_func_reads`` and its Lean twin apply the same rules to the ROM. They
drive a functional read of the ROM in every cycle before, across and after the
isolation of a run, and every accepted read must return its word of
``rom_image.hex``, the read accepted at the isolating edge included. In every
other cycle outside the output hold ``fr32_rdata`` must equal ``mr32_dout``, so
in the first cycle after the exit it shows the word of the run's last read, as
the specification allows for a cycle that follows no functional read.

In-field tests
==============

The in-field tests run on the reduced Full build with ``INFIELD`` at 1, one
memory of each shape: S72 (memory 0), T128 (memory 1), S32 (memory 2) and the
ROM (memory 3). The testbench connects ``ift_req`` and ``ift_gnt`` only when the
Full top has them. The Makefile then passes ``WM_INFIELD`` to every Full build,
and a Full build without the ports runs no in-field test, so each ``ift_`` test
fails there with the message that the build has no in-field test.

System model and checker
------------------------

``dv/tb/wm_ift_system.sv`` is the system side of the handshake. For every
memory it grants a request a programmed number of edges after its rise, or
never, and it can drop the grant a given number of edges after the grant edge,
after the memory's port has shown a given number of test ops, or at a given
edge. It can also drive the grant by hand, which the tests use for a grant that
is high before the request or that rises as the request falls. It records the
edges of the request's rise and fall, the grant edge ``G``, the preemption edge
``Q``, the rise and fall of ``test_active`` and every test op on the macro
port, so the tests measure latency and test time from the ports alone.

The records of a memory are cleared when its request rises, and also at every
kick and at the start of every test for each memory whose request is low, so a
test that waits for a request or counts ops never reads the previous test's
values. Nothing is recorded while ``rst_n`` or ``func_rst_n`` is low, because
the handshake is defined only out of reset and a random reset value can show a
request before the first ``clk`` edge.

The checker ``wm_ift_checker`` is bound into the system model and holds these
rules at every ``clk`` edge while ``rst_n`` is high:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - rule
     - check
   * - request on a low grant
     - ``ift_req[m]`` rises only at an edge that sampled ``ift_gnt[m]`` low
   * - idle while lent
     - no functional request to memory ``m`` from the first edge with request
       and grant high until the request falls
   * - isolation after the grant
     - ``test_active[m]`` does not rise while the request is high and not yet
       granted
   * - release before the fall
     - ``test_active[m]`` is low at the edge at which the request falls

A test that expects a hold to end a test while the wrapper still holds the
cluster lifts the last two rules for that memory. ``ift_checker`` provokes the
second rule on purpose and counts the flags it expects.

Contents
--------

Before each SRAM test the memory is filled through the backdoor with the
reference model's fill (SplitMix64 from the case's seed), stuck cells are
applied as the model does, and the words are saved. After every end other than
a loss or a core reset every word must equal its saved value, and the case
tests also compare the digest, the number of words that differ from the saved
ones and each such word with the model, which counts them against the fill
with its stuck cells in place. The figure ``FIGURE in-field contents restored`` counts
the ends so checked.

Aimed events
------------

The generic tests aim a preemption, abort, hold or reset at an op count on the
macro port a third of the way into an element (an eighth for holds, whose WIR
shift takes about 150 cycles) and check that it landed in that element. A stop
in elements 5 to 8 must leave exactly ``9W`` or ``13W`` ops on the port, the
end of element 6 or 8, and any other stop at most 32 ops after it.

The case tests aim a stop at the position that the model names, which is the
op in the controller's issue register when the controller sees the stop. From a
test of the same memory that ran to its end they take the edge of every op on
the port and the cycles from the kick write to the first op. Each cause is then
calibrated once by a stop inside element 2 (element 0 on the ROM), which ends at
the next op, so the last op on the port gives the cycles from the event to the
controller. A hold also drops the ops of the ``L - 1`` cycles before it, which
are still on the spine (``L`` stages), so a hold at position ``p`` is aimed so
that op ``p - L + 1`` is the first one missing at the port, and the model's
last op is ``p - L``. A hold is fired at a rising ``tck`` edge, and the kick is
moved by up to eight cycles so that the wanted edge falls on one. The case then
checks the model's last op against the ops on the port, which shows where the
stop landed. A case that ends LOST against the model is acknowledged with
LOSS_ACK, so the cases after it start from an idle sequencer.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it runs and checks
   * - ``ift_pass``
     - a fault-free test of every shape: PASS, COUNT, no interrupt, every word
       restored, test time against ``14W + 88`` (``2W + 24`` on the ROM)
   * - ``ift_cases_s72``, ``ift_cases_t128``, ``ift_cases_s32``,
       ``ift_cases_r32``
     - every case of the model's ``infield_cases.txt`` for the memory: pass,
       one fail per covered fault class, escapes, and stops in every element,
       at element edges, between a read and its write and at the edges of the
       LOST window. Outcome, fail bit, interrupt, last op and words as the
       model gives them
   * - ``ift_preempt_SHAPE``
     - preemption one cycle after the grant and inside every element, latency
       against ``4W + 32`` (32 on the ROM), words restored
   * - ``ift_abort_SHAPE``
     - abort before the grant, in the prediction pass, in elements 5 to 8 and
       in element 9. Before the grant the request falls within five cycles of
       the write's start
   * - ``ift_hold_SHAPE``
     - WS_SAFE and WS_CLAMP (and WS_INTEST on S72) in element 2, 6 and 9. In
       the test pass the test ends LOST, ``ift_req`` and ``test_active`` stay
       high for 200 cycles after the hold ends, and after LOSS_ACK
       ``test_active`` falls before the request. Elsewhere it ends ABORTED
       with the words restored
   * - ``ift_reset_SHAPE``
     - ``rst_n`` before the grant, in element 2, 6 and 9 (0 and 1 on the ROM).
       ``ift_req`` is low while ``rst_n`` is asserted, the memory is free and
       takes a functional write and read in the first cycle after
       ``func_rst_n`` rises, and IFT_STATUS reads 0
   * - ``ift_no_grant``
     - no grant with WAIT 100, 1 and 0: the request is high exactly WAIT
       cycles (one for 0), NOT_GRANTED, no isolation, then the next eligible
       memory is tested
   * - ``ift_grant_edges``
     - grant 1, WAIT - 1 and WAIT edges after the request, taken, and a grant
       that rises as the request falls, ignored
   * - ``ift_grant_early``
     - a grant high before the request holds it back until the grant falls,
       and one held past the wait ends NOT_GRANTED without a request
   * - ``ift_period``
     - the first tick ``16384 + 3 + j`` cycles after the ENABLE write, the next
       one tick later, no tick with PERIOD 0, a kick at once, and no test with
       ENABLE clear
   * - ``ift_round_robin``
     - picks in index order over a mask that skips a memory, wrapping, and an
       empty mask that leaves MEMORY unchanged
   * - ``ift_refused``
     - run start (RUN_ERR 6), FUSE_CTRL and REPAIR_SEL refused while waiting
       for a grant and during a test, STATUS unchanged, and a start accepted
       afterwards
   * - ``ift_weight``
     - NOT_RUN without a request on every shape with a weight above BUDGET,
       and a test with the weight equal to it
   * - ``ift_tick_start``, ``ift_tick_fuse``
     - a run start or FUSE_CTRL write performed from one cycle before to two
       cycles after the tick. Up to the cycle in which the tick would be
       taken the write is accepted and the test follows its end, one cycle
       later it is refused
   * - ``ift_repaired``
     - an S72 memory repaired by a run with CFG.REPAIR, its stuck cell left in
       place, passes with its words restored, also after a preemption
   * - ``ift_results_kept``
     - after a boot run with a failing memory, in-field tests of every memory
       leave RESULT, STATUS, RUN_ERR, IRQ_STATUS bits 9 to 0, DIAG_HEAD,
       DIAG_STATUS, READOUT_DATA and REPAIR_STATUS unchanged
   * - ``ift_checker``
     - functional requests before the grant and after the fall pass, two after
       the grant are flagged and dropped

Each test prints ``FIGURE`` lines with the worst test time and the worst
latency per shape, and the restored ends. In a coverage build the system model
samples outcome by shape and stop cause by phase in two covergroups.

Coverage
========

``make coverage`` builds every simulation binary of the test list again with
Verilator line and covergroup coverage (``--coverage-line --coverage-user``)
into ``build/cov``: the Full and Lean tops in their default and reduced builds
and in the three-cluster builds without the ROM, and the controller,
repair-analysis, repair-chain, ROM collar and ROM model unit testbenches. It runs
every simulation
test of ``dv/tests/list.txt`` on those binaries, each test writing its own data
file, merges the files into ``build/cov/coverage.dat`` with
``verilator_coverage`` and reports them with ``scripts/coverage.py``. Tests
that run no simulation (the model's self-checks) are left out, and every
time-out is doubled because the instrumented binaries run slower. The report
runs even when a test fails, and the target fails when either does.
``COV_JOBS`` (3 by default) sets both the number of builds and the number of
tests run at once, and ``COV_SIM_JOBS`` (1 by default) the compile processes of
each build.

Line and branch coverage is counted for the RTL only, per module file of
``rtl``. The functions of the include files take the build's shape and cluster
parameters, so which of their lines run depends on the build. Their figures are
printed below the table and not judged. The testbench, the bound checkers and
the unit testbenches are left out through ``dv/coverage/coverage.vlt``. A point
is counted once over every instance, build and test. Verilator places a point at
the start of every procedural block and of every branch of an ``if`` or
``case``. A branch point is one of those branches. A source line is covered when
every point that lists it was reached at least once. Continuous assignments
carry no point.

.. list-table::
   :header-rows: 1

   * - rule
     - check
   * - at least 90% of the lines and of the branches of every unit
     - a unit below either figure fails unless every missed line is waived
   * - every covergroup bin reached
     - an empty bin fails unless it is waived
   * - every unit has points
     - a unit with none fails unless it is waived
   * - data present and readable
     - a missing data file, a line that cannot be parsed or a waiver that
       names no point fails
   * - every waiver names exactly one point
     - a waiver whose text matches no line or more than one line, or that
       repeats another, fails

Waivers are listed in ``dv/coverage/waivers.txt``, one a line, as a kind
(``line``, ``bin`` or ``unit``), the point and the reason. A line waiver names
its line by content rather than by number, so that it follows the line when the
RTL moves:

.. code-block:: text

   line rtl/collar/wm_spine.v "begin" in "function integer max_stage_count;" constant function ...

The quoted text must match exactly one line of the file, compared without
indentation and with runs of spaces taken as one. Where the text occurs more
than once, give an anchor (``in "..."``) to limit the search to the block that
the anchor line opens, which is the anchor line and every line below it
indented deeper. The anchor must match exactly one line of the file. A line waiver covers the
line and every branch that starts on it. ``make coverage`` resolves the
waivers this way before it applies them. ``make lint`` runs the same
resolution without coverage data (``scripts/coverage.py check-waivers``), so
every CI run fails when an RTL change leaves a waiver pointing at no line or
at several. That check also confirms that every waived unit exists. A bin
waiver is checked against the coverage data by ``make coverage``. The report lists every missed line and branch in
``build/cov/uncovered.txt`` and notes waivers whose point is now covered.

Functional coverage sits in ``dv/tb/wm_cover.sv``, compiled only with
``WM_COVERAGE`` and bound into the design. It samples what software and the
ports see, and for the power-on load the fuse controller's chain request,
never a value it then checks.

.. list-table::
   :header-rows: 1

   * - covergroup
     - sampled
     - bins
   * - ``cg_run``
     - at every accepted start, for each SRAM controller with a selected
       memory, from the register map's configuration outputs
     - algorithm (MATS+, March C-, March SS, March SS-R, user program), shape,
       address order and background, and their cross
   * - ``cg_repair``
     - at every REPAIR_STATUS read with an outcome
     - the six outcomes on S72 and T128, and their cross
   * - ``cg_fuse_error``
     - at every FUSE_STATUS read, once per flag that is set
     - NO_ROOM, VERIFY_ERR, BAD_INDEX and SKIPPED
   * - ``cg_overflow``
     - when a controller's fail CAM overflows, with the op index of the cell
       that the CAM took two cycles earlier
     - op 0 to 5 of the element
   * - ``cg_load_reset``
     - at the assertion of ``rst_n``, ``trst_n`` or any WRSTN during the
       power-on load, from the eFuse port and the fuse controller's chain
       request
     - reset kind against the phase: before the first read, a read in flight,
       between reads, after the last read, and a record being applied to its
       segment (a chain access of the fuse controller in flight)
   * - ``cg_prog_reset``
     - at the assertion of a reset during fuse programming, from the eFuse port
       and ``test_active``
     - reset kind against the phase: decode, segment read, blowing a record,
       its read-back, the commit bit and its read-back, the clearing access
   * - ``cg_rom_run``
     - at the ROM results and diagnosis that software sees
     - PASS, FAIL by the signature check, ABORTED, an abort in mid-run, STOP_AT
       on a read of the up and of the down element, a readout of MISR bits
   * - ``cg_rom_refusal``
     - at every start refused for a ROM setting
     - another algorithm, a user program, an order and a background on the R32
       controller, and ROM read on an SRAM controller
   * - ``cg_rom_collar``
     - in every ROM collar
     - a signature check that matches and one that fails, WS_SAFE, WS_CLAMP
       and WS_INTEST arriving inside a batch, and isolation entry with a
       functional read accepted at the isolating edge
   * - ``cg_rom_reset``
     - at the assertion of a reset while a ROM controller is busy
     - ``rst_n``, ``trst_n`` and WRSTN

The ROM collar (``wm_collar_r32.v``) is judged like every other unit, and the
ROM lines of the cluster, the core and the controller units count in the
figures of their own units. The report also prints the ROM work apart, for the
record only. It lists the collar whole and, in ``wm_cluster.v``,
``wm_mbist_core.v`` and the controller units, the R32 and ROM generate blocks
and every line that names a ROM signal or constant, each with its lines and
branches against 90%. ``make coverage`` collects no toggle coverage, so the
toggle column of that listing stays empty. The four ROM covergroups are judged
like the others. ROM controllers are left out of ``cg_run``, where ALGO 4 would
count as a user program.

The tests ``cov_sweep_a0`` to ``cov_sweep_a3`` and ``cov_sweep_a33`` run every
built-in algorithm and the user program under every address order and background
on every SRAM shape of the reduced build, each as a scenario that
``dv/model/gen_cover.py`` writes with the model's expected batches, diagnosis
entries and results (``cover_cases_fresh`` checks that the committed files are
current). ``tap_pause`` stays in Pause-IR and Pause-DR in the middle of an IR
and a DR scan and resumes each shift from Exit2, checking the IR capture value
and IDCODE across the pause.

Gate-level simulation
=====================

``make gls`` synthesizes the Full and the Lean default builds with the layout
flow's synthesis and the flow settings in ``syn/pnr`` (the flattened netlist
that ``make synth`` buffers and times) into ``build/flow_synth_full`` and
``build/flow_synth_lean``, which ``make synth`` shares. It then simulates each
netlist in Icarus Verilog with the platform's ASAP7 RVT cell models, which it
finds under ``$FLOW_HOME``. The synthesis runs again only when a source or
``PNR_XP_CELLS`` has changed. The testbench ``dv/gls/tb_gls.v`` is plain Verilog
with its own SRAM and eFuse models. Every flop and latch of the netlist starts
at X, and nothing but the block's reset ports brings it out.

The test drives every input, holds ``rst_n``, ``trst_n`` and every
``wsp_wrstn`` low for four ``tck`` cycles with both clocks running, and then
releases the ``tck`` side and, at a falling ``clk`` edge, the core.

.. list-table::
   :header-rows: 1

   * - check
     - expected
   * - outputs in reset
     - the reset values of the port tables, no repair port valid and no macro
       enable high
   * - control outputs, at every falling ``clk`` edge from the end of reset
     - 0 or 1 on ``func_rst_n``, ``tdo_en``, ``irq``, ``test_active``,
       ``pready``, ``pslverr``, the eFuse request outputs, every macro enable,
       clock-gate enable and write enable, the repair valids, ``f72_sec`` and
       ``f72_ded``
   * - power-on repair (Full)
     - ``func_rst_n`` within 576 cycles of the synchronized release, 64 eFuse
       reads in ascending order, every repair port 0
   * - TAP
     - Capture-IR value ``0001`` and the variant's IDCODE
   * - registers, through APB in Full and through WDR_REG of cluster 0 in Lean
     - ID, BUILD, STATUS after power-on, the BUDGET reset value and a write
       read back, an error on an unmapped address, and ERROR in the first
       WDR_REG capture (Lean)
   * - MATS+ on memory 32 with a good SRAM
     - 1,280 macro operations (768 writes), each under ``test_active``, DONE of
       every controller and ``irq``, STATUS ``0x1F0``, result PASS
   * - MATS+ with bit 5 of word ``0x2A`` stuck at 1
     - result FAIL, IRQ_STATUS.FAIL, one diagnosis entry (element 1, op 0,
       address ``0x2A``, collar 0)
   * - MATS+ on S72 memory 0 (controller 0) and T128 memory 16 (controller
       2), each on a good SRAM and then with one stuck cell (bit 40 of word
       ``0x5A3`` at 1, bit 100 of word ``0x1C7`` at 0)
     - 5 x W macro operations (3 x W writes) under ``test_active``, result
       PASS and then FAIL, one diagnosis entry naming the element that first
       reads the cell, its address and collar 0, the entry gone after its pop
   * - the S72 functional port after the runs
     - a write reaches the macro as the codeword of the testbench's own Hsiao
       (72,64) encoder and reads back with neither flag, a stored word with one
       flipped bit reads back corrected with ``f72_sec`` and one with two
       flipped bits raises ``f72_ded``
   * - the T128 functional ports after the runs
     - a write and a read of its word, a read beside a write of the same
       address returning the old word, and the new word after it
   * - every macro request of the three SRAM models
     - no unknown enable, address or write data, and each clock-gate enable
       equal to its enable
   * - the unused R32 port group, its inputs at 0 in reset and then at ones
     - ``fr32_rdata``, ``mr32_me``, ``mr32_cken`` and ``mr32_addr`` at 0 in
       reset and after the runs, ``mr32_me`` and ``mr32_cken`` never unknown

Outside reset, ``tdo`` and ``wsp_wso`` show whichever register is shifted, and
WDR_REG is not reset, so these two are checked in reset only. ``prdata`` has no
reset value and is checked only in reads. Unknown bits on the data and address outputs
are printed but do not fail the test. Each variant ends with a ``GLS PASS`` or
``GLS FAIL`` line. A missing tool, cell model or netlist, an X at a check, a wrong
value and a time-out (``GLS_TIMEOUT`` seconds, 1,800 by default, or the
testbench's watchdog of 200,000 ``clk`` cycles) each fail it.

Mutants
=======

``make mutants`` applies each row of ``dv/mutants/table.tsv``, a one-line bug,
to a copy of the repository and runs the row's test against it, as the README
describes under Build and test. Rows m037 to m046 were drawn by
``scripts/draw_mutants.py`` from the lines of the ROM work, five in control and
five in datapath logic. The test that must kill each of them is
``collar_r32_unit`` for m037 to m040, ``march_unit`` for m041 to m045 and
``rom_pass`` for m046.

Not covered
===========

* A cluster of several ROMs. The reduced builds hold one ROM and no default
  build holds one, so a check bitmap with several collars, the ENABLE of one
  ROM collar leaving another's MISR alone and the readout's COLLAR field on a
  ROM cluster are not checked.
* A start refused for cause 2 (power-on repair not finished) together with
  another cause. ``run_err_priority`` combines causes 1, 3, 4 and 5.
* Any reset during a REPAIR_SEL read.
* A wrapper hold during the main pass or between sub-runs, and WS_CLAMP or
  WS_INTEST as the hold.
* A register read through WDR_REG that is still pending when a WRSTN of the
  same cluster arrives during the power-on load. On the reduced build the load
  ends before the read's first scan completes.
* Fuse programming of a full default build, and a record that ends past bit
  2,047.
* Isolation entry and exit under WS_CLAMP with a clamped enable of 1, and the
  isolation tests on the default build, whose memories beyond the first of
  each shape the testbench's backdoor does not reach.
* Random fault maps from a segment with used spares at the top level, and
  maps that the ordered analysis misses while exhaustive search repairs them.
  Both are checked at the unit level, where the BIRA target is measured.
