=============
Design review
=============

The plan of record was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through the plan and recomputed its budgets, which
gave DR-1 to DR-12. A second review of the plan added R-1 to R-6. Each later
change of the architecture was reviewed in the same way. The change to one fail
CAM per repairable cluster added DR-13 to DR-17. The bit-serial repair chain,
the second spare mapping and the area rules added DR-18 to DR-22. The ROM
clusters and the closure decisions added DR-23 to DR-27, and the in-field test
added DR-28 to DR-32.

Every finding of high or medium severity held for the plan and was fixed in the
specification or the design. DR-26 and DR-27 were worked through and found not
to be faults, and they stay in the table with the reason. No finding of the
review of the ROM clusters is specific to ROM BIST, although DR-24 applies to
the ROM collars too. That review confirmed the test-time bound of ROM read, that
the MISR polynomial is primitive and that the slot of the signature check follows
the last read, which ``rom_pass``, ``rom_model_selftest`` and ``collar_r32_unit``
check. The last column names the test or run that covers each finding.

Severity is high where the case corrupts data, loses a repair or hangs, and
medium where it misses a target or a feature.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Three single-cell fails in different words of one physical row never make
       the row must-repair when the test looks at one read, so a repairable map is
       called unrepairable.
     - high
     - A row is must-repair when its stored I/Os and the read's new I/Os together
       exceed C.
     - ``bira_unit`` (DR-1 maps), ``repair_row_cells``
   * - DR-2
     - A chain rotation needing the whole cluster isolated waits forever, or moves
       the repair ports of memories in functional use.
     - high
     - Per-segment bypass and clock-gated hold selected by the memory's isolation.
     - ``repair_func_traffic``, ``fuse_func_traffic``, and the chain's bound
       checker that a non-isolated memory's repair ports never change
   * - DR-3
     - A toggle handshake on the register WDR creates or loses requests when only
       one clock domain is reset.
     - high
     - Four-phase request and acknowledge idle at zero, the core accepts only after
       seeing the request low, the core's reset state reaches ``tck``.
     - ``reset_trst``, ``reset_wrstn``, ``reset_core``
   * - DR-4
     - A fuse record torn by ``rst_n`` decodes as a wrong repair or stops decoding.
     - high
     - Ascending blow order, commit bit blown last after verify, committed records
       only. Superseded in part by R-1.
     - ``fuse_torn_reset``
   * - DR-5
     - A spare-pass mapping looks like a fused spare, an abort leaves untested
       spares in service, supersede leaves a pending bit.
     - high
     - Test bit per spare, abort clears test mappings before isolation ends,
       supersede clears pending with valid.
     - ``repair_abort_spare``, ``repair_abort_verify``,
       ``fuse_two_insertions_reboot``
   * - DR-6
     - A run started right after reset sees fused spares as unused, and fuse
       programming rotates a chain under a run.
     - high
     - REPAIR_READY gates a start, runs and fuse programming exclude each other.
     - ``fuse_prog_refused``, ``reg_run``
   * - DR-7
     - Bit-level readout without a window can never read 96 of 128 bits.
     - medium
     - I/O select mask before the compare OR tree, 32-bit windows chosen by
       software, held read data after the stop.
     - ``bist_readout_s72``, ``bist_readout_t128``
   * - DR-8
     - The plan counted 10,000 to 13,000 um2 against the 7,081 um2 target.
     - high
     - Clock-gated register groups, one program store read port, a lagging counter
       copy, one transfer cell per port, one INTEST register per cluster.
     - ``make synth`` reports area per unit against the allowance table
   * - DR-9
     - A two-stage CAM update forwarding only one row loses entries on back-to-back
       fails to different rows.
     - high
     - Stage one only masks and extracts, stage two does match to write in one
       cycle. With one cell per cycle, stage one now registers the cell and its
       matches and forwards the entry that stage two writes.
     - ``bira_unit``, ``repair_column_fastrow``
   * - DR-10
     - Chained priority encoders over 128 I/Os take about 2.1 ns.
     - medium
     - Lowest and highest failing I/O in parallel, third found by an OR with both
       cleared. No longer needed, because the one-hot sub-runs give one I/O per
       fail.
     - ``make synth`` times the CAM stages
   * - DR-11
     - Admitting one memory per cycle per controller chains four adds.
     - medium
     - One admission per cycle for the block, candidate and weight registered a
       cycle ahead.
     - ``sched_random`` checks the budget bound. ``make synth`` times the
       admission path before placement
   * - DR-12
     - A test-time window that includes the spare pass and setup doubles the time.
     - medium
     - The window runs from the first read or write to done, setup commands come
       before it.
     - ``bist_test_time_a0`` to ``bist_test_time_a3``
   * - R-1
     - A record appended after a torn one starts on the torn record's commit bit,
       so the torn record decodes as committed and the new repair is lost.
     - high
     - COMMIT placed right after START. A started record without commit is
       skipped by its maximum length by both decoder and writer.
     - ``fuse_torn_reset``
   * - R-2
     - Fuse programming cannot read pending spares of memories already back in
       functional use without moving their repair ports.
     - high
     - Fuse programming isolates the memories whose segments it rotates.
     - ``fuse_func_traffic``
   * - R-3
     - A dead sense amplifier or word line in the main array condemns good spares
       in the spare pass.
     - high
     - Each spare records its failing crossing lines, BIRA rejects only
       assignments that leave such a cell uncovered.
     - ``repair_sa_wl``, ``repair_bad_spare_row``, ``bira_unit``
   * - R-4
     - A short ``rst_n`` pulse that ``tck`` does not sample leaves a register
       access hanging.
     - high
     - The core's reset state reaches ``tck`` through a flag set asynchronously
       by ``rst_n``.
     - ``reset_pulse`` (a short pulse between ``tck`` edges, and ``rst_n``
       while ``tck`` is stopped)
   * - R-5
     - WBR update values drive macro enables and clock gates straight from
       ``tck``, so Update-Transfer-Update under CLAMP gives runt clocks.
     - high
     - Each update bit passes a two-flop ``clk`` synchronizer before the enable
       multiplexer.
     - ``wrapper_hold`` (Update-Transfer-Update under CLAMP, enables change
       only on ``clk`` edges)
   * - R-6
     - Per-collar extraction and update logic of 32 fail CAMs exceeds the
       1,700 um2 allowance on its own.
     - high
     - CAM storage stays per collar, extraction and update are shared per
       cluster, failing memories are rerun one at a time to fill their CAMs.
       Superseded by DR-17.
     - ``make synth`` area of the fail CAMs against their allowance
   * - DR-13
     - Spares of one kind were taken as interchangeable. On S72, spare row 0
       has a failing crossing at I/O 7 and spare row 1 at I/O 9, row 300 is
       must-repair and I/Os 9 and 12 are must-repair columns. Only spare row 1
       on row 300 repairs the memory, so a search that takes spare row 0 first
       calls it unrepairable. A fail between a spare row and a spare column
       cannot be expressed as a crossing line.
     - high
     - The analysis also covers which physical spare takes which line, must
       lines included, and a fail between a spare row and a spare column is
       recorded as a forbidden pair.
     - ``bira_unit`` maps with crossing lines and forbidden pairs against the
       model's exhaustive search, and ``repair_dr13``
   * - DR-14
     - A batch fail that does not reproduce in the main pass leaves the CAM
       empty, the analysis covers nothing with nothing, the verify rerun passes
       and the memory is reported REPAIRED without a repair.
     - high
     - A memory whose main pass captures no fail cell ends FAIL with the
       not-reproduced flag.
     - ``repair_not_reproduced``
   * - DR-15
     - One-hot sub-runs on every I/O cost 145 runs per S72 and 257 per T128,
       about 2.9 s per S72 under March SS-R with 10 ms pauses.
     - medium
     - Group sub-runs of eight I/Os first, one-hot sub-runs only in failing
       groups. The specification gives the repair time as a formula.
     - the repair tests print their repair-phase cycles against the formula
   * - DR-16
     - A repair whose verify rerun fails, or that is aborted in the verify
       rerun, kept valid and pending spares that the next fuse programming
       made permanent.
     - medium
     - Analysis spares are written tentative and become pending only when the
       verify rerun passes. A failed verify or an abort restores the segment.
     - ``repair_abort_verify``
   * - DR-17
     - The per-cluster CAM departs from the requirements' per-collar fail CAM.
     - medium
     - Kept, because per-collar storage (about 4,400 bits) cannot fit the area
       target. The specification and the README state the departure. The CAM is
       sized so that every map repairable with the spares fits, and an overflow
       means unrepairable.
     - ``make synth`` total and per-unit area against the allowance table
   * - DR-18
     - To find pending spares, fuse programming rotates and so isolates every
       repairable memory's segment, about 88 cycles each with a bit-serial
       chain, and the users of memories that were never repaired lose writes
       and read zeros.
     - high
     - A pending flag per repairable memory outside the chain. Programming
       accesses and isolates only memories whose flag is set, raises
       ``test_active`` before their first shift, and the specification
       requires their users to be stopped. A memory isolated only by a wrapper
       hold is never in a rotation.
     - ``fuse_pending_only``, ``fuse_func_traffic``, ``fuse_hold_chain`` and
       ``repair_hold_chain``, with the chain's bound checker armed
   * - DR-19
     - A superseded spare is lost when the verify rerun fails or is aborted.
       The cleanup clears the new spare and nothing restores the old one, so a
       dead row returns to service and its PENDING bit is gone.
     - high
     - The supersede is tentative. The old spare keeps ADDRESS and PENDING
       under a superseded mark, a passing verify takes it out of service for
       good, and a failed verify or an abort writes the segment back as read.
     - ``repair_supersede_abort`` and ``repair_supersede_verify_fail``, each
       followed by fuse programming and a reboot
   * - DR-20
     - A second mapping that moves only the spare columns still hides a spare
       column's cell at a row that a test-mapped spare row serves, so a bad
       cell goes into service and the verify rerun fails on a repairable map.
     - high
     - The second mapping moves every test-mapped spare row to another row and
       every test-mapped spare column to another I/O, over the groups that hold
       a test-mapped spare column's I/O in either mapping.
     - ``repair_second_row``, ``repair_second_column`` and
       ``repair_second_random``
   * - DR-21
     - The allowance table could not meet the target. Collars and SECDED pairs
       had 3,400 um2 against 3,561 measured by ``make synth``, and the chain's
       flops alone need about 400 um2.
     - medium
     - The table was rebuilt from the measured split for the run that keeps the
       hierarchy, with room for what flattening adds. xp cells count only once
       a route with them is clean.
     - ``make synth`` total and rows against the table, and the ``make pnr``
       DRC count with the cell list used
   * - DR-22
     - The repair-time constant of 256 cycles cannot hold bit-serial rotations
       of about 88 cycles each, five or more per repaired memory.
     - medium
     - The repair-time bound gains ``6*(2*L + 8)`` cycles per repaired memory
       for its chain accesses.
     - every repair test prints each repaired memory's cycles against the bound
       and fails above it
   * - DR-23
     - A wrapper hold kept across a core reset let the first functional access
       through in Lean. The clk-side hold copies restarted at no hold while
       ``func_rst_n`` followed the core reset, so a read in the first cycle was
       accepted with ``test_active`` low and a run start was accepted.
     - high
     - Lean's ``func_rst_n`` and REPAIR_READY rise three cycles after the core
       reset, once the registered hold copies carry the wrapper's state. Full
       already waits for the power-on load.
     - ``hold_reset_safe``, ``hold_reset_clamp``, ``hold_reset_intest`` and
       their ``lean_`` twins
   * - DR-24
     - A functional read accepted at the isolating edge returned 0, and with
       INTEST its data also passed a decoder already switched to the stimulus.
     - high
     - Requests drop at the isolating edge and the outputs hold 0 from the next
       edge. Each S72 collar registers its own INTEST enable, set only under the
       output hold and cleared a cycle before it ends, with one false path from
       that flop to its own outputs and a bound assertion at every edge.
     - ``iso_entry_run``, ``iso_entry_safe``, ``iso_entry_clamp``,
       ``iso_entry_intest``, ``iso_entry_fuse``, ``iso_intest_exit`` and the
       ``lean_`` twins, and for the ROM collar ``rom_iso_func_reads``, its
       ``lean_`` twin and ``collar_r32_unit``
   * - DR-25
     - Area was judged on the unbuffered netlist while timing was read on the
       buffered one.
     - high
     - ``make synth`` buffers the flattened netlist with ``repair_design``,
       times it and judges the area on it, printing the unbuffered area beside.
     - ``make synth``
   * - DR-26
     - The WBR cells were said to switch the macro enables on a ``tck`` edge
       before the collar isolates.
     - checked, not a fault
     - The update bits pass clk synchronizers, and the registered hold copies
       keep the ports, the request drop and ``test_active`` on one clk edge.
     - ``wrapper_hold``, ``wsp_control_priority`` and the DR-24 tests under
       each hold
   * - DR-27
     - A torn fuse record was said to swallow the next insertion's record.
     - checked, not a fault
     - COMMIT follows START, a torn record is skipped as 45 bits and counted so
       when the append point is found.
     - ``fuse_torn_reset``, ``reset_prog_rst``, ``fuse_torn_mask_reboot``
   * - DR-28
     - A wrapper hold or a core reset in the test pass of an in-field test hands
       back a memory whose words up to the current address are inverted, and
       the fall of ``ift_req`` told the system that the memory was restored.
     - high
     - A hold in the test pass ends the test LOST, keeps the memory isolated
       and ``ift_req`` high until LOSS_ACK. A hold in the prediction pass, the
       last element or a ROM test ends ABORTED and releases at once. A fall of
       ``ift_req`` under ``rst_n`` does not mean restored.
     - ``ift_hold_s72``, ``ift_hold_t128``, ``ift_hold_s32``, ``ift_hold_r32``
       (WS_SAFE, WS_CLAMP and, on S72, WS_INTEST in elements 2, 6 and 9),
       ``ift_reset_s72``, ``ift_reset_s32``, ``ift_reset_r32``, and the hold
       cases of ``ift_cases_s72`` and ``ift_cases_t128``
   * - DR-29
     - A grant that falls one cycle after it was sampled was read by the system
       as the memory being its own again, while the collar still dropped its
       writes.
     - medium
     - The memory stays idle from the rise of the grant until ``ift_req``
       falls, whatever the grant does. Preemption latency is measured to that
       fall, and a bound checker in the testbench flags any functional request
       in the window.
     - ``ift_preempt_s72``, ``ift_preempt_t128``, ``ift_preempt_s32``,
       ``ift_preempt_r32`` (one cycle after the grant and in every element,
       latency against ``4W + 32``), ``ift_checker``
   * - DR-30
     - A tick could meet a run start or a fuse programming request in the same
       cycle, both sides seeing the other idle, so a controller or a repair
       chain had two owners.
     - medium
     - Run starts, FUSE_CTRL and REPAIR_SEL writes and pending in-field
       requests are arbitrated in one place in one cycle, and the software
       request wins.
     - ``ift_tick_start``, ``ift_tick_fuse``, ``ift_refused``
   * - DR-31
     - The handshake ports of a build without in-field test were 48 constant
       outputs and 48 ignored inputs.
     - low
     - ``ift_req`` and ``ift_gnt`` are sized by ``INFIELD`` and keep one bit
       when it is 0.
     - ``make lint``, ``make elab``, ``make gls`` on the default builds
   * - DR-32
     - With two bits per read on one fail line, every read of a transparent
       test needed a free slot after it, so 14 ops per address took 20W cycles.
     - low
     - In a build with ``INFIELD`` at 1 every SRAM collar has a second return
       line with the same delay, both bits return in the read's slot, and the
       prediction pass reads back to back. The target is ``14W + 8*11``.
     - ``ift_pass`` (test time on every SRAM shape), ``march_unit`` (in-field
       lanes), ``collar_infield_unit``
