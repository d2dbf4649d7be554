// Holds and aborts at the end of a run

// Sweep window around the last read
localparam integer DRAIN_BEFORE = 8;
localparam integer DRAIN_AFTER = 6;
localparam integer DRAIN_HOLD_CYCLES = 24;

// Earliest Lean calibration launch. The WDR_REG write of START returns about
// 450 cycles after test_active rises, later than a third of a short S32 run.
localparam integer DRAIN_LEAN_CALIBRATION = 600;

// Stuck-at-0 cell read as 1 by the last read of the run alone. In the model's
// MATS+ stream (fast row, solid background) on every SRAM shape, address 0 is
// read as 0 by the rising element and as 1 only by the final read of the
// falling element, whichever bit is stuck.
localparam [MAX_AW-1:0] DRAIN_FAULT_ADDRESS = 0;
localparam integer DRAIN_FAULT_ELEMENT = 2;
localparam integer DRAIN_FAULT_OP = 0;

function automatic integer drain_fault_bit(input integer shape);
  case (shape)
    SHAPE_S72: drain_fault_bit = 37;
    SHAPE_S32: drain_fault_bit = 13;
    default: drain_fault_bit = 77;
  endcase
endfunction

// A failing ROM check is logged as element 2, op 0, address 0
localparam integer DRAIN_ROM_CHECK_ELEMENT = 2;

// Ways of ending the run early
localparam integer DRAIN_SAFE_TAP = 0;
localparam integer DRAIN_SAFE_WSP = 1;
localparam integer DRAIN_CLAMP_TAP = 2;
localparam integer DRAIN_CLAMP_WSP = 3;
localparam integer DRAIN_INTEST_TAP = 4;
localparam integer DRAIN_INTEST_WSP = 5;
localparam integer DRAIN_ABORT = 6;
localparam integer DRAIN_KINDS = 7;

bit drain_rom = 1'b0;
integer drain_shape = SHAPE_T128;
integer drain_cluster;
integer drain_memory;
integer drain_stages;
string drain_fault_file;
integer drain_rom_case;

// Cycle of the last op issue, counted from the last read issue
longint drain_final;

// Cycles from a hold's update edge, or from an abort's offset, to the cycle in
// which the controller sees the stop
longint drain_seen_delay;

// Lean reaches its registers through WDR_REG of another cluster's WSP
integer drain_register_cluster;

// Event cycles seen at the clk edge
bit drain_armed;
longint drain_ops[$];
bit drain_reference_op[longint];
longint drain_last_read;
longint drain_last_op;
longint drain_active;
longint drain_done;
longint drain_update;
time drain_update_mark;

// Read and write enables of the swept SRAM at its macro port
function automatic bit drain_port_read();
  integer k;
  k = mem_local(drain_memory);
  case (drain_shape)
    SHAPE_S72: drain_port_read = m72_me[k] === 1'b1 && m72_we[k] === 1'b0;
    SHAPE_S32: drain_port_read = m32_me[k] === 1'b1 && m32_we[k] === 1'b0;
    default: drain_port_read = m128_re[k] === 1'b1;
  endcase
endfunction

function automatic bit drain_port_write();
  integer k;
  k = mem_local(drain_memory);
  case (drain_shape)
    SHAPE_S72: drain_port_write = m72_me[k] === 1'b1 && m72_we[k] === 1'b1;
    SHAPE_S32: drain_port_write = m32_me[k] === 1'b1 && m32_we[k] === 1'b1;
    default: drain_port_write = m128_we[k] === 1'b1;
  endcase
endfunction

always @(posedge clk) begin : drain_watch
  if (drain_armed && !drain_rom) begin
    if (drain_port_read() && test_active[drain_memory] === 1'b1) drain_last_read = cycle;
    if ((drain_port_read() || drain_port_write()) && test_active[drain_memory] === 1'b1) drain_last_op = cycle;
  end
  if (drain_armed) begin
    if (mr32_me[mem_local(drain_memory)] === 1'b1 && test_active[drain_memory] === 1'b1 && drain_rom) begin
      drain_last_read = cycle;
      drain_last_op = cycle;
    end
    if (drain_last_op == cycle) drain_ops.push_back(cycle);
    if (drain_active < 0 && test_active[drain_memory] === 1'b1) drain_active = cycle;
    if (drain_done < 0 && irq === 1'b1) drain_done = cycle;
    if (drain_update < 0 && update_time != drain_update_mark) drain_update = cycle;
  end
end

// tck of the Lean form. Every register access and hold scan of Lean runs on tck,
// so the low phase of one tck cycle is stretched by whole clk periods to move the
// scans against clk. The specification allows tck to stop at any time.
bit drain_tck_own = 1'b0;
integer drain_tck_stretch = 0;

initial begin : drain_tck_generator
  wait (drain_tck_own);
  forever begin
    #(TCK_HALF + drain_tck_stretch * CLK_PERIOD);
    drain_tck_stretch = 0;
    openocd_tck = 1'b1;
    #(TCK_HALF);
    openocd_tck = 1'b0;
  end
end

// Take tck over at a falling edge, keeping its phase
task automatic drain_tck_take();
  @(negedge tck);
  openocd_tck = 1'b0;
  openocd_mode = 1'b1;
  drain_tck_own = 1'b1;
endtask

// Return at the rising tck edge that falls in clk cycle `target`
task automatic drain_tck_align(input longint target);
  longint ahead;
  @(posedge tck);
  ahead = target - cycle;
  if (ahead < 9) begin
    fail($sformatf("launch at cycle %0d is closer than one tck period to cycle %0d", target, cycle));
    return;
  end
  drain_tck_stretch = ahead % 9;
  repeat (ahead / 9) @(posedge tck);
  if (cycle != target) fail($sformatf("tck edge in cycle %0d, aimed at %0d", cycle, target));
endtask

function automatic string drain_kind_name(input integer kind);
  case (kind)
    DRAIN_SAFE_TAP: drain_kind_name = "WS_SAFE over the TAP";
    DRAIN_SAFE_WSP: drain_kind_name = "WS_SAFE over the WSP";
    DRAIN_CLAMP_TAP: drain_kind_name = "WS_CLAMP over the TAP";
    DRAIN_CLAMP_WSP: drain_kind_name = "WS_CLAMP over the WSP";
    DRAIN_INTEST_TAP: drain_kind_name = "WS_INTEST over the TAP";
    DRAIN_INTEST_WSP: drain_kind_name = "WS_INTEST over the WSP";
    default: drain_kind_name = "RUN_CTRL.ABORT";
  endcase
endfunction

function automatic string drain_kind_key(input integer kind);
  case (kind)
    DRAIN_SAFE_TAP: drain_kind_key = "safe_tap";
    DRAIN_SAFE_WSP: drain_kind_key = "safe_wsp";
    DRAIN_CLAMP_TAP: drain_kind_key = "clamp_tap";
    DRAIN_CLAMP_WSP: drain_kind_key = "clamp_wsp";
    DRAIN_INTEST_TAP: drain_kind_key = "intest_tap";
    DRAIN_INTEST_WSP: drain_kind_key = "intest_wsp";
    default: drain_kind_key = "abort";
  endcase
endfunction

function automatic [WIR_W-1:0] drain_instruction(input integer kind);
  case (kind)
    DRAIN_SAFE_TAP, DRAIN_SAFE_WSP: drain_instruction = WIR_SAFE;
    DRAIN_CLAMP_TAP, DRAIN_CLAMP_WSP: drain_instruction = WIR_CLAMP;
    default: drain_instruction = WIR_INTEST;
  endcase
endfunction

function automatic string drain_result_name(input [3:0] result);
  case (result)
    RES_PASS: drain_result_name = "PASS";
    RES_FAIL: drain_result_name = "FAIL";
    RES_ABORTED: drain_result_name = "ABORTED";
    default: drain_result_name = $sformatf("code %0d", result);
  endcase
endfunction

// Write the WIR of the run's cluster through the TAP or its WSP
task automatic drain_wir(input integer kind, input [WIR_W-1:0] instruction);
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  logic [MAX_CLUSTERS*WIR_W-1:0] captured_tap;
  logic [WIR_W-1:0] captured;
  if (kind == DRAIN_SAFE_TAP || kind == DRAIN_CLAMP_TAP || kind == DRAIN_INTEST_TAP) begin
    wir = '0;
    wir[drain_cluster*WIR_W+:WIR_W] = instruction;
    tap_wir(1 << drain_cluster, wir, captured_tap);
  end else begin
    wsp_wir(drain_cluster, instruction, captured);
  end
endtask

// Pick the memory of the swept shape, or the ROM, with the deepest spine
task automatic drain_choose();
  integer c;
  integer g;
  integer shape;
  integer members;
  shape = drain_rom ? SHAPE_R32 : drain_shape;
  drain_cluster = -1;
  for (c = 0; c < NC; c = c + 1)
    if (wm_cl_shape(CL_SHAPE, c) == shape && (drain_cluster < 0 || cluster_stages(c) > drain_stages)) begin
      drain_cluster = c;
      drain_stages = cluster_stages(c);
    end
  if (drain_cluster < 0) begin
    fail($sformatf("build has no %s cluster", shape_name(shape)));
    finish_test();
  end
  drain_memory = wm_cl_first(CL_MEMS, drain_cluster);

  // The expected results take the memory's own stage count as L
  members = 0;
  for (g = 0; g < NM; g = g + 1) if (mem_cluster(g) == drain_cluster) members = members + 1;
  if (members != 1) begin
    fail($sformatf("cluster %0d has %0d memories, the sweep needs one", drain_cluster, members));
    finish_test();
  end
endtask

// Write the fault line where the memory model can read it
task automatic drain_write_fault_file(input string key);
  integer fd;
  drain_fault_file = $sformatf("build/hold_sweep_end_%s_%s_%s.txt", LEAN ? "lean" : "full",
                               shape_name(drain_shape), key);
  fd = $fopen(drain_fault_file, "w");
  if (fd == 0) begin
    fail($sformatf("cannot write the fault file %s", drain_fault_file));
    finish_test();
  end
  $fdisplay(fd, "fault %0d SAF %0h %0d 0 0 0 0 0", drain_memory, DRAIN_FAULT_ADDRESS, drain_fault_bit(drain_shape));
  $fclose(fd);
endtask

// Reset, inject or clear the fault and set up MATS+, or ROM read, on the one memory
task automatic drain_prepare(input bit faulty, input bit tap);
  logic [MAX_CLUSTERS-1:0] captured;
  logic [31:0] word;
  logic [5:0] algorithm;
  reset_all();
  algorithm = drain_rom ? ALGO_ROM_READ : ALGO_MATS_PLUS;
  if (drain_rom) rom_set_fault(faulty ? rom_case_line(drain_rom_case) : "");
  else if (faulty) mem_load_faults(drain_memory, drain_fault_file);
  else mem_clear_all_faults();

  // Over WDR_REG an access takes about 100 tck cycles, so write only CFG and the
  // registers that differ from their reset values
  if (LEAN) begin
    wsp_regacc_select(drain_register_cluster);
    word = '0;
    word[CFG_ALGO_LSB+:ALGO_W] = algorithm;
    word[CFG_ORDER_LSB+:2] = ORDER_FAST_ROW;
    word[CFG_BG_LSB+:2] = BG_SOLID;
    bist_write(controller_register(drain_cluster, CREG_CFG), word);
    bist_write(REG_RUN_SEL0 + drain_memory / 32, 32'd1 << (drain_memory % 32));
  end else begin
    bist_set_controller(drain_cluster, algorithm, ORDER_FAST_ROW, BG_SOLID);
    bist_select(64'd1 << drain_memory);
  end
  bist_write(REG_IRQ_ENABLE, 32'd1 << (IRQ_DONE_LSB + drain_cluster));
  if (tap) tap_segsel(1 << drain_cluster, captured);
endtask

task automatic drain_arm();
  drain_last_read = -1;
  drain_last_op = -1;
  drain_active = -1;
  drain_done = -1;
  drain_update = -1;
  drain_update_mark = update_time;
  drain_ops.delete();
  drain_armed = 1'b1;
endtask

// Start Lean with one WDR_REG write of RUN_CTRL.START. The start cycle is the rise
// of the memory's test_active, which the write's own delay does not move.
task automatic drain_lean_start(output longint start_cycle);
  logic [31:0] data;
  bit error;
  drain_arm();
  bist_access(1'b1, REG_RUN_CTRL, 32'h1, data, error);
  if (error) fail("start refused");
  start_cycle = drain_active;
  if (drain_active < 0) fail("test_active did not rise by the end of the start write");
endtask

// Start p clk cycles after a tck edge, so the hold scans can land on any cycle
task automatic drain_start(input integer phase, output time anchor, output longint start_cycle);
  @(posedge tck);
  anchor = $time;
  @(posedge clk);
  clk_wait(phase);
  drain_arm();
  bist_start();
  start_cycle = cycle;
endtask

task automatic drain_finish(output [3:0] result);
  logic [31:0] data;
  bist_wait_idle(20000);
  drain_armed = 1'b0;
  bist_read(REG_RESULT0 + drain_memory / 8, data);
  result = result_of(data, drain_memory);
endtask

// First reference op that this run did not carry, -1 for none. The op before it
// must have been carried, so that a gap between elements cannot pass for a drop.
function automatic longint drain_first_dropped(input longint start_cycle);
  bit carried[longint];
  longint r;
  foreach (drain_ops[i]) carried[drain_ops[i]-start_cycle] = 1'b1;
  if (drain_reference_op.first(r) == 0) return -1;
  do begin
    if (!carried.exists(r)) begin
      if (drain_reference_op.exists(r - 1) && carried.exists(r - 1)) return start_cycle + r;
      return -1;
    end
  end while (drain_reference_op.next(r) != 0);
  return -1;
endfunction

// Run without an early end
task automatic drain_reference(input bit faulty, output longint issue_delay, output longint done_delay);
  logic [31:0] data;
  logic [31:0] word;
  logic [3:0] result;
  time anchor;
  longint start_cycle;
  drain_prepare(faulty, 1'b0);
  if (drain_rom && faulty) rom_confirm_fault(drain_rom_case);
  if (LEAN) drain_lean_start(start_cycle);
  else drain_start(0, anchor, start_cycle);
  drain_finish(result);
  issue_delay = drain_last_read - drain_stages - start_cycle;
  done_delay = drain_done - drain_last_read + drain_stages;
  note($sformatf("%s memory without a hold: %s, last read issued %0d cycles after the start, DONE %0d cycles after it",
                 faulty ? "faulty" : "good", drain_result_name(result), issue_delay, done_delay));
  check_eq($sformatf("result of the %s memory without a hold", faulty ? "faulty" : "good"), result,
           faulty ? RES_FAIL : RES_PASS);
  if (drain_last_read < 0 || drain_done < 0) fail("no test read or no DONE seen in the reference run");

  // Keep the op trace, and on SRAM the last op, which may follow the last read
  if (!faulty) begin
    drain_reference_op.delete();
    foreach (drain_ops[i]) drain_reference_op[drain_ops[i]-start_cycle] = 1'b1;
    drain_final = drain_rom ? 1 : drain_last_op - drain_last_read;
    note($sformatf("%0d test ops at the macro port, the last op%s issued at offset %0d", drain_ops.size(),
                   iso_either(drain_rom, " (the SIGCHECK)", ""), drain_final));
  end

  // Check that the last read alone finds the fault, or on a ROM the check
  if (faulty) begin
    bist_read(controller_register(drain_cluster, CREG_DIAG_STATUS), data);
    check_eq("DIAG_STATUS.COUNT of the reference run", data[DSTAT_COUNT_LSB+:3], 3'd1);
    bist_read(controller_register(drain_cluster, CREG_DIAG_HEAD), data);
    word = '0;
    word[DIAG_VALID_BIT] = 1'b1;
    if (drain_rom) word[DIAG_ELEM_LSB+:5] = DRAIN_ROM_CHECK_ELEMENT;
    else begin
      word[DIAG_ADDR_LSB+:11] = DRAIN_FAULT_ADDRESS;
      word[DIAG_ELEM_LSB+:5] = DRAIN_FAULT_ELEMENT;
      word[DIAG_OP_LSB+:3] = DRAIN_FAULT_OP;
    end
    check_eq("DIAG_HEAD of the reference run", data, word);
  end
endtask

// Cycle in which the controller saw the stop, from the first op the run dropped.
// A hold takes effect at the collar one cycle after the controller sees it, and
// an abort stops the op after the one in the issue register.
function automatic longint drain_seen_from_drop(input integer kind, input longint dropped, input longint last_read_issue);
  if (kind == DRAIN_ABORT) return dropped - drain_stages - 1 - last_read_issue;
  return dropped - 1 - last_read_issue;
endfunction

// Check the seen cycle against the drop where the run shows one
task automatic drain_check_seen(input integer kind, input longint seen, input longint start_cycle, input longint issue_delay);
  longint dropped;
  longint from_drop;
  dropped = drain_first_dropped(start_cycle);
  if (dropped < 0) return;
  from_drop = drain_seen_from_drop(kind, dropped, start_cycle + issue_delay);
  if (from_drop != seen)
    fail($sformatf("%s: first op dropped at the macro port in cycle %0d, so seen in cycle %0d, the calibration gives %0d",
                   drain_kind_name(kind), dropped - start_cycle - issue_delay, from_drop, seen));
endtask

// One run ended by a hold whose update edge is tck edge `edges` after the anchor
task automatic drain_hold_run(input integer kind, input bit faulty, input integer phase, input integer edges,
                              input longint issue_delay, output longint offset, output longint start_cycle,
                              output [3:0] result);
  time anchor;
  time launch;
  bit tap;
  tap = kind == DRAIN_SAFE_TAP || kind == DRAIN_CLAMP_TAP || kind == DRAIN_INTEST_TAP;
  drain_prepare(faulty, tap);
  drain_start(phase, anchor, start_cycle);

  // Launch the scan on the chosen tck edge
  launch = anchor + edges * TCK_PERIOD - TCK_HALF;
  if (launch <= $time) fail($sformatf("hold scan launch at tck edge %0d is already past", edges));
  else #(launch - $time);
  @(posedge tck);
  drain_wir(kind, drain_instruction(kind));
  clk_wait(DRAIN_HOLD_CYCLES);
  drain_wir(kind, WIR_BYPASS);
  offset = drain_update - (start_cycle + issue_delay);
  drain_finish(result);
endtask

// One run ended by a RUN_CTRL.ABORT write launched at a given cycle after the start
task automatic drain_abort_run(input bit faulty, input longint launch_delay, input longint issue_delay,
                               output longint offset, output longint start_cycle, output [3:0] result);
  time anchor;
  drain_prepare(faulty, 1'b0);
  drain_start(0, anchor, start_cycle);
  while (cycle < start_cycle + launch_delay) @(posedge clk);
  bist_write(REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + drain_cluster));
  offset = cycle - (start_cycle + issue_delay);
  drain_finish(result);
endtask

// One Lean run ended by a hold or an abort scan launched at a rising tck edge
// `launch_delay` cycles after the start. It returns the cycle of the update edge
// and the cycle after the last test op issued, both counted from the launch.
task automatic drain_lean_run(input integer kind, input bit faulty, input longint launch_delay,
                              output longint update_delay, output longint stop_delay, output longint start_cycle,
                              output [3:0] result);
  logic [31:0] data;
  longint launch;
  bit error;
  bit tap;
  tap = kind == DRAIN_SAFE_TAP || kind == DRAIN_CLAMP_TAP || kind == DRAIN_INTEST_TAP;
  drain_prepare(faulty, tap);
  drain_lean_start(start_cycle);

  // Launch on the aimed tck edge
  drain_tck_align(start_cycle + launch_delay);
  launch = cycle;
  drain_update = -1;
  drain_update_mark = update_time;
  if (kind == DRAIN_ABORT) begin
    bist_access(1'b1, REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + drain_cluster), data, error);
    if (error) fail("abort write answered with ERROR");
  end else begin
    drain_wir(kind, drain_instruction(kind));
    clk_wait(DRAIN_HOLD_CYCLES);
    drain_wir(kind, WIR_BYPASS);
  end
  drain_finish(result);
  if (drain_update < 0) fail("no update edge seen after the launch");
  update_delay = drain_update - launch;
  stop_delay = drain_last_op - drain_stages + 1 - launch;
endtask

// Take the delay from a hold's update edge, or an abort's offset, to the cycle
// in which the controller sees it, from the op the calibration run dropped
task automatic drain_calibrate_seen(input integer kind, input longint start_cycle, input longint issue_delay,
                                    input longint offset);
  longint dropped;
  dropped = drain_first_dropped(start_cycle);
  if (dropped < 0) begin
    fail($sformatf("%s: the calibration run dropped no op inside an element", drain_kind_name(kind)));
    drain_seen_delay = 0;
    return;
  end
  drain_seen_delay = drain_seen_from_drop(kind, dropped, start_cycle + issue_delay) - offset;
  note($sformatf("%s: seen by the controller %0d cycles after %s", drain_kind_name(kind), drain_seen_delay,
                 iso_either(kind == DRAIN_ABORT, "the offset", "the update edge")));

  // A hold takes effect at the collars three to four cycles after its update edge
  if (kind != DRAIN_ABORT && (drain_seen_delay < 2 || drain_seen_delay > 3))
    fail($sformatf("%s took effect at the collar %0d cycles after the update edge, expected 3 or 4", drain_kind_name(kind),
                   drain_seen_delay + 1));
endtask

// Lean sweep. A hold's offset is that of its update edge, as in Full. An
// abort's offset is the first cycle in which the engine issues no op, counted
// from the last read issue, and is extrapolated past the end of the run from
// the calibration. From offset 1 on the last read was issued and drains.
task automatic drain_lean_sweep(input integer kind, input longint issue_delay, input longint done_delay);
  longint target;
  longint launch_delay;
  longint update_delay;
  longint update_again;
  longint stop_delay;
  longint stop_again;
  longint stop_offset;
  longint start_cycle;
  longint offset;
  longint measured;
  longint unused;
  longint good_start;
  longint calibration;
  logic [3:0] faulty_result;
  logic [3:0] good_result;

  // Calibrate the scan's delay twice in the first half of the run
  note($sformatf("%s: calibration", drain_kind_name(kind)));
  calibration = issue_delay / 3 < DRAIN_LEAN_CALIBRATION ? DRAIN_LEAN_CALIBRATION : issue_delay / 3;
  drain_lean_run(kind, 1'b0, calibration, update_delay, stop_delay, start_cycle, good_result);
  check_eq($sformatf("%s in mid-run on the good memory", drain_kind_name(kind)), good_result, RES_ABORTED);
  stop_offset = stop_delay - update_delay;
  drain_calibrate_seen(kind, start_cycle, issue_delay,
                       calibration + (kind == DRAIN_ABORT ? stop_delay : update_delay) - issue_delay);
  drain_lean_run(kind, 1'b0, calibration + 5, update_again, stop_again, start_cycle, good_result);
  check_eq($sformatf("%s in mid-run on the good memory", drain_kind_name(kind)), good_result, RES_ABORTED);
  note($sformatf("%s: update edge %0d cycles after the launch", drain_kind_name(kind), update_delay));
  if (kind == DRAIN_ABORT) note($sformatf("abort: first cycle without an op %0d cycles after the update", stop_offset));
  if (update_again != update_delay) fail($sformatf("update delay %0d, then %0d", update_delay, update_again));
  if (kind == DRAIN_ABORT && stop_again - update_again != stop_offset)
    fail($sformatf("abort took effect %0d cycles after the update, then %0d", stop_offset, stop_again - update_again));

  // Sweep from before the last read to past the end of the run
  for (target = -DRAIN_BEFORE; target <= done_delay + DRAIN_AFTER; target = target + 1) begin
    launch_delay = issue_delay + target - update_delay - (kind == DRAIN_ABORT ? stop_offset : 0);
    drain_lean_run(kind, 1'b1, launch_delay, measured, unused, start_cycle, faulty_result);
    offset = launch_delay + measured - issue_delay + (kind == DRAIN_ABORT ? stop_offset : 0);
    drain_check_seen(kind, offset + drain_seen_delay, start_cycle, issue_delay);
    drain_lean_run(kind, 1'b0, launch_delay, measured, unused, good_start, good_result);
    measured = launch_delay + measured - issue_delay + (kind == DRAIN_ABORT ? stop_offset : 0);
    drain_check_seen(kind, measured + drain_seen_delay, good_start, issue_delay);
    note($sformatf("%s at offset %0d: faulty %s, good %s", drain_kind_name(kind), offset,
                   drain_result_name(faulty_result), drain_result_name(good_result)));
    if (offset != target || measured != target)
      fail($sformatf("%s: offset %0d aimed at, %0d and %0d reached", drain_kind_name(kind), target, offset, measured));
    drain_judge(kind, offset, offset + drain_seen_delay, faulty_result, good_result);
  end
endtask

// Results the specification gives for a stop seen in cycle `seen`, counted from
// the last read issue. Before drain_final + L the batch ends early, and only
// an SRAM read that reached its collar, or that an abort let issue, can fail it.
task automatic drain_judge(input integer kind, input longint offset, input longint seen, input [3:0] faulty_result,
                           input [3:0] good_result);
  logic [3:0] faulty_expected;
  logic [3:0] good_expected;
  bit complete;
  bit compared;
  complete = seen >= drain_final + drain_stages;
  if (drain_rom) compared = 1'b0;
  else if (kind == DRAIN_ABORT) compared = seen >= 0;
  else compared = seen >= drain_stages;
  faulty_expected = complete || compared ? RES_FAIL : RES_ABORTED;
  good_expected = complete ? RES_PASS : RES_ABORTED;
  if (faulty_result != faulty_expected || good_result != good_expected)
    fail($sformatf("%s at offset %0d, seen in cycle %0d: faulty %s ends %s, good %s, expected %s and %s",
                   drain_kind_name(kind), offset, seen, iso_either(drain_rom, "ROM", "memory"),
                   drain_result_name(faulty_result), drain_result_name(good_result), drain_result_name(faulty_expected),
                   drain_result_name(good_expected)));
endtask

// Sweep one way of ending the run across the window
task automatic drain_sweep(input integer kind, input longint issue_delay, input longint done_delay);
  longint offset;
  longint target;
  longint base;
  longint measured;
  longint launch_delay;
  longint start_cycle;
  longint good_start;
  integer edges;
  integer phase;
  logic [3:0] faulty_result;
  logic [3:0] good_result;

  // Calibrate the path delay with a stop inside the first third of the run
  note($sformatf("%s: calibration", drain_kind_name(kind)));
  if (kind == DRAIN_ABORT) begin
    launch_delay = issue_delay / 3;
    drain_abort_run(1'b0, launch_delay, issue_delay, measured, start_cycle, good_result);
    base = measured + issue_delay - launch_delay;
  end else begin
    edges = issue_delay / 27;
    drain_hold_run(kind, 1'b0, 0, edges, issue_delay, measured, start_cycle, good_result);
    base = measured - 9 * edges;
  end
  check_eq($sformatf("%s in mid-run on the good memory", drain_kind_name(kind)), good_result, RES_ABORTED);
  drain_calibrate_seen(kind, start_cycle, issue_delay, measured);

  // Sweep from before the last read to past the end of the run
  for (target = -DRAIN_BEFORE; target <= done_delay + DRAIN_AFTER; target = target + 1) begin
    if (kind == DRAIN_ABORT) begin
      launch_delay = issue_delay + target - base;
      drain_abort_run(1'b1, launch_delay, issue_delay, offset, start_cycle, faulty_result);
      drain_check_seen(kind, offset + drain_seen_delay, start_cycle, issue_delay);
      drain_abort_run(1'b0, launch_delay, issue_delay, measured, good_start, good_result);
    end else begin
      edges = (target - base + 8) / 9;
      phase = 9 * edges - (target - base);
      drain_hold_run(kind, 1'b1, phase, edges, issue_delay, offset, start_cycle, faulty_result);
      drain_check_seen(kind, offset + drain_seen_delay, start_cycle, issue_delay);
      drain_hold_run(kind, 1'b0, phase, edges, issue_delay, measured, good_start, good_result);
    end
    drain_check_seen(kind, measured + drain_seen_delay, good_start, issue_delay);
    note($sformatf("%s at offset %0d: faulty %s, good %s", drain_kind_name(kind), offset,
                   drain_result_name(faulty_result), drain_result_name(good_result)));
    if (offset != target || measured != target)
      fail($sformatf("%s: offset %0d aimed at, %0d and %0d reached", drain_kind_name(kind), target, offset, measured));
    drain_judge(kind, offset, offset + drain_seen_delay, faulty_result, good_result);
  end
endtask

task automatic test_hold_sweep_end();
  longint issue_delay;
  longint done_delay;
  longint good_issue;
  longint good_done;
  string kind_name;
  string shape_key;
  integer kind;
  integer first;
  integer last;

  drain_armed = 1'b0;

  // Take the SRAM shape to sweep, T128 unless named
  if (!drain_rom && $value$plusargs("SHAPE=%s", shape_key)) begin
    case (shape_key)
      "s72": drain_shape = SHAPE_S72;
      "t128": drain_shape = SHAPE_T128;
      "s32": drain_shape = SHAPE_S32;
      default: begin
        fail($sformatf("unknown SHAPE '%s'", shape_key));
        finish_test();
      end
    endcase
  end
  drain_choose();
  drain_register_cluster = drain_cluster == 0 ? 1 : 0;
  if (LEAN) begin
    bist_path = PATH_WSP;
    bist_path_cluster = drain_register_cluster;
    note($sformatf("registers through WDR_REG of cluster %0d over its WSP", drain_register_cluster));
    drain_tck_take();
  end

  // Take the faulty ROM from the model
  if (drain_rom) begin
    rom_load_expected();
    drain_rom_case = rom_failing_case("cell");
    if (drain_rom_case < 0) begin
      fail("the model lists no failing cell case");
      finish_test();
    end
    note($sformatf("ROM %0d, cluster %0d, %0d spine stages, faulty ROM with %s", drain_memory, drain_cluster, drain_stages,
                   rom_case_text(drain_rom_case)));
  end else
    note($sformatf("%s memory %0d, cluster %0d, %0d spine stages, stuck-at-0 at address 0x%0h bit %0d",
                   shape_name(drain_shape), drain_memory, drain_cluster, drain_stages, DRAIN_FAULT_ADDRESS,
                   drain_fault_bit(drain_shape)));

  // Choose the ways to sweep
  first = 0;
  last = DRAIN_KINDS - 1;
  if ($value$plusargs("HOLD=%s", kind_name)) begin
    first = -1;
    for (kind = 0; kind < DRAIN_KINDS; kind = kind + 1) if (kind_name == drain_kind_key(kind)) first = kind;
    if (first < 0) begin
      fail($sformatf("unknown HOLD '%s'", kind_name));
      finish_test();
    end
    last = first;
  end

  // Give each line of the list a fault file of its own
  if (!drain_rom) drain_write_fault_file(first == last ? drain_kind_key(first) : "all");

  // Measure the run once with each memory
  drain_reference(1'b1, issue_delay, done_delay);
  drain_reference(1'b0, good_issue, good_done);
  check_eq("last read issue of the good run", good_issue, issue_delay);
  check_eq("DONE of the good run", good_done, done_delay);

  for (kind = first; kind <= last; kind = kind + 1)
    if (LEAN) drain_lean_sweep(kind, issue_delay, done_delay);
    else drain_sweep(kind, issue_delay, done_delay);
endtask

// Programs that end in pause elements. MATS+ is loaded into the store and
// followed by one to three pauses, so the last op is the final write of the
// falling element and every stop seen in a trailing pause comes after t + L.
localparam integer PAUSE_END_CLUSTER = 2;
localparam integer PAUSE_END_COUNT = 256;
localparam integer PAUSE_END_CALIBRATION = 800;

// The engine checker of the controller records the stop it first saw
wire pause_end_stop_first =
    u_dut.u_core.g_cl[PAUSE_END_CLUSTER].g_built.u_cluster.u_ctrl.u_engine.u_engine_sva.stop_first;
wire pause_end_stop_in_pause =
    u_dut.u_core.g_cl[PAUSE_END_CLUSTER].g_built.u_cluster.u_ctrl.u_engine.u_engine_sva.eng_in_pause;
wire pause_end_stop_in_run =
    u_dut.u_core.g_cl[PAUSE_END_CLUSTER].g_built.u_cluster.u_ctrl.u_engine.u_engine_sva.eng_in_run;

longint pause_end_seen;
bit pause_end_seen_in_pause;
bit pause_end_seen_in_run;

always @(posedge clk) begin : pause_end_watch
  if (drain_armed && pause_end_seen < 0 && pause_end_stop_first === 1'b1) begin
    pause_end_seen = cycle;
    pause_end_seen_in_pause = pause_end_stop_in_pause === 1'b1;
    pause_end_seen_in_run = pause_end_stop_in_run === 1'b1;
  end
end

// MATS+ element words, then the trailing pauses
function automatic [19:0] pause_end_word(input integer index, input integer pauses);
  case (index)
    0: pause_end_word = 20'h0_4002;
    1: pause_end_word = 20'h0_800C;
    2: pause_end_word = 20'h2_8009;
    default: pause_end_word = 20'h8_0000 | PAUSE_END_COUNT;
  endcase
  if (index == pauses + 2) pause_end_word = pause_end_word | 20'h4_0000;
endfunction

task automatic pause_end_prepare(input integer pauses);
  logic [31:0] word;
  integer n;
  reset_all();
  mem_clear_all_faults();
  if (LEAN) wsp_regacc_select(drain_register_cluster);

  // Load the program and point CFG at store element 0
  for (n = 0; n < pauses + 3; n = n + 1) bist_write(REG_PROG0 + n, {12'd0, pause_end_word(n, pauses)});
  word = '0;
  word[CFG_ALGO_LSB+:ALGO_W] = 6'd32;
  word[CFG_ORDER_LSB+:2] = ORDER_FAST_ROW;
  word[CFG_BG_LSB+:2] = BG_SOLID;
  bist_write(controller_register(drain_cluster, CREG_CFG), word);
  bist_write(REG_RUN_SEL0 + drain_memory / 32, 32'd1 << (drain_memory % 32));
  bist_write(REG_IRQ_ENABLE, 32'd1 << (IRQ_DONE_LSB + drain_cluster));
endtask

// Start and return the rise of the memory's test_active
task automatic pause_end_start(output longint start_cycle);
  logic [31:0] data;
  bit error;
  drain_arm();
  pause_end_seen = -1;
  bist_access(1'b1, REG_RUN_CTRL, 32'h1, data, error);
  if (error) fail("start refused");
  while (drain_active < 0) @(posedge clk);
  start_cycle = drain_active;
endtask

// One run with a stop launched `launch` cycles after the start, or none for a negative launch
task automatic pause_end_run(input integer kind, input integer pauses, input longint launch, output longint start_cycle,
                             output [3:0] result);
  logic [31:0] data;
  bit error;
  pause_end_prepare(pauses);
  pause_end_start(start_cycle);
  if (launch >= 0) begin
    if (cycle > start_cycle + launch) fail($sformatf("stop launch at %0d cycles after the start is already past", launch));
    while (cycle < start_cycle + launch) @(posedge clk);
    if (kind == DRAIN_ABORT) begin
      bist_access(1'b1, REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + drain_cluster), data, error);
      if (error) fail("abort write answered with ERROR");
    end else drain_wir(kind, drain_instruction(kind));
  end
  bist_wait_idle(20000);
  drain_armed = 1'b0;
  bist_read(REG_RESULT0 + drain_memory / 8, data);
  result = result_of(data, drain_memory);

  // Check the status bits of a stopped run, then end the hold
  if (launch >= 0) begin
    bist_read(REG_STATUS, data);
    check_eq("STATUS.ABORTED after the stop", data[STATUS_ABORTED_BIT], 1'b1);
    if (kind != DRAIN_ABORT) begin
      bist_read(controller_register(drain_cluster, CREG_CTRL_STATUS), data);
      check_eq("CTRL_STATUS.WRAPPER_ABORT under the hold", data[CSTAT_WRAPPER_ABORT_BIT], 1'b1);
      drain_wir(kind, WIR_BYPASS);
    end
  end
endtask

task automatic test_pause_end();
  string kind_name;
  integer kind;
  integer pauses;
  integer place;
  integer members;
  longint start_cycle;
  longint last_issue;
  longint latency;
  longint target;
  longint low;
  longint high;
  logic [3:0] result;
  logic [3:0] expected;
  string state;
  string aim;

  drain_armed = 1'b0;
  pause_end_seen = -1;
  drain_cluster = PAUSE_END_CLUSTER;
  drain_memory = wm_cl_first(CL_MEMS, drain_cluster);
  drain_shape = wm_cl_shape(CL_SHAPE, drain_cluster);
  drain_stages = cluster_stages(drain_cluster);
  drain_register_cluster = 0;
  members = wm_cl_mems(CL_MEMS, drain_cluster);
  if (members != 1 || drain_shape == SHAPE_R32) begin
    fail($sformatf("cluster %0d holds %0d memories of shape %s, the test needs one SRAM", drain_cluster, members,
                   shape_name(drain_shape)));
    finish_test();
  end
  if (LEAN) begin
    bist_path = PATH_WSP;
    bist_path_cluster = drain_register_cluster;
  end
  if (!$value$plusargs("PAUSES=%d", pauses)) pauses = 1;
  if (!$value$plusargs("HOLD=%s", kind_name)) kind_name = "abort";
  kind = -1;
  for (integer k = 0; k < DRAIN_KINDS; k = k + 1) if (kind_name == drain_kind_key(k)) kind = k;
  if (kind < 0 || pauses < 1 || pauses > 3) begin
    fail($sformatf("unknown HOLD '%s' or PAUSES %0d", kind_name, pauses));
    finish_test();
  end
  note($sformatf("%s memory %0d, cluster %0d, L = %0d, MATS+ and %0d pauses of %0d cycles, stopped by %s",
                 shape_name(drain_shape), drain_memory, drain_cluster, drain_stages, pauses, PAUSE_END_COUNT,
                 drain_kind_name(kind)));

  // Measure the last op issue without a stop
  pause_end_run(kind, pauses, -1, start_cycle, result);
  check_eq("result without a stop", result, RES_PASS);
  if (drain_last_op < 0 || drain_done < 0) fail("no test op or no DONE seen without a stop");
  last_issue = drain_last_op - drain_stages - start_cycle;
  note($sformatf("last op issued %0d cycles after the start, DONE %0d cycles after it", last_issue,
                 drain_done - start_cycle - last_issue));
  if (drain_done - start_cycle < last_issue + pauses * PAUSE_END_COUNT)
    fail($sformatf("DONE %0d cycles after the last op, before the %0d pauses could end", drain_done - start_cycle -
                   last_issue, pauses));

  // Calibrate the delay from the launch to the cycle the engine sees the stop
  pause_end_run(kind, pauses, PAUSE_END_CALIBRATION, start_cycle, result);
  if (pause_end_seen < 0) begin
    fail("the engine checker recorded no stop in the calibration run");
    finish_test();
  end
  latency = pause_end_seen - start_cycle - PAUSE_END_CALIBRATION;
  note($sformatf("stop seen by the engine %0d cycles after its launch", latency));

  // Stop in the middle of the falling element, then in the middle of each pause
  for (place = 0; place <= pauses; place = place + 1) begin
    if (place == 0) begin
      target = last_issue - memory_words(drain_memory) / 2;
      low = last_issue - memory_words(drain_memory) + 1;
      high = last_issue - 1;
    end else begin
      target = last_issue + (place - 1) * (PAUSE_END_COUNT + 2) + PAUSE_END_COUNT / 2;
      low = last_issue + 3 + (place - 1) * (PAUSE_END_COUNT + 2);
      high = last_issue + place * PAUSE_END_COUNT;
    end
    pause_end_run(kind, pauses, target - latency, start_cycle, result);
    if (pause_end_seen < 0) begin
      fail($sformatf("%s aimed at place %0d: the engine checker recorded no stop", drain_kind_name(kind), place));
      continue;
    end

    // Check that the stop landed where it was aimed
    pause_end_seen = pause_end_seen - start_cycle - last_issue;
    state = iso_either(pause_end_seen_in_pause, "in a pause", iso_either(pause_end_seen_in_run, "running", "idle"));
    aim = place == 0 ? "the falling element" : $sformatf("pause %0d", place);
    note($sformatf("%s aimed at %s: seen at t %0d, %s, %s", drain_kind_name(kind), aim, pause_end_seen, state,
                   drain_result_name(result)));
    if (pause_end_seen < low - last_issue || pause_end_seen > high - last_issue ||
        (place == 0 ? !pause_end_seen_in_run : !pause_end_seen_in_pause))
      fail($sformatf("stop seen at t %0d, %s, aimed inside t %0d to t %0d in %s", pause_end_seen, state,
                     low - last_issue, high - last_issue, aim));

    // Judge by the end-of-run rule
    expected = pause_end_seen >= drain_stages ? RES_PASS : RES_ABORTED;
    if (result != expected)
      fail($sformatf("%s seen at t %0d in a program with %0d trailing pauses: %s, expected %s",
                     drain_kind_name(kind), pause_end_seen, pauses, drain_result_name(result),
                     drain_result_name(expected)));
  end
endtask

task automatic run_drain_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "hold_sweep_end": test_hold_sweep_end();
    "pause_end": test_pause_end();
    default: found = 1'b0;
  endcase
endtask
