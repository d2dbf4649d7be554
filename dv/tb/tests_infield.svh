// In-field tests

`include "wm_infield.vh"

`ifdef WM_IFT_TB

localparam integer IFT_TICK = 16384;
localparam integer IFT_POLL = 16;
localparam integer IFT_WAIT_DEFAULT = 64;
localparam integer IFT_REPORTS = 8;
localparam integer IFT_STOP_REACTION = 32;
localparam integer IFT_SETTLE = 8;
localparam integer IFT_LOST_HOLD = 200;
localparam integer IFT_MAX_WORDS = 1 << MAX_AW;

// Events aimed at a test
localparam integer STOP_NONE = 0;
localparam integer STOP_PREEMPT = 1;
localparam integer STOP_ABORT = 2;
localparam integer STOP_HOLD = 3;
localparam integer STOP_RESET = 4;

// Phases, as the cover points count them
localparam integer PHASE_BEFORE_GRANT = 0;
localparam integer PHASE_PREDICTION = 1;
localparam integer PHASE_TEST = 2;
localparam integer PHASE_LAST = 3;
localparam integer PHASE_ROM = 4;

// Contents after a test
localparam integer CONTENTS_RESTORED = 0;
localparam integer CONTENTS_MODEL = 1;
localparam integer CONTENTS_UNDEFINED = 2;

logic [MAX_DW-1:0] ift_saved[0:IFT_MAX_WORDS-1];

// Figures over the run
longint ift_worst_latency[0:3];
longint ift_worst_time[0:3];
integer ift_restored_ends;
integer ift_checked_ends;

initial begin : ift_figures_init
  for (int s = 0; s < 4; s = s + 1) begin
    ift_worst_latency[s] = -1;
    ift_worst_time[s] = -1;
  end
  ift_restored_ends = 0;
  ift_checked_ends = 0;
end

// Register access over APB

task automatic ift_write_body(input [REG_ADDR_W-1:0] word, input [31:0] data, input string what);
  bit error;
  apb_write({word, 2'b00}, data, error);
  if (error) fail($sformatf("write of 0x%08h to %s refused", data, what));
endtask

task automatic ift_write_refused(input [REG_ADDR_W-1:0] word, input [31:0] data, input string what);
  bit error;
  apb_write({word, 2'b00}, data, error);
  if (!error) fail($sformatf("write of 0x%08h to %s accepted, expected PSLVERR", data, what));
endtask

task automatic ift_read_body(input [REG_ADDR_W-1:0] word, output [31:0] data);
  bit error;
  apb_read({word, 2'b00}, data, error);
  if (error) fail($sformatf("read of register 0x%03h answered with PSLVERR", {word, 2'b00}));
endtask

function automatic string ift_outcome_name(input integer code);
  case (code)
    IFT_OUT_NONE: ift_outcome_name = "NONE";
    IFT_OUT_PASS: ift_outcome_name = "PASS";
    IFT_OUT_FAIL: ift_outcome_name = "FAIL";
    IFT_OUT_NOT_GRANTED: ift_outcome_name = "NOT_GRANTED";
    IFT_OUT_PREEMPTED: ift_outcome_name = "PREEMPTED";
    IFT_OUT_ABORTED: ift_outcome_name = "ABORTED";
    IFT_OUT_LOST: ift_outcome_name = "LOST";
    IFT_OUT_NOT_RUN: ift_outcome_name = "NOT_RUN";
    default: ift_outcome_name = "unknown";
  endcase
endfunction

function automatic integer ift_outcome_code(input string name);
  ift_outcome_code = -1;
  for (int code = 0; code < 8; code = code + 1) if (ift_outcome_name(code) == name) ift_outcome_code = code;
endfunction

// IFT_STATUS fields
typedef struct {
  bit busy;
  bit lost;
  integer outcome;
  integer memory;
  integer count;
} ift_status_t;

task automatic ift_status_body(output ift_status_t status);
  logic [31:0] word;
  ift_read(REG_IFT_STATUS, word);
  status.busy = word[IFT_STAT_BUSY_BIT];
  status.lost = word[IFT_STAT_LOST_BIT];
  status.outcome = word[IFT_STAT_OUTCOME_LSB+:IFT_OUT_W];
  status.memory = word[IFT_STAT_MEMORY_LSB+:6];
  status.count = word[IFT_STAT_COUNT_LSB+:IFT_COUNT_W];
endtask

task automatic ift_wait_idle_body(input integer limit, output ift_status_t status);
  longint start;
  start = cycle;
  ift_status(status);
  while (status.busy && cycle - start < limit) begin
    clk_wait(IFT_POLL);
    ift_status(status);
  end
  if (status.busy) fail($sformatf("IFT_STATUS.BUSY still set %0d cycles on", limit));
endtask

// Memory geometry and bounds

function automatic integer ift_words(input integer g);
  ift_words = memory_words(g);
endfunction

function automatic bit ift_rom(input integer g);
  ift_rom = mem_shape(g) == SHAPE_R32;
endfunction

function automatic longint ift_time_bound(input integer g);
  ift_time_bound = ift_rom(g) ? 2 * ift_words(g) + 8 * 3 : 14 * ift_words(g) + 8 * 11;
endfunction

function automatic longint ift_latency_bound(input integer g);
  ift_latency_bound = ift_rom(g) ? 32 : 4 * ift_words(g) + 32;
endfunction

function automatic integer ift_ops_total(input integer g);
  ift_ops_total = ift_rom(g) ? 2 * ift_words(g) : 14 * ift_words(g);
endfunction

// Ops at the macro port in issue order: five prediction elements of W reads, four
// test elements of W read and write pairs, then W reads. A ROM has two elements of W reads.
function automatic integer ift_element_start(input integer g, input integer element);
  integer w;
  w = ift_words(g);
  if (ift_rom(g) || element <= TMC_FIRST_TEST) ift_element_start = element * w;
  else if (element < TMC_ELEMS) ift_element_start = TMC_FIRST_TEST * w + 2 * (element - TMC_FIRST_TEST) * w;
  else ift_element_start = ift_ops_total(g);
endfunction

function automatic integer ift_element_of(input integer g, input integer op_index);
  integer elements;
  elements = ift_rom(g) ? 2 : TMC_ELEMS;
  ift_element_of = elements;
  for (int e = elements - 1; e >= 0; e = e - 1) if (op_index < ift_element_start(g, e + 1)) ift_element_of = e;
endfunction

function automatic integer ift_phase_of(input integer g, input integer element);
  if (ift_rom(g)) ift_phase_of = PHASE_ROM;
  else if (element < TMC_FIRST_TEST) ift_phase_of = PHASE_PREDICTION;
  else if (element < TMC_ELEMS - 1) ift_phase_of = PHASE_TEST;
  else ift_phase_of = PHASE_LAST;
endfunction

// Test op count at which a preemption or abort in an element ends, or -1 where it
// ends at the next op
function automatic integer ift_run_on_end(input integer g, input integer element);
  ift_run_on_end = -1;
  if (!ift_rom(g) && element >= TMC_FIRST_TEST && element <= TMC_FIRST_TEST + 1)
    ift_run_on_end = ift_element_start(g, TMC_FIRST_TEST + 2);
  if (!ift_rom(g) && element >= TMC_FIRST_TEST + 2 && element <= TMC_FIRST_TEST + 3)
    ift_run_on_end = ift_element_start(g, TMC_ELEMS - 1);
endfunction

// Backdoor of the reduced build's memories, one of each shape

function automatic [MAX_DW-1:0] ift_raw(input integer g, input integer address);
  ift_raw = '0;
  case (mem_shape(g))
    SHAPE_S72: ift_raw[S72_DW-1:0] = g_s72[0].u_mem.raw(address);
    SHAPE_T128: ift_raw[T128_DW-1:0] = g_t128[0].u_mem.u_array.raw(address);
    SHAPE_S32: ift_raw[S32_DW-1:0] = g_s32[0].u_mem.raw(address);
    default: ift_raw[R32_DW-1:0] = rom_image_words[address];
  endcase
endfunction

task automatic ift_write_raw(input integer g, input integer address, input [MAX_DW-1:0] word);
  case (mem_shape(g))
    SHAPE_S72: g_s72[0].u_mem.write_raw(address, word[S72_DW-1:0]);
    SHAPE_T128: g_t128[0].u_mem.u_array.write_raw(address, word[T128_DW-1:0]);
    SHAPE_S32: g_s32[0].u_mem.write_raw(address, word[S32_DW-1:0]);
    default: fail("backdoor write to a ROM");
  endcase
endtask

task automatic ift_apply_stuck(input integer g);
  case (mem_shape(g))
    SHAPE_S72: g_s72[0].u_mem.apply_stuck();
    SHAPE_T128: g_t128[0].u_mem.apply_stuck();
    SHAPE_S32: g_s32[0].u_mem.apply_stuck();
    default: ;
  endcase
endtask

function automatic [MAX_DW-1:0] ift_word_mask(input integer g);
  ift_word_mask = '0;
  for (int b = 0; b < wm_shape_dw(mem_shape(g)); b = b + 1) ift_word_mask[b] = 1'b1;
endfunction

// Fill of the reference model: SplitMix64 values, low 64 bits of a word first
function automatic [63:0] ift_mix(input [63:0] state);
  logic [63:0] z;
  z = state;
  z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
  z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
  ift_mix = z ^ (z >> 31);
endfunction

task automatic ift_fill_body(input integer g, input longint seed);
  logic [63:0] state;
  logic [MAX_DW-1:0] word;
  integer chunks;
  state = seed;
  chunks = (wm_shape_dw(mem_shape(g)) + 63) / 64;
  for (int a = 0; a < ift_words(g); a = a + 1) begin
    word = '0;
    for (int c = 0; c < chunks; c = c + 1) begin
      state = state + 64'h9E3779B97F4A7C15;
      word[64*c+:64] = ift_mix(state);
    end
    word = word & ift_word_mask(g);
    ift_write_raw(g, a, word);
    ift_saved[a] = word;
  end
  ift_apply_stuck(g);
  for (int a = 0; a < ift_words(g); a = a + 1) ift_saved[a] = ift_raw(g, a);
endtask

// Digest of the reference model: 31h + chunk modulo 2^32 over 32-bit chunks, low first
function automatic [31:0] ift_digest(input integer g);
  logic [31:0] value;
  logic [MAX_DW-1:0] word;
  integer chunks;
  value = 0;
  chunks = (wm_shape_dw(mem_shape(g)) + 31) / 32;
  for (int a = 0; a < ift_words(g); a = a + 1) begin
    word = ift_raw(g, a);
    for (int c = 0; c < chunks; c = c + 1) value = 31 * value + word[32*c+:32];
  end
  ift_digest = value;
endfunction

// Compare every word with the saved contents; returns the words that differ
task automatic ift_check_restored_body(input integer g, input string what, output integer differing);
  logic [MAX_DW-1:0] word;
  differing = 0;
  if (ift_rom(g)) return;
  for (int a = 0; a < ift_words(g); a = a + 1) begin
    word = ift_raw(g, a);
    if (word !== ift_saved[a]) begin
      differing = differing + 1;
      if (differing <= IFT_REPORTS)
        fail($sformatf("%s: memory %0d word 0x%0h is 0x%0h, held 0x%0h before the test", what, g, a, word,
                       ift_saved[a]));
    end
  end
  ift_checked_ends = ift_checked_ends + 1;
  if (differing == 0) ift_restored_ends = ift_restored_ends + 1;
  else fail($sformatf("%s: %0d of %0d words of memory %0d not restored", what, differing, ift_words(g), g));
endtask

// Words that hold their complement, after a loss
function automatic integer ift_inverted_words(input integer g);
  ift_inverted_words = 0;
  for (int a = 0; a < ift_words(g); a = a + 1)
    if (ift_raw(g, a) === (~ift_saved[a] & ift_word_mask(g))) ift_inverted_words = ift_inverted_words + 1;
endfunction

// Setup and control

task automatic ift_configure(input logic [63:0] eligible, input integer wait_cycles);
  ift_write(REG_IFT_WAIT, wait_cycles, "IFT_WAIT");
  ift_write(REG_IFT_ELIG0, eligible[31:0], "IFT_ELIG0");
  ift_write(REG_IFT_ELIG1, eligible[63:32], "IFT_ELIG1");
  ift_write(REG_IFT_FAIL0, '1, "IFT_FAIL0");
  ift_write(REG_IFT_FAIL1, '1, "IFT_FAIL1");
  ift_write(REG_IRQ_ENABLE, 32'd1 << IRQ_IFT_FAIL_BIT | 32'd1 << IRQ_IFT_OTHER_BIT, "IRQ_ENABLE");
endtask

task automatic ift_kick();
  u_ift.clear_idle();
  ift_write(REG_IFT_CTRL, 32'd1 << IFT_CTRL_ENABLE_BIT | 32'd1 << IFT_CTRL_KICK_BIT, "IFT_CTRL.KICK");
endtask

task automatic ift_loss_ack();
  ift_write(REG_IFT_CTRL, 32'd1 << IFT_CTRL_ENABLE_BIT | 32'd1 << IFT_CTRL_LOSS_ACK_BIT, "IFT_CTRL.LOSS_ACK");
endtask

// Wait for the fall of memory g's request
task automatic ift_wait_fall(input integer g, input integer falls_before, input longint limit, output bit fell);
  longint start;
  start = cycle;
  while (u_ift.falls[g] == falls_before && cycle - start < limit) @(posedge clk);
  fell = u_ift.falls[g] != falls_before;
endtask

// Wait for a request, or for a number of test ops at the port
task automatic ift_wait_rise(input integer g);
  longint start;
  start = u_ift.now;
  while (u_ift.rise_edge[g] < 0 && u_ift.now < start + 4 * IFT_TICK) @(posedge clk);
  if (u_ift.rise_edge[g] < 0) fail($sformatf("no request for memory %0d", g));
endtask

task automatic ift_wait_ops(input integer g, input integer count);
  longint start;
  start = u_ift.now;
  while (u_ift.ops[g] < count && u_ift.now < start + 4 * ift_time_bound(g)) @(posedge clk);
  if (u_ift.ops[g] < count) fail($sformatf("memory %0d showed %0d test ops, waited for %0d", g, u_ift.ops[g], count));
endtask

// Outcome, fail bit, count and interrupt of the test that just ended
task automatic ift_check_outcome_body(input integer g, input integer expected, input integer count_before,
                                 input string what);
  ift_status_t status;
  logic [31:0] word;
  bit fail_bit;
  ift_wait_idle(2000, status);
  if (status.outcome != expected)
    fail($sformatf("%s: outcome %s, expected %s", what, ift_outcome_name(status.outcome), ift_outcome_name(expected)));
  check_eq($sformatf("%s: IFT_STATUS.MEMORY", what), status.memory, g);
  check_eq($sformatf("%s: IFT_STATUS.LOST", what), status.lost, 1'b0);
  check_eq($sformatf("%s: IFT_STATUS.COUNT", what), status.count,
           (count_before + (expected == IFT_OUT_PASS || expected == IFT_OUT_FAIL)) % (1 << IFT_COUNT_W));
  ift_read(g < 32 ? REG_IFT_FAIL0 : REG_IFT_FAIL1, word);
  fail_bit = word[g%32];
  check_eq($sformatf("%s: IFT_FAIL bit", what), fail_bit, expected == IFT_OUT_FAIL);
  ift_read(REG_IRQ_STATUS, word);
  check_eq($sformatf("%s: IRQ_STATUS", what), word[IRQ_W-1:0],
           {expected != IFT_OUT_PASS && expected != IFT_OUT_FAIL, expected == IFT_OUT_FAIL, 10'd0});
  check_eq($sformatf("%s: irq", what), irq, expected != IFT_OUT_PASS);
  u_ift.cover_outcome(status.outcome, mem_shape(g));
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
  if (fail_bit) ift_write(g < 32 ? REG_IFT_FAIL0 : REG_IFT_FAIL1, 32'd1 << (g % 32), "IFT_FAIL");
endtask

task automatic ift_count(output integer count);
  ift_status_t status;
  ift_status(status);
  count = status.count;
endtask

// Hold and release of a cluster over its WSP
task automatic ift_hold(input integer c, input [WIR_W-1:0] instruction);
  logic [WIR_W-1:0] captured;
  wsp_wir(c, instruction, captured);
endtask

task automatic ift_release_hold(input integer c);
  logic [WIR_W-1:0] captured;
  wsp_wir(c, WIR_BYPASS, captured);
endtask

function automatic string ift_instruction_name(input [WIR_W-1:0] instruction);
  case (instruction)
    WIR_SAFE: ift_instruction_name = "WS_SAFE";
    WIR_CLAMP: ift_instruction_name = "WS_CLAMP";
    WIR_INTEST: ift_instruction_name = "WS_INTEST";
    default: ift_instruction_name = "WS_BYPASS";
  endcase
endfunction

function automatic string ift_stop_name(input integer stop);
  case (stop)
    STOP_PREEMPT: ift_stop_name = "preemption";
    STOP_ABORT: ift_stop_name = "abort";
    STOP_HOLD: ift_stop_name = "hold";
    STOP_RESET: ift_stop_name = "rst_n";
    default: ift_stop_name = "none";
  endcase
endfunction

// Record the measured figures of one end
task automatic ift_record_time_body(input integer g, input string what);
  longint measured;
  longint to_release;
  if (u_ift.first_op_edge[g] < 0 || u_ift.fall_edge[g] < 0) begin
    fail($sformatf("%s: no test op or no request fall to time", what));
    return;
  end
  measured = u_ift.fall_edge[g] - u_ift.first_op_edge[g];
  to_release = u_ift.active_fall_edge[g] - u_ift.first_op_edge[g];
  note($sformatf("%s: %0d cycles from the first test op to the fall of ift_req, %0d to the fall of test_active, bound %0d",
                 what, measured, to_release, ift_time_bound(g)));
  if (measured > ift_worst_time[mem_shape(g)]) ift_worst_time[mem_shape(g)] = measured;
  if (measured > ift_time_bound(g)) fail($sformatf("%s: test time %0d above %0d", what, measured, ift_time_bound(g)));
  check_eq($sformatf("%s: test ops at the port", what), u_ift.ops[g], ift_ops_total(g));
endtask

task automatic ift_record_latency_body(input integer g, input longint from_edge, input string what);
  longint latency;
  latency = u_ift.fall_edge[g] - from_edge;
  note($sformatf("%s: %0d cycles to the fall of ift_req, bound %0d", what, latency, ift_latency_bound(g)));
  if (latency > ift_worst_latency[mem_shape(g)]) ift_worst_latency[mem_shape(g)] = latency;
  if (u_ift.fall_edge[g] < 0) fail($sformatf("%s: ift_req never fell", what));
  else if (latency > ift_latency_bound(g))
    fail($sformatf("%s: latency %0d above %0d", what, latency, ift_latency_bound(g)));
endtask

// One test of memory g
//
// The memory is filled from seed, the grant comes delay edges after the request,
// and the stop, if any, is aimed at the op count at or at the grant edge plus
// cycles (preemption only, at < 0). expected is the outcome.
task automatic ift_case_body(input integer g, input longint seed, input integer delay, input integer stop, input integer at,
                        input [WIR_W-1:0] instruction, input integer expected, input string what);
  integer count_before;
  integer falls_before;
  integer differing;
  integer landed_ops;
  integer landed_element;
  integer aimed_element;
  integer phase;
  integer run_on;
  integer after_stop;
  integer c;
  longint stop_edge;
  longint abort_start;
  bit fell;
  string aim;
  ift_status_t status;

  c = mem_cluster(g);
  if (stop == STOP_NONE) aim = "";
  else if (at < 0) aim = $sformatf(", %s %0d cycles after the grant edge", ift_stop_name(stop), -at);
  else aim = $sformatf(", %s at op %0d", ift_stop_name(stop), at);
  note($sformatf("%s: memory %0d (%s), grant delay %0d%s", what, g, shape_name(mem_shape(g)), delay, aim));
  if (!ift_rom(g)) ift_fill(g, seed);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.set_grant(g, delay);
  if (stop == STOP_PREEMPT && at < 0) u_ift.set_preempt_cycles(g, -at);
  if (stop == STOP_PREEMPT && at > 0) u_ift.set_preempt_op(g, at);
  aimed_element = at > 0 ? ift_element_of(g, at - 1) : 0;
  ift_kick();

  // Aim the stop
  stop_edge = -1;
  landed_ops = -1;
  if (stop == STOP_ABORT || stop == STOP_HOLD || stop == STOP_RESET) begin
    if (at > 0) begin
      while (u_ift.ops[g] < at && u_ift.falls[g] == falls_before && u_ift.now < u_ift.rise_edge[g] + 4 * ift_time_bound(g))
        @(posedge clk);
    end else begin
      while (u_ift.rise_edge[g] < 0 && u_ift.falls[g] == falls_before) @(posedge clk);
      clk_wait(2);
    end
    if (u_ift.falls[g] != falls_before) fail($sformatf("%s: the test ended before the %s", what, ift_stop_name(stop)));
    abort_start = u_ift.now;
    case (stop)
      STOP_ABORT: ift_write(REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + c), "RUN_CTRL.ABORT");
      STOP_HOLD: begin
        u_ift.hold_expected[g] = 1'b1;
        ift_hold(c, instruction);
      end
      default: begin
        @(negedge clk);
        rst_n = 1'b0;
      end
    endcase
    stop_edge = u_ift.now;
    landed_ops = u_ift.ops[g];
  end

  // Reset: the request falls with func_rst_n low
  if (stop == STOP_RESET) begin
    #1;
    check_eq($sformatf("%s: ift_req with rst_n asserted", what), ift_req[g], 1'b0);
    check_eq($sformatf("%s: func_rst_n with rst_n asserted", what), func_rst_n, 1'b0);
    clk_wait(4);
    @(negedge clk);
    rst_n = 1'b1;
    while (func_rst_n !== 1'b1) @(posedge clk);
    @(negedge clk);
    ift_first_access(g, what);
    u_ift.hold_expected[g] = 1'b0;
    phase = at > 0 ? ift_phase_of(g, ift_element_of(g, landed_ops)) : PHASE_BEFORE_GRANT;
    if (at > 0 && ift_element_of(g, landed_ops) != aimed_element)
      fail($sformatf("%s: reset landed in element %0d, aimed at element %0d", what, ift_element_of(g, landed_ops),
                     aimed_element));
    u_ift.cover_stop(5, phase);
    ift_status(status);
    check_eq($sformatf("%s: IFT_STATUS after rst_n", what), {status.busy, status.lost, status.outcome[2:0]}, 5'd0);
    return;
  end

  // Loss: request and isolation held until LOSS_ACK
  if (expected == IFT_OUT_LOST) begin
    ift_lost_release(g, c, what);
    phase = ift_phase_of(g, ift_element_of(g, landed_ops));
    if (phase != PHASE_TEST) fail($sformatf("%s: hold landed in element %0d, not in the test pass", what,
                                            ift_element_of(g, landed_ops)));
    u_ift.cover_stop(instruction == WIR_SAFE ? 2 : instruction == WIR_CLAMP ? 3 : 4, phase);
    u_ift.hold_expected[g] = 1'b0;
    return;
  end

  // Every other end hands the memory back
  ift_wait_fall(g, falls_before, 4 * ift_time_bound(g) + 4 * IFT_TICK, fell);
  if (!fell) begin
    fail($sformatf("%s: ift_req did not fall", what));
    return;
  end
  if (stop == STOP_HOLD) begin
    clk_wait(IFT_SETTLE);
    ift_release_hold(c);
    clk_wait(IFT_SETTLE);
    u_ift.hold_expected[g] = 1'b0;
  end
  ift_check_outcome(g, expected, count_before, what);
  if (expected == IFT_OUT_NOT_GRANTED || expected == IFT_OUT_NOT_RUN) begin
    if (u_ift.active_seen[g]) fail($sformatf("%s: memory isolated without a grant", what));
    return;
  end
  ift_check_restored(g, what, differing);

  // Where the stop landed, and how the test ended
  if (stop == STOP_PREEMPT) begin
    if (u_ift.preempt_edge[g] < 0) fail($sformatf("%s: no preemption seen", what));
    stop_edge = u_ift.preempt_edge[g];
    landed_ops = u_ift.ops_at_preempt[g];
    if (at < 0) check_eq($sformatf("%s: preemption edge after the grant edge", what),
                         u_ift.preempt_edge[g] - u_ift.grant_edge[g], -at);
    ift_record_latency(g, stop_edge, what);
  end else if (stop == STOP_ABORT) begin
    ift_record_latency(g, abort_start, what);

    // Before the grant the request falls one edge after the write, which the APB access performs within its three cycles
    if (u_ift.grant_edge[g] < 0 && u_ift.fall_edge[g] - abort_start > 5)
      fail($sformatf("%s: request fell %0d cycles after the abort write started", what, u_ift.fall_edge[g] - abort_start));
  end
  else if (stop == STOP_NONE) ift_record_time(g, what);
  if (stop == STOP_NONE) return;

  landed_element = ift_element_of(g, landed_ops);
  phase = u_ift.grant_edge[g] < 0 ? PHASE_BEFORE_GRANT : ift_phase_of(g, landed_element);
  if (at > 0 && landed_element != aimed_element)
    fail($sformatf("%s: %s landed in element %0d after %0d ops, aimed at element %0d", what, ift_stop_name(stop),
                   landed_element, landed_ops, aimed_element));
  note($sformatf("%s: %s landed after %0d test ops (element %0d), %0d ops at the port in all", what,
                 ift_stop_name(stop), landed_ops, landed_element, u_ift.ops[g]));
  u_ift.cover_stop(stop == STOP_PREEMPT ? 0 : stop == STOP_ABORT ? 1 :
                   instruction == WIR_SAFE ? 2 : instruction == WIR_CLAMP ? 3 : 4, phase);
  if (stop == STOP_HOLD) return;
  run_on = ift_run_on_end(g, landed_element);
  after_stop = u_ift.ops[g] - landed_ops;
  if (run_on >= 0) check_eq($sformatf("%s: test ops at the port after a stop in element %0d", what, landed_element),
                            u_ift.ops[g], run_on);
  else if (after_stop > IFT_STOP_REACTION)
    fail($sformatf("%s: %0d test ops after the stop, expected an end at the next op", what, after_stop));
endtask

// Loss: the memory stays isolated with its request high past the hold, until LOSS_ACK
task automatic ift_lost_release_body(input integer g, input integer c, input string what);
  ift_status_t status;
  logic [31:0] word;
  longint ack_edge;
  longint limit;

  // Wait for the loss to be recorded
  limit = cycle + 4000;
  ift_status(status);
  while (!(status.lost && status.outcome == IFT_OUT_LOST) && cycle < limit) begin
    clk_wait(IFT_POLL);
    ift_status(status);
  end
  if (!status.lost) fail($sformatf("%s: IFT_STATUS.LOST not set after the hold", what));
  check_eq($sformatf("%s: IFT_STATUS.OUTCOME", what), status.outcome, IFT_OUT_LOST);
  check_eq($sformatf("%s: IFT_STATUS.BUSY while lost", what), status.busy, 1'b1);
  ift_read(REG_IRQ_STATUS, word);
  check_eq($sformatf("%s: IRQ_STATUS.IFT_OTHER", what), word[IRQ_IFT_OTHER_BIT], 1'b1);
  check_eq($sformatf("%s: irq", what), irq, 1'b1);
  note($sformatf("%s: %0d of %0d words hold their complement", what, ift_inverted_words(g), ift_words(g)));

  // End the hold; the request and isolation stay
  ift_release_hold(c);
  for (int n = 0; n < IFT_LOST_HOLD; n = n + 1) begin
    @(posedge clk);
    if (ift_req[g] !== 1'b1 || test_active[g] !== 1'b1) begin
      fail($sformatf("%s: %0d cycles after the hold ended ift_req %b test_active %b, expected both held", what, n,
                     ift_req[g], test_active[g]));
      break;
    end
  end
  ift_status(status);
  check_eq($sformatf("%s: IFT_STATUS.LOST after the hold", what), status.lost, 1'b1);

  // Acknowledge: test_active falls before the request
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
  ift_loss_ack();
  ack_edge = u_ift.now;
  while (ift_req[g] === 1'b1 && u_ift.now < ack_edge + 16) @(posedge clk);
  clk_wait(1);
  if (u_ift.fall_edge[g] < 0) fail($sformatf("%s: ift_req did not fall after LOSS_ACK", what));
  else begin
    note($sformatf("%s: test_active fell %0d and ift_req %0d cycles after LOSS_ACK was written", what,
                   u_ift.active_fall_edge[g] - ack_edge, u_ift.fall_edge[g] - ack_edge));
    if (u_ift.active_fall_edge[g] < 0 || u_ift.active_fall_edge[g] >= u_ift.fall_edge[g])
      fail($sformatf("%s: test_active did not fall before ift_req", what));
  end
  ift_wait_idle(200, status);
  check_eq($sformatf("%s: IFT_STATUS.LOST after LOSS_ACK", what), status.lost, 1'b0);
  check_eq($sformatf("%s: IFT_STATUS.OUTCOME after LOSS_ACK", what), status.outcome, IFT_OUT_LOST);
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
endtask

// A functional write and read in the first cycle after func_rst_n rises
task automatic ift_first_access(input integer g, input string what);
  logic [MAX_DW-1:0] word;
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  if (test_active[g] !== 1'b0) fail($sformatf("%s: memory %0d isolated after rst_n", what, g));
  if (ift_rom(g)) begin
    func_read(g, 0, seen, sec, ded);
    check_eq($sformatf("%s: first ROM read after rst_n", what), seen, rom_image_word(0));
    return;
  end
  word = random_word(g);
  func_write(g, 5, word);
  func_read(g, 5, seen, sec, ded);
  check_eq($sformatf("%s: first access after rst_n", what), seen, word);
endtask

// Figures

task automatic ift_figures();
  for (int s = 0; s < 4; s = s + 1) begin
    if (ift_worst_time[s] >= 0)
      $display("FIGURE in-field test time %s: %0d cycles, bound %0d", shape_name(s), ift_worst_time[s],
               s == SHAPE_R32 ? 2 * (1 << wm_shape_aw(s)) + 24 : 14 * (1 << wm_shape_aw(s)) + 88);
    if (ift_worst_latency[s] >= 0)
      $display("FIGURE in-field preemption latency %s: worst %0d cycles, bound %0d", shape_name(s),
               ift_worst_latency[s], s == SHAPE_R32 ? 32 : 4 * (1 << wm_shape_aw(s)) + 32);
  end
  if (ift_checked_ends > 0)
    $display("FIGURE in-field contents restored: %0d of %0d ends", ift_restored_ends, ift_checked_ends);
endtask

// Memory of each shape in the reduced build
function automatic integer ift_memory(input integer shape);
  ift_memory = shape_global(shape, 0);
endfunction

task automatic ift_begin(input logic [63:0] eligible);
  u_ift.clear_idle();
  mem_clear_all_faults();
  ift_configure(eligible, IFT_WAIT_DEFAULT);
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
endtask

// Heavy tasks run in a server process each, so that every body is elaborated once
// rather than at every call. Verilator inlines tasks into the calling process.

integer ift_write_requests = 0;
integer ift_write_served = 0;
logic [REG_ADDR_W-1:0] ift_write_word;
logic [31:0] ift_write_data;
string ift_write_what;

task automatic ift_write(input logic [REG_ADDR_W-1:0] word, input logic [31:0] data, input string what);
  ift_write_word = word;
  ift_write_data = data;
  ift_write_what = what;
  ift_write_requests = ift_write_requests + 1;
  wait (ift_write_served == ift_write_requests);
endtask

initial begin : ift_write_server
  forever begin
    wait (ift_write_requests != ift_write_served);
    ift_write_body(ift_write_word, ift_write_data, ift_write_what);
    ift_write_served = ift_write_served + 1;
  end
end

integer ift_read_requests = 0;
integer ift_read_served = 0;
logic [REG_ADDR_W-1:0] ift_read_word;
logic [31:0] ift_read_data;

task automatic ift_read(input logic [REG_ADDR_W-1:0] word, output logic [31:0] data);
  ift_read_word = word;
  ift_read_requests = ift_read_requests + 1;
  wait (ift_read_served == ift_read_requests);
  data = ift_read_data;
endtask

initial begin : ift_read_server
  forever begin
    wait (ift_read_requests != ift_read_served);
    ift_read_body(ift_read_word, ift_read_data);
    ift_read_served = ift_read_served + 1;
  end
end

integer ift_status_requests = 0;
integer ift_status_served = 0;
ift_status_t ift_status_status;

task automatic ift_status(output ift_status_t status);
  ift_status_requests = ift_status_requests + 1;
  wait (ift_status_served == ift_status_requests);
  status = ift_status_status;
endtask

initial begin : ift_status_server
  forever begin
    wait (ift_status_requests != ift_status_served);
    ift_status_body(ift_status_status);
    ift_status_served = ift_status_served + 1;
  end
end

integer ift_wait_idle_requests = 0;
integer ift_wait_idle_served = 0;
integer ift_wait_idle_limit;
ift_status_t ift_wait_idle_status;

task automatic ift_wait_idle(input integer limit, output ift_status_t status);
  ift_wait_idle_limit = limit;
  ift_wait_idle_requests = ift_wait_idle_requests + 1;
  wait (ift_wait_idle_served == ift_wait_idle_requests);
  status = ift_wait_idle_status;
endtask

initial begin : ift_wait_idle_server
  forever begin
    wait (ift_wait_idle_requests != ift_wait_idle_served);
    ift_wait_idle_body(ift_wait_idle_limit, ift_wait_idle_status);
    ift_wait_idle_served = ift_wait_idle_served + 1;
  end
end

integer ift_fill_requests = 0;
integer ift_fill_served = 0;
integer ift_fill_g;
longint ift_fill_seed;

task automatic ift_fill(input integer g, input longint seed);
  ift_fill_g = g;
  ift_fill_seed = seed;
  ift_fill_requests = ift_fill_requests + 1;
  wait (ift_fill_served == ift_fill_requests);
endtask

initial begin : ift_fill_server
  forever begin
    wait (ift_fill_requests != ift_fill_served);
    ift_fill_body(ift_fill_g, ift_fill_seed);
    ift_fill_served = ift_fill_served + 1;
  end
end

integer ift_check_restored_requests = 0;
integer ift_check_restored_served = 0;
integer ift_check_restored_g;
string ift_check_restored_what;
integer ift_check_restored_differing;

task automatic ift_check_restored(input integer g, input string what, output integer differing);
  ift_check_restored_g = g;
  ift_check_restored_what = what;
  ift_check_restored_requests = ift_check_restored_requests + 1;
  wait (ift_check_restored_served == ift_check_restored_requests);
  differing = ift_check_restored_differing;
endtask

initial begin : ift_check_restored_server
  forever begin
    wait (ift_check_restored_requests != ift_check_restored_served);
    ift_check_restored_body(ift_check_restored_g, ift_check_restored_what, ift_check_restored_differing);
    ift_check_restored_served = ift_check_restored_served + 1;
  end
end

integer ift_check_outcome_requests = 0;
integer ift_check_outcome_served = 0;
integer ift_check_outcome_g;
integer ift_check_outcome_expected;
integer ift_check_outcome_count_before;
string ift_check_outcome_what;

task automatic ift_check_outcome(input integer g, input integer expected, input integer count_before, input string what);
  ift_check_outcome_g = g;
  ift_check_outcome_expected = expected;
  ift_check_outcome_count_before = count_before;
  ift_check_outcome_what = what;
  ift_check_outcome_requests = ift_check_outcome_requests + 1;
  wait (ift_check_outcome_served == ift_check_outcome_requests);
endtask

initial begin : ift_check_outcome_server
  forever begin
    wait (ift_check_outcome_requests != ift_check_outcome_served);
    ift_check_outcome_body(ift_check_outcome_g, ift_check_outcome_expected, ift_check_outcome_count_before, ift_check_outcome_what);
    ift_check_outcome_served = ift_check_outcome_served + 1;
  end
end

integer ift_record_time_requests = 0;
integer ift_record_time_served = 0;
integer ift_record_time_g;
string ift_record_time_what;

task automatic ift_record_time(input integer g, input string what);
  ift_record_time_g = g;
  ift_record_time_what = what;
  ift_record_time_requests = ift_record_time_requests + 1;
  wait (ift_record_time_served == ift_record_time_requests);
endtask

initial begin : ift_record_time_server
  forever begin
    wait (ift_record_time_requests != ift_record_time_served);
    ift_record_time_body(ift_record_time_g, ift_record_time_what);
    ift_record_time_served = ift_record_time_served + 1;
  end
end

integer ift_record_latency_requests = 0;
integer ift_record_latency_served = 0;
integer ift_record_latency_g;
longint ift_record_latency_from_edge;
string ift_record_latency_what;

task automatic ift_record_latency(input integer g, input longint from_edge, input string what);
  ift_record_latency_g = g;
  ift_record_latency_from_edge = from_edge;
  ift_record_latency_what = what;
  ift_record_latency_requests = ift_record_latency_requests + 1;
  wait (ift_record_latency_served == ift_record_latency_requests);
endtask

initial begin : ift_record_latency_server
  forever begin
    wait (ift_record_latency_requests != ift_record_latency_served);
    ift_record_latency_body(ift_record_latency_g, ift_record_latency_from_edge, ift_record_latency_what);
    ift_record_latency_served = ift_record_latency_served + 1;
  end
end

integer ift_case_requests = 0;
integer ift_case_served = 0;
integer ift_case_g;
longint ift_case_seed;
integer ift_case_delay;
integer ift_case_stop;
integer ift_case_at;
logic [WIR_W-1:0] ift_case_instruction;
integer ift_case_expected;
string ift_case_what;

task automatic ift_case(input integer g, input longint seed, input integer delay, input integer stop, input integer at, input logic [WIR_W-1:0] instruction, input integer expected, input string what);
  ift_case_g = g;
  ift_case_seed = seed;
  ift_case_delay = delay;
  ift_case_stop = stop;
  ift_case_at = at;
  ift_case_instruction = instruction;
  ift_case_expected = expected;
  ift_case_what = what;
  ift_case_requests = ift_case_requests + 1;
  wait (ift_case_served == ift_case_requests);
endtask

initial begin : ift_case_server
  forever begin
    wait (ift_case_requests != ift_case_served);
    ift_case_body(ift_case_g, ift_case_seed, ift_case_delay, ift_case_stop, ift_case_at, ift_case_instruction, ift_case_expected, ift_case_what);
    ift_case_served = ift_case_served + 1;
  end
end

integer ift_lost_release_requests = 0;
integer ift_lost_release_served = 0;
integer ift_lost_release_g;
integer ift_lost_release_c;
string ift_lost_release_what;

task automatic ift_lost_release(input integer g, input integer c, input string what);
  ift_lost_release_g = g;
  ift_lost_release_c = c;
  ift_lost_release_what = what;
  ift_lost_release_requests = ift_lost_release_requests + 1;
  wait (ift_lost_release_served == ift_lost_release_requests);
endtask

initial begin : ift_lost_release_server
  forever begin
    wait (ift_lost_release_requests != ift_lost_release_served);
    ift_lost_release_body(ift_lost_release_g, ift_lost_release_c, ift_lost_release_what);
    ift_lost_release_served = ift_lost_release_served + 1;
  end
end

integer ift_case_finish_requests = 0;
integer ift_case_finish_served = 0;
integer ift_case_finish_g;
integer ift_case_finish_falls_before;
integer ift_case_finish_count_before;
integer ift_case_finish_expected;
string ift_case_finish_what;

task automatic ift_case_finish(input integer g, input integer falls_before, input integer count_before, input integer expected, input string what);
  ift_case_finish_g = g;
  ift_case_finish_falls_before = falls_before;
  ift_case_finish_count_before = count_before;
  ift_case_finish_expected = expected;
  ift_case_finish_what = what;
  ift_case_finish_requests = ift_case_finish_requests + 1;
  wait (ift_case_finish_served == ift_case_finish_requests);
endtask

initial begin : ift_case_finish_server
  forever begin
    wait (ift_case_finish_requests != ift_case_finish_served);
    ift_case_finish_body(ift_case_finish_g, ift_case_finish_falls_before, ift_case_finish_count_before, ift_case_finish_expected, ift_case_finish_what);
    ift_case_finish_served = ift_case_finish_served + 1;
  end
end
// Tests

// Fault-free test of one memory of each shape, run to its end
task automatic test_ift_pass();
  integer g;
  for (int s = 0; s < 4; s = s + 1) begin
    g = ift_memory(s);
    if (g < 0) continue;
    ift_begin(64'd1 << g);
    ift_case(g, 64'h5EED_0000 + s, 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, $sformatf("%s pass", shape_name(s)));
  end
  ift_figures();
endtask

// Preemption one cycle after the grant and inside every element of one shape
task automatic test_ift_preempt(input integer shape);
  integer g;
  integer elements;
  integer at;
  g = ift_memory(shape);
  ift_begin(64'd1 << g);
  ift_case(g, 64'h7100, 1, STOP_PREEMPT, -1, WIR_BYPASS, IFT_OUT_PREEMPTED, "preemption one cycle after the grant");
  elements = ift_rom(g) ? 2 : TMC_ELEMS;
  for (int e = 0; e < elements; e = e + 1) begin
    at = ift_element_start(g, e) + (ift_element_start(g, e + 1) - ift_element_start(g, e)) / 3 + 1;
    ift_case(g, 64'h7200 + e, 3, STOP_PREEMPT, at, WIR_BYPASS, IFT_OUT_PREEMPTED,
             $sformatf("preemption in element %0d", e));
  end
  ift_figures();
endtask

// Abort before the grant, in the prediction pass, both halves of the test pass and the last element
task automatic test_ift_abort(input integer shape);
  integer g;
  integer elements[$];
  integer at;
  g = ift_memory(shape);
  ift_begin(64'd1 << g);
  ift_configure(64'd1 << g, 400);
  ift_case(g, 64'h8100, -1, STOP_ABORT, 0, WIR_BYPASS, IFT_OUT_ABORTED, "abort before the grant");
  ift_configure(64'd1 << g, IFT_WAIT_DEFAULT);
  if (ift_rom(g)) elements = '{0, 1};
  else elements = '{1, 5, 6, 7, 8, 9};
  foreach (elements[n]) begin
    at = ift_element_start(g, elements[n]) + (ift_element_start(g, elements[n] + 1) - ift_element_start(g, elements[n])) / 3 + 1;
    ift_case(g, 64'h8200 + n, 2, STOP_ABORT, at, WIR_BYPASS, IFT_OUT_ABORTED,
             $sformatf("abort in element %0d", elements[n]));
  end
  ift_figures();
endtask

// WS_SAFE, WS_CLAMP and WS_INTEST in the prediction pass, the test pass and the last element
task automatic test_ift_hold(input integer shape);
  integer g;
  integer at;
  logic [WIR_W-1:0] instructions[$];
  integer elements[$];
  g = ift_memory(shape);
  ift_begin(64'd1 << g);
  instructions = shape == SHAPE_S72 ? '{WIR_SAFE, WIR_CLAMP, WIR_INTEST} : '{WIR_SAFE, WIR_CLAMP};
  elements = ift_rom(g) ? '{0} : '{2, 6, 9};
  foreach (instructions[i]) foreach (elements[n]) begin
    at = ift_element_start(g, elements[n]) + (ift_element_start(g, elements[n] + 1) - ift_element_start(g, elements[n])) / 8 + 1;
    ift_case(g, 64'h9000 + 16 * i + n, 2, STOP_HOLD, at, instructions[i],
             !ift_rom(g) && elements[n] >= TMC_FIRST_TEST && elements[n] < TMC_ELEMS - 1 ? IFT_OUT_LOST : IFT_OUT_ABORTED,
             $sformatf("%s in element %0d", ift_instruction_name(instructions[i]), elements[n]));
  end
endtask

// Core reset before the grant, in each pass and in the last element, then a functional access
task automatic test_ift_reset(input integer shape);
  integer g;
  integer elements[$];
  integer at;
  g = ift_memory(shape);
  ift_begin(64'd1 << g);
  ift_configure(64'd1 << g, 400);
  ift_case(g, 64'hA100, -1, STOP_RESET, 0, WIR_BYPASS, IFT_OUT_NONE, "rst_n before the grant");
  elements = ift_rom(g) ? '{0, 1} : '{2, 6, 9};
  foreach (elements[n]) begin
    ift_begin(64'd1 << g);
    at = ift_element_start(g, elements[n]) + (ift_element_start(g, elements[n] + 1) - ift_element_start(g, elements[n])) / 3 + 1;
    ift_case(g, 64'hA200 + n, 2, STOP_RESET, at, WIR_BYPASS, IFT_OUT_NONE,
             $sformatf("rst_n in element %0d", elements[n]));
  end
endtask

// No grant: the request stays high exactly WAIT cycles, then the next memory is tested
task automatic test_ift_no_grant();
  integer first;
  integer second;
  integer count_before;
  integer falls_before;
  bit fell;
  ift_status_t status;
  first = ift_memory(SHAPE_S72);
  second = ift_memory(SHAPE_S32);
  ift_begin(64'd1 << first | 64'd1 << second);
  for (int n = 0; n < 3; n = n + 1) begin
    integer wait_cycles;
    wait_cycles = n == 0 ? 100 : n == 1 ? 1 : 0;
    ift_configure(64'd1 << first, wait_cycles);
    u_ift.set_grant(first, -1);
    ift_count(count_before);
    falls_before = u_ift.falls[first];
    ift_kick();
    ift_wait_fall(first, falls_before, 2000, fell);
    if (!fell) fail($sformatf("WAIT %0d: request not withdrawn", wait_cycles));
    check_eq($sformatf("WAIT %0d: cycles the request stayed high", wait_cycles), u_ift.fall_edge[first] - u_ift.rise_edge[first],
             wait_cycles == 0 ? 1 : wait_cycles);
    ift_check_outcome(first, IFT_OUT_NOT_GRANTED, count_before, $sformatf("WAIT %0d", wait_cycles));
    if (u_ift.active_seen[first]) fail($sformatf("WAIT %0d: memory isolated without a grant", wait_cycles));
  end

  // The next tick goes on with the next eligible memory
  ift_configure(64'd1 << first | 64'd1 << second, IFT_WAIT_DEFAULT);
  u_ift.set_grant(second, 1);
  ift_case(second, 64'hB100, 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "next memory after a memory not granted");
  ift_status(status);
  check_eq("memory tested after the one not granted", status.memory, second);
endtask

// Grant one cycle after the request, one before and at the last edge of the wait, and one too late
task automatic test_ift_grant_edges();
  integer g;
  integer wait_cycles;
  integer count_before;
  integer falls_before;
  bit fell;
  g = ift_memory(SHAPE_S32);
  wait_cycles = IFT_WAIT_DEFAULT;
  ift_begin(64'd1 << g);
  ift_case(g, 64'hC100, 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "grant one cycle after the request");
  check_eq("grant edge after the request", u_ift.grant_edge[g] - u_ift.rise_edge[g], 1);
  ift_case(g, 64'hC200, wait_cycles - 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "grant one cycle before the wait expires");
  check_eq("grant edge after the request", u_ift.grant_edge[g] - u_ift.rise_edge[g], wait_cycles - 1);
  ift_case(g, 64'hC300, wait_cycles, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "grant at the last edge of the wait");
  check_eq("grant edge after the request", u_ift.grant_edge[g] - u_ift.rise_edge[g], wait_cycles);

  // A grant that rises at the edge at which the request falls is ignored
  ift_fill(g, 64'hC400);
  u_ift.set_grant(g, -1);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  ift_kick();
  ift_wait_rise(g);

  // Raise the grant at the edge at which the request falls
  while (u_ift.now < u_ift.rise_edge[g] + wait_cycles) @(posedge clk);
  #1;
  u_ift.force_grant(g, 1'b1);
  ift_wait_fall(g, falls_before, 2000, fell);
  clk_wait(IFT_SETTLE);
  if (!fell) fail("late grant: request not withdrawn");
  check_eq("late grant: cycles the request stayed high", u_ift.fall_edge[g] - u_ift.rise_edge[g], wait_cycles);
  if (u_ift.active_seen[g] || test_active[g]) fail("late grant: memory isolated");
  u_ift.release_grant(g);
  ift_check_outcome(g, IFT_OUT_NOT_GRANTED, count_before, "late grant");
endtask

// A grant that is high when the request is due holds the request back
task automatic test_ift_grant_early();
  integer g;
  integer count_before;
  integer falls_before;
  longint release_edge;
  bit fell;
  g = ift_memory(SHAPE_S32);
  ift_begin(64'd1 << g);
  ift_configure(64'd1 << g, 300);
  ift_fill(g, 64'hD100);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.force_grant(g, 1'b1);
  clk_wait(2);
  ift_kick();
  clk_wait(100);
  if (u_ift.rise_edge[g] >= 0) fail("request rose while the grant was high");
  @(posedge clk);
  #1;
  u_ift.set_grant(g, 2);
  release_edge = u_ift.now + 1;
  while (u_ift.rise_edge[g] < 0 && u_ift.now < release_edge + 100) @(posedge clk);
  if (u_ift.rise_edge[g] < 0) fail("no request after the grant fell");
  else check_eq("request after the early grant fell", u_ift.rise_edge[g], release_edge);
  ift_case_finish(g, falls_before, count_before, IFT_OUT_PASS, "request held back by an early grant");

  // A grant that stays high past the wait ends the test without a request
  ift_fill(g, 64'hD200);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.force_grant(g, 1'b1);
  clk_wait(2);
  ift_kick();
  clk_wait(600);
  if (u_ift.falls[g] != falls_before || ift_req[g] !== 1'b0) fail("request rose under a grant held high");
  ift_check_outcome(g, IFT_OUT_NOT_GRANTED, count_before, "grant held high past the wait");
  u_ift.release_grant(g);
endtask

// Finish a test already started: wait for the fall, then check outcome and contents
task automatic ift_case_finish_body(input integer g, input integer falls_before, input integer count_before,
                               input integer expected, input string what);
  integer differing;
  bit fell;
  ift_wait_fall(g, falls_before, 4 * ift_time_bound(g) + 4 * IFT_TICK, fell);
  if (!fell) fail($sformatf("%s: ift_req did not fall", what));
  ift_check_outcome(g, expected, count_before, what);
  ift_check_restored(g, what, differing);
endtask

// Period ticks, kicks and ENABLE
task automatic test_ift_period();
  integer g;
  longint write_start;
  longint first_rise;
  integer falls_before;
  bit fell;
  g = ift_memory(SHAPE_S32);
  ift_begin(64'd1 << g);
  u_ift.set_grant(g, 1);

  // Ticks every PERIOD units after the ENABLE write; the first pick after rst_n starts at memory 0
  ift_write(REG_IFT_PERIOD, 1, "IFT_PERIOD");
  ift_fill(g, 64'hE100);
  write_start = u_ift.now;
  ift_write(REG_IFT_CTRL, 32'd1 << IFT_CTRL_ENABLE_BIT, "IFT_CTRL.ENABLE");
  while (u_ift.rise_edge[g] < 0 && u_ift.now < write_start + 2 * IFT_TICK) @(posedge clk);
  first_rise = u_ift.rise_edge[g];
  note($sformatf("first request %0d cycles after the ENABLE write started", first_rise - write_start));
  if (first_rise < write_start + IFT_TICK + 3 + g || first_rise > write_start + IFT_TICK + 3 + g + 4)
    fail($sformatf("first tick's request %0d cycles after the ENABLE write, expected %0d plus the write",
                   first_rise - write_start, IFT_TICK + 3 + g));
  falls_before = u_ift.falls[g];
  ift_wait_fall(g, falls_before, 2 * ift_time_bound(g), fell);
  ift_fill(g, 64'hE200);
  while (u_ift.rise_edge[g] == first_rise || u_ift.rise_edge[g] < 0) begin
    @(posedge clk);
    if (u_ift.now > first_rise + 2 * IFT_TICK) break;
  end
  check_eq("cycles between the requests of two ticks", u_ift.rise_edge[g] - first_rise, IFT_TICK + NM - 1 - g);
  falls_before = u_ift.falls[g];
  ift_wait_fall(g, falls_before, 2 * ift_time_bound(g), fell);

  // PERIOD 0 stops the ticks, a kick still tests
  ift_write(REG_IFT_PERIOD, 0, "IFT_PERIOD");
  falls_before = u_ift.falls[g];
  clk_wait(2 * IFT_TICK);
  check_eq("requests with PERIOD 0", u_ift.falls[g] - falls_before, 0);
  ift_fill(g, 64'hE300);
  write_start = u_ift.now;
  ift_kick();
  while (u_ift.rise_edge[g] < write_start && u_ift.now < write_start + 100) @(posedge clk);
  note($sformatf("request %0d cycles after the KICK write started", u_ift.rise_edge[g] - write_start));
  if (u_ift.rise_edge[g] < write_start + 3 + NM - 1 || u_ift.rise_edge[g] > write_start + 3 + NM - 1 + 4)
    fail($sformatf("kick's request %0d cycles after the write, expected %0d plus the write", u_ift.rise_edge[g] - write_start,
                   3 + NM - 1));
  ift_wait_fall(g, falls_before, 2 * ift_time_bound(g), fell);

  // KICK without ENABLE does nothing, and clearing ENABLE stops the timer
  ift_write(REG_IFT_CTRL, 0, "IFT_CTRL");
  falls_before = u_ift.falls[g];
  ift_write(REG_IFT_CTRL, 32'd1 << IFT_CTRL_KICK_BIT, "IFT_CTRL.KICK alone");
  ift_write(REG_IFT_PERIOD, 1, "IFT_PERIOD");
  clk_wait(IFT_TICK + 1000);
  check_eq("requests with ENABLE clear", u_ift.falls[g] - falls_before + (ift_req[g] === 1'b1), 0);
  ift_write(REG_IFT_PERIOD, 0, "IFT_PERIOD");
endtask

// Round robin over the eligible mask, starting after the last memory tested
task automatic test_ift_round_robin();
  logic [63:0] eligible;
  integer expected[$];
  integer falls_before[0:63];
  integer picked;
  ift_status_t status;
  eligible = '0;
  for (int g = 0; g < NM; g = g + 1) if (g != ift_memory(SHAPE_S32)) eligible[g] = 1'b1;
  ift_begin(eligible);
  ift_configure(eligible, 8);
  for (int g = 0; g < NM; g = g + 1) u_ift.set_grant(g, -1);
  expected = '{};
  for (int round = 0; round < 2; round = round + 1)
    for (int g = 0; g < NM; g = g + 1) if (eligible[g]) expected.push_back(g);
  foreach (expected[n]) begin
    for (int g = 0; g < NM; g = g + 1) falls_before[g] = u_ift.falls[g];
    ift_kick();
    ift_wait_idle(2000, status);
    check_eq($sformatf("pick %0d: IFT_STATUS.MEMORY", n), status.memory, expected[n]);
    check_eq($sformatf("pick %0d: outcome", n), status.outcome, IFT_OUT_NOT_GRANTED);
    picked = 0;
    for (int g = 0; g < NM; g = g + 1)
      if (u_ift.falls[g] != falls_before[g]) begin
        picked = picked + 1;
        if (g != expected[n]) fail($sformatf("pick %0d: memory %0d requested, expected %0d", n, g, expected[n]));
      end
    check_eq($sformatf("pick %0d: requests", n), picked, 1);
    ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
  end

  // No eligible memory: BUSY falls and nothing else changes
  ift_configure(64'd0, 8);
  ift_kick();
  ift_wait_idle(2000, status);
  check_eq("empty mask: IFT_STATUS.MEMORY", status.memory, expected[expected.size()-1]);
endtask

// Run start, fuse programming and REPAIR_SEL refused while a test is in progress
task automatic test_ift_refused();
  integer g;
  logic [31:0] word;
  ift_status_t status;
  g = ift_memory(SHAPE_S72);
  ift_begin(64'd1 << g);
  ift_configure(64'd1 << g, 3000);
  u_ift.set_grant(g, -1);
  reg_write(PATH_APB, 0, REG_RUN_SEL0, 32'd1 << ift_memory(SHAPE_S32), 1'b0, "RUN_SEL0");
  reg_write(PATH_APB, 0, REG_RUN_SEL1, 32'd0, 1'b0, "RUN_SEL1");
  ift_kick();
  ift_wait_rise(g);
  for (int n = 0; n < 2; n = n + 1) begin
    string when;
    when = n == 0 ? "while waiting for the grant" : "during the test";
    if (n == 1) begin
      ift_fill(g, 64'hF100);
      ift_configure(64'd1 << g, IFT_WAIT_DEFAULT);
      u_ift.set_grant(g, 1);
      ift_kick();
      ift_wait_ops(g, 100);
    end
    ift_write_refused(REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, $sformatf("RUN_CTRL.START %s", when));
    ift_read(REG_RUN_ERR, word);
    check_eq($sformatf("RUN_ERR after a start %s", when), word[RUN_ERR_W-1:0], RUN_ERR_INFIELD);
    ift_write_refused(REG_FUSE_CTRL, 32'd1 << FUSE_CTRL_PROGRAM_BIT, $sformatf("FUSE_CTRL %s", when));
    ift_write_refused(REG_REPAIR_SEL, 32'd1 << RSEL_GO_BIT, $sformatf("REPAIR_SEL %s", when));
    ift_read(REG_RUN_ERR, word);
    check_eq($sformatf("RUN_ERR after FUSE_CTRL and REPAIR_SEL %s", when), word[RUN_ERR_W-1:0], RUN_ERR_INFIELD);
    ift_read(REG_STATUS, word);
    check_eq($sformatf("STATUS.BUSY %s", when), word[STATUS_BUSY_LSB+:4], 4'd0);
    check_eq($sformatf("STATUS.FUSE_BUSY %s", when), word[STATUS_FUSE_BUSY_BIT], 1'b0);
    ift_wait_idle(4 * ift_time_bound(g), status);
  end
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");

  // Accepted again once the test is over
  run_start_shapes(64'd1 << ift_memory(SHAPE_S32), ALGO_MATS_PLUS, 1'b0);
  run_wait("start after the in-field test");
endtask

// A memory whose weight exceeds the budget ends NOT_RUN without a request
task automatic test_ift_weight();
  integer g;
  integer count_before;
  ift_write(REG_BUDGET, 14, "BUDGET");
  for (int s = 0; s < 4; s = s + 1) begin
    g = ift_memory(s);
    if (g < 0) continue;
    ift_begin(64'd1 << g);
    ift_write(REG_WEIGHT0, WEIGHT_RESET | 32'hF << (4 * g), "WEIGHT0");
    ift_count(count_before);
    ift_kick();
    ift_check_outcome(g, IFT_OUT_NOT_RUN, count_before, $sformatf("%s weight above the budget", shape_name(s)));
    check_eq("requests of a memory above the budget", u_ift.requests[g], 0);
    ift_write(REG_WEIGHT0, WEIGHT_RESET, "WEIGHT0");
  end
  g = ift_memory(SHAPE_T128);
  ift_begin(64'd1 << g);
  ift_write(REG_WEIGHT0, WEIGHT_RESET | 32'hF << (4 * g), "WEIGHT0");
  ift_write(REG_BUDGET, 15, "BUDGET");
  ift_case(g, 64'h1100, 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "weight equal to the budget");
  ift_write(REG_BUDGET, BUDGET_RESET, "BUDGET");
  ift_write(REG_WEIGHT0, WEIGHT_RESET, "WEIGHT0");
endtask

// A tick in the same cycle as a run start or a FUSE_CTRL write. The write wins there,
// one cycle later it is refused because the test was taken.
task automatic test_ift_tick_meets(input bit fuse);
  integer g;
  integer other;
  integer count_before;
  integer falls_before;
  longint period_start;
  bit error;
  logic [31:0] word;
  ift_status_t status;
  string what;
  what = fuse ? "FUSE_CTRL" : "run start";
  g = ift_memory(SHAPE_S32);
  other = ift_memory(SHAPE_T128);
  for (int offset = -1; offset <= 2; offset = offset + 1) begin
    ift_begin(64'd1 << g);
    u_ift.set_grant(g, 1);
    ift_fill(g, 64'h1200 + offset);
    reg_write(PATH_APB, 0, REG_RUN_SEL0, 32'd1 << other, 1'b0, "RUN_SEL0");
    reg_write(PATH_APB, 0, REG_RUN_SEL1, 32'd0, 1'b0, "RUN_SEL1");
    for (int c = 0; c < NC; c = c + 1)
      reg_write(PATH_APB, 0, ctrl_word(c, CREG_CFG), cluster_algorithm(c, ALGO_MARCH_CM), 1'b0, "CFG");
    ift_write(REG_IFT_CTRL, 32'd1 << IFT_CTRL_ENABLE_BIT, "IFT_CTRL.ENABLE");
    ift_count(count_before);
    falls_before = u_ift.falls[g];

    // Both writes take the same cycles from their start to their effect
    @(negedge clk);
    period_start = u_ift.now;
    ift_write(REG_IFT_PERIOD, 1, "IFT_PERIOD");
    while (u_ift.now < period_start + IFT_TICK + offset) @(negedge clk);
    if (fuse) apb_write({REG_FUSE_CTRL, 2'b00}, 32'd1 << FUSE_CTRL_PROGRAM_BIT, error);
    else apb_write({REG_RUN_CTRL, 2'b00}, 32'd1 << RUN_CTRL_START_BIT, error);
    ift_write(REG_IFT_PERIOD, 0, "IFT_PERIOD");
    note($sformatf("%s %0d cycles from the tick: %s", what, offset, error ? "refused" : "accepted"));
    if (offset <= 1) begin
      if (error) fail($sformatf("%s %0d cycles from the tick refused, expected it to win", what, offset));
      if (ift_req[g] === 1'b1 || u_ift.rise_edge[g] >= 0) fail($sformatf("%s %0d: tick not held back", what, offset));
      if (fuse) wait_fuse_idle(20000);
      else run_wait("run that met the tick");
      ift_write(REG_IRQ_STATUS, (32'd1 << IRQ_IFT_FAIL_BIT) - 1, "IRQ_STATUS");
      if (u_ift.falls[g] != falls_before) fail($sformatf("%s %0d: in-field test ran during the %s", what, offset, what));
      ift_case_finish(g, falls_before, count_before, IFT_OUT_PASS, $sformatf("tick held back by a %s", what));
    end else begin
      if (!error) fail($sformatf("%s %0d cycles after the tick accepted, expected refusal", what, offset));
      if (!fuse) begin
        ift_read(REG_RUN_ERR, word);
        check_eq($sformatf("RUN_ERR of a start %0d cycles after the tick", offset), word[RUN_ERR_W-1:0], RUN_ERR_INFIELD);
      end
      ift_case_finish(g, falls_before, count_before, IFT_OUT_PASS, $sformatf("tick taken before a %s", what));
    end
    ift_write(REG_IFT_CTRL, 0, "IFT_CTRL");
    ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
  end
endtask

// In-field test of a repaired memory, spares in service
task automatic test_ift_repaired();
  integer g;
  integer c;
  logic [255:0] results;
  logic [31:0] word;
  g = ift_memory(SHAPE_S72);
  c = mem_cluster(g);
  mem_clear_all_faults();
  g_s72[0].u_mem.fault_count = 0;
  if (!g_s72[0].u_mem.add_fault("SAF", 'h123, 17, 1, 0, 0, 0, 0)) fail("stuck-at fault not taken");
  g_s72[0].u_mem.apply_stuck();
  for (int n = 0; n < NC; n = n + 1)
    reg_write(PATH_APB, 0, ctrl_word(n, CREG_CFG), cluster_algorithm(n, ALGO_MARCH_CM) | (n == c) << CFG_REPAIR_BIT, 1'b0,
              "CFG");
  reg_write(PATH_APB, 0, REG_RUN_SEL0, 32'd1 << g, 1'b0, "RUN_SEL0");
  reg_write(PATH_APB, 0, REG_RUN_SEL1, 32'd0, 1'b0, "RUN_SEL1");
  reg_write(PATH_APB, 0, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, 1'b0, "RUN_CTRL.START");
  run_wait("repair run");
  read_results(results);
  check_eq("result of the repair run", result_field(results, g), RES_REPAIRED);
  if (m72_rr_valid[1:0] == 2'b00 && m72_cr_valid[1:0] == 2'b00) fail("no spare in service after the repair");
  note($sformatf("spares in service: rows %b columns %b", m72_rr_valid[1:0], m72_cr_valid[1:0]));
  ift_configure(64'd1 << g, IFT_WAIT_DEFAULT);
  ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
  ift_case(g, 64'h1300, 1, STOP_NONE, 0, WIR_BYPASS, IFT_OUT_PASS, "repaired memory");
  ift_case(g, 64'h1301, 2, STOP_PREEMPT, ift_element_start(g, 6) + 100, WIR_BYPASS, IFT_OUT_PREEMPTED,
           "repaired memory, preemption in element 6");
endtask

// Boot results, STATUS, RUN_ERR, the FIFO and REPAIR_STATUS unchanged by in-field tests
task automatic test_ift_results_kept();
  integer faulty;
  logic [31:0] boot_values[$];
  logic [31:0] later_values[$];
  string names[$];
  ift_status_t status;
  faulty = ift_memory(SHAPE_S32);
  mem_clear_all_faults();
  g_s32[0].u_mem.fault_count = 0;
  if (!g_s32[0].u_mem.add_fault("SAF", 'h21, 3, 0, 0, 0, 0, 0)) fail("stuck-at fault not taken");
  g_s32[0].u_mem.apply_stuck();
  run_start_shapes((64'd1 << NM) - 1, ALGO_MARCH_CM, 1'b0);
  run_wait("boot run");
  ift_kept_snapshot(boot_values, names);
  note($sformatf("boot run: RESULT0 0x%08h, STATUS 0x%08h", boot_values[0], boot_values[1]));
  ift_configure((64'd1 << NM) - 1, IFT_WAIT_DEFAULT);
  for (int n = 0; n < NM; n = n + 1) begin
    if (!ift_rom(n)) ift_fill(n, 64'h1400 + n);
    u_ift.set_grant(n, 2);
    ift_kick();
    ift_wait_idle(4 * ift_time_bound(n) + 1000, status);
    note($sformatf("in-field test of memory %0d: %s", status.memory, ift_outcome_name(status.outcome)));
    if (status.memory != n) fail($sformatf("memory %0d tested, expected %0d", status.memory, n));
    if (status.outcome != IFT_OUT_PASS && status.outcome != IFT_OUT_FAIL)
      fail($sformatf("memory %0d ended %s", n, ift_outcome_name(status.outcome)));
  end
  ift_kept_snapshot(later_values, names);
  foreach (names[n]) check_eq($sformatf("%s after the in-field tests", names[n]), later_values[n], boot_values[n]);
endtask

task automatic ift_kept_snapshot(output logic [31:0] values[$], output string names[$]);
  logic [31:0] word;
  values = '{};
  names = '{};
  for (int n = 0; n < NUM_RESULT_REGS; n = n + 1)
    if (8 * n < NM) begin
      ift_read(REG_RESULT0 + n, word);
      values.push_back(word);
      names.push_back($sformatf("RESULT%0d", n));
    end
  ift_read(REG_STATUS, word);
  values.push_back(word);
  names.push_back("STATUS");
  ift_read(REG_RUN_ERR, word);
  values.push_back(word);
  names.push_back("RUN_ERR");
  ift_read(REG_IRQ_STATUS, word);
  values.push_back(word & ((32'd1 << IRQ_IFT_FAIL_BIT) - 1));
  names.push_back("IRQ_STATUS[9:0]");
  for (int c = 0; c < NC; c = c + 1)
    for (int r = 0; r < 4; r = r + 1) begin
      logic [3:0] offset;
      offset = r == 0 ? CREG_DIAG_HEAD : r == 1 ? CREG_DIAG_STATUS : r == 2 ? CREG_READOUT_DATA : CREG_REPAIR_STATUS;
      ift_read(ctrl_word(c, offset), word);
      values.push_back(word);
      names.push_back($sformatf("%s of controller %0d", controller_register_name(offset), c));
    end
endtask

// The checker flags a functional request between the grant and the fall of the request
task automatic test_ift_checker();
  integer g;
  integer flagged;
  integer count_before;
  integer falls_before;
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  g = ift_memory(SHAPE_S32);
  ift_begin(64'd1 << g);
  ift_fill(g, 64'h1500);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.set_grant(g, 20);
  ift_kick();

  // Before the grant: allowed
  ift_wait_rise(g);
  flagged = u_ift.u_checker.window_requests;
  func_read(g, 3, seen, sec, ded);
  check_eq("checker flags before the grant", u_ift.u_checker.window_requests - flagged, 0);

  // After the grant: flagged, and dropped by the isolated collar
  ift_wait_ops(g, 50);
  u_ift.u_checker.window_expected = 1'b1;
  func_read(g, 3, seen, sec, ded);
  func_write(g, 4, random_word(g));
  u_ift.u_checker.window_expected = 1'b0;
  check_eq("checker flags after the grant", u_ift.u_checker.window_requests - flagged, 2);
  ift_case_finish(g, falls_before, count_before, IFT_OUT_PASS, "test with functional requests dropped");

  // After the fall of the request: allowed
  flagged = u_ift.u_checker.window_requests;
  func_read(g, 3, seen, sec, ded);
  check_eq("functional read after the fall", seen, ift_saved[3]);
  check_eq("checker flags after the fall", u_ift.u_checker.window_requests - flagged, 0);
endtask

// Cases of the reference model

localparam string IFT_CASES_FILE = "dv/tests/cases/infield_cases.txt";
localparam integer IFT_CASE_DELAY = 2;
localparam integer IFT_CAUSES = 3;
localparam integer IFT_TCK_CYCLES = 9;

// Timeline of the memory's ops at its port, from a test run to its end, and the
// cycles from the start of the kick write to the first op
longint ift_op_time[0:14*IFT_MAX_WORDS-1];
integer ift_timeline_memory;
longint ift_kick_to_first;

// Cycles from an event to the issue of the op the controller sees it at, per cause
longint ift_reaction[0:IFT_CAUSES-1];
bit ift_reaction_known[0:IFT_CAUSES-1];
integer ift_cases_run;
integer ift_cases_failed;
integer ift_case_stages[0:63];

function automatic integer ift_cause_index(input string cause);
  ift_cause_index = cause == "preempt" ? 0 : cause == "abort" ? 1 : 2;
endfunction

// Start a test with the kick write at edge index kick_edge
task automatic ift_kick_at(input longint kick_edge);
  while (u_ift.now < kick_edge) @(negedge clk);
  ift_kick();
endtask

// Keep the timeline of a test that ran to its end
task automatic ift_take_timeline(input integer g, input longint kick_edge);
  for (int p = 0; p < ift_ops_total(g); p = p + 1) ift_op_time[p] = u_ift.op_edge[p] - u_ift.op_edge[0];
  ift_timeline_memory = g;
  ift_kick_to_first = u_ift.op_edge[0] - kick_edge;
endtask

// Fire one event at edge index when, for a hold at the tck rising edge of that index
task automatic ift_fire(input integer g, input integer cause, input longint when);
  integer c;
  c = mem_cluster(g);
  case (cause)
    0: u_ift.set_preempt_edge(g, when);
    1: begin
      while (u_ift.now < when) @(negedge clk);
      ift_write(REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + c), "RUN_CTRL.ABORT");
    end
    default: begin
      while (u_ift.now < when) @(posedge tck);
      if (u_ift.now != when) fail($sformatf("hold aimed at edge %0d, tck rose at %0d", when, u_ift.now));
      u_ift.hold_expected[g] = 1'b1;
      ift_hold(c, WIR_SAFE);
    end
  endcase
endtask

// First kick edge from earliest whose event for op position lands on a tck rising edge
function automatic longint ift_hold_kick(input longint earliest, input integer position, input longint tck_phase);
  longint fire;
  ift_hold_kick = earliest;
  for (int k = 0; k < IFT_TCK_CYCLES; k = k + 1) begin
    fire = earliest + k + ift_kick_to_first + ift_op_time[position] - ift_reaction[2];
    if (fire % IFT_TCK_CYCLES == tck_phase) ift_hold_kick = earliest + k;
  end
endfunction

// Measure the reaction of a cause with a stop inside element 2 (element 0 on a ROM), where the test ends at the next op
task automatic ift_calibrate(input integer g, input integer cause, input longint tck_phase);
  longint kick_edge;
  longint fire;
  integer target;
  integer falls_before;
  integer count_before;
  integer seen;
  bit fell;
  target = ift_rom(g) ? ift_words(g) / 2 : 2 * ift_words(g) + ift_words(g) / 2;
  ift_fill_if_sram(g, 64'hCA11 + cause);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.set_grant(g, IFT_CASE_DELAY);
  @(negedge clk);
  kick_edge = u_ift.now + 2;
  if (cause == 2) begin
    ift_reaction[2] = 0;
    kick_edge = ift_hold_kick(kick_edge, target, tck_phase);
  end
  ift_kick_at(kick_edge);
  fire = kick_edge + ift_kick_to_first + ift_op_time[target];
  if (cause == 2) fire = fire - ((fire - tck_phase) % IFT_TCK_CYCLES);
  ift_fire(g, cause, fire);
  ift_wait_fall(g, falls_before, 4 * ift_time_bound(g), fell);
  u_ift.set_preempt_edge(g, -1);
  if (!fell) fail("calibration: ift_req did not fall");
  if (cause == 2) begin
    clk_wait(IFT_SETTLE);
    ift_release_hold(mem_cluster(g));
    u_ift.hold_expected[g] = 1'b0;
  end
  seen = u_ift.ops[g];
  ift_reaction[cause] = kick_edge + ift_kick_to_first + ift_op_time[seen] - fire;
  ift_reaction_known[cause] = 1'b1;
  note($sformatf("%s reaction: %0d cycles from the event to the issue of the op it stops (op %0d)",
                 cause == 0 ? "preemption" : cause == 1 ? "abort" : "hold", ift_reaction[cause], seen));
  ift_check_outcome(g, cause == 0 ? IFT_OUT_PREEMPTED : IFT_OUT_ABORTED, count_before, "calibration");
  ift_check_restored(g, "calibration", seen);
endtask

task automatic ift_fill_if_sram(input integer g, input longint seed);
  if (!ift_rom(g)) ift_fill(g, seed);
endtask

// Add one fault line of the case file to its memory
task automatic ift_add_fault(input integer g, input string line);
  integer index;
  integer address;
  integer bit_index;
  integer value;
  integer trigger;
  integer other_address;
  integer other_bit;
  integer cycles;
  string kind;
  bit taken;
  if ($sscanf(line, "fault %d %s %h %d %d %d %h %d %d", index, kind, address, bit_index, value, trigger, other_address,
              other_bit, cycles) != 9 || index != g) begin
    fail($sformatf("bad fault line for memory %0d: %s", g, line));
    return;
  end
  case (mem_shape(g))
    SHAPE_S72: taken = g_s72[0].u_mem.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
    SHAPE_T128: taken = g_t128[0].u_mem.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
    default: taken = g_s32[0].u_mem.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
  endcase
  if (!taken) fail($sformatf("memory %0d cannot take fault line: %s", g, line));
endtask

// Run one case of the file, given as its lines
task automatic ift_run_case(input string lines[$], input longint tck_phase);
  string name;
  string outcome_name;
  string cause_name;
  string kind;
  integer g;
  integer code;
  integer position;
  integer last;
  integer changed;
  integer differing;
  integer count_before;
  integer falls_before;
  integer cause;
  integer address;
  integer bit_index;
  integer value;
  integer other;
  integer n;
  longint seed;
  longint kick_edge;
  longint fire;
  integer aim;
  logic [31:0] digest;
  logic [MAX_DW-1:0] word;
  ift_status_t status;
  bit stopped;
  bit has_words;
  bit fell;

  if ($sscanf(lines[0], "case %s %d %d %s %d", name, g, seed, outcome_name, code) != 5) begin
    fail($sformatf("bad case line: %s", lines[0]));
    return;
  end
  if (ift_outcome_code(outcome_name) != code)
    fail($sformatf("case %s: outcome %s has code %0d in the case file and %0d in the header", name, outcome_name,
                   code, ift_outcome_code(outcome_name)));
  note($sformatf("case %s: memory %0d, seed %0d, expected %s", name, g, seed, outcome_name));
  ift_cases_run = ift_cases_run + 1;
  n = errors;

  // Faults, then the fill
  mem_clear_faults(g);
  if (ift_rom(g)) rom_clear_faults();
  stopped = 1'b0;
  has_words = 1'b0;
  last = -2;
  foreach (lines[i]) begin
    if (lines[i].substr(0, 5) == "fault ") ift_add_fault(g, lines[i]);
    if (lines[i].substr(0, 6) == "rfault ") begin
      void'($sscanf(lines[i], "rfault %s %h %d %d %h", kind, address, bit_index, value, other));
      rom_inject(kind, address, bit_index, value, other);
    end
    if ($sscanf(lines[i], "stop %s %d", cause_name, position) == 2) stopped = 1'b1;
    if ($sscanf(lines[i], "last %d", last) == 1) ;
    if ($sscanf(lines[i], "words %h %d", digest, changed) == 2) has_words = 1'b1;
  end
  ift_fill_if_sram(g, seed);
  ift_count(count_before);
  falls_before = u_ift.falls[g];
  u_ift.set_grant(g, IFT_CASE_DELAY);
  u_ift.track = g;

  // Aim the stop from the timeline of a full test
  @(negedge clk);
  kick_edge = u_ift.now + 2;
  fire = -1;
  if (stopped) begin
    cause = ift_cause_index(cause_name);
    if (ift_timeline_memory != g) begin
      fail($sformatf("case %s: no full test of memory %0d before its stop cases", name, g));
      return;
    end
    if (!ift_reaction_known[cause]) begin
      ift_calibrate(g, cause, tck_phase);
      ift_fill_if_sram(g, seed);
      ift_count(count_before);
      falls_before = u_ift.falls[g];
      @(negedge clk);
      kick_edge = u_ift.now + 2;
    end

    // Aim a hold by the first op missing at the port. The ops of the L - 1 cycles
    // before the stop are dropped on the spine, so that op is L - 1 ahead of the
    // op in the issue register.
    aim = position;
    if (cause == 2) aim = position - (ift_case_stages[g] - 1);
    if (aim < 0) aim = 0;
    if (cause == 2) kick_edge = ift_hold_kick(kick_edge, aim, tck_phase);
    fire = kick_edge + ift_kick_to_first + ift_op_time[aim] - ift_reaction[cause];
  end
  ift_kick_at(kick_edge);
  if (stopped) ift_fire(g, cause, fire);

  // End of the test
  if (outcome_name == "LOST") begin
    ift_lost_release(g, mem_cluster(g), name);
    u_ift.hold_expected[g] = 1'b0;
  end else begin
    ift_wait_fall(g, falls_before, 4 * ift_time_bound(g), fell);
    if (!fell) fail($sformatf("case %s: ift_req did not fall", name));
    if (stopped && cause == 2) begin
      clk_wait(IFT_SETTLE);
      ift_release_hold(mem_cluster(g));
      u_ift.hold_expected[g] = 1'b0;
    end
    ift_check_outcome(g, code, count_before, name);

    // Acknowledge an unexpected loss so that the next case starts clean
    ift_status(status);
    if (status.lost) begin
      note($sformatf("case %s: ended LOST, LOSS_ACK written before the next case", name));
      ift_loss_ack();
      ift_wait_idle(200, status);
      ift_write(REG_IRQ_STATUS, '1, "IRQ_STATUS");
    end
  end
  u_ift.set_preempt_edge(g, -1);

  // Last op at the port, and for a full test its timeline
  check_eq($sformatf("case %s: test ops at the port", name), u_ift.ops[g], last + 1);
  if (!stopped && code != IFT_OUT_LOST) begin
    ift_record_time(g, name);
    if (u_ift.ops[g] == ift_ops_total(g)) ift_take_timeline(g, kick_edge);
  end
  if (stopped && (cause == 0 || cause == 1)) ift_record_latency(g, cause == 0 ? u_ift.preempt_edge[g] : fire, name);
  if (stopped) u_ift.cover_stop(cause == 0 ? 0 : cause == 1 ? 1 : 2, ift_phase_of(g, ift_element_of(g, position)));

  // Words at the end
  if (has_words) begin
    differing = 0;
    for (int a = 0; a < ift_words(g); a = a + 1) if (ift_raw(g, a) !== ift_saved[a]) differing = differing + 1;
    check_eq($sformatf("case %s: words that differ from the fill", name), differing, changed);
    check_eq($sformatf("case %s: digest of the memory", name), ift_digest(g), digest);
    foreach (lines[i])
      if ($sscanf(lines[i], "word %h %h", address, word) == 2)
        check_eq($sformatf("case %s: word 0x%0h", name, address), ift_raw(g, address), word);
    if (changed == 0 && !stopped) ift_check_restored(g, name, differing);
    else if (changed == 0) ift_check_restored(g, name, differing);
  end
  if (errors != n) ift_cases_failed = ift_cases_failed + 1;
  mem_clear_faults(g);
  if (ift_rom(g)) rom_clear_faults();
endtask

// Every case whose name starts with prefix
task automatic test_ift_cases(input string prefix);
  integer fd;
  integer g;
  integer stages;
  integer bound;
  integer latency;
  integer first;
  integer final_position;
  longint tck_phase;
  string line;
  string shape;
  string lines[$];
  bit in_case;
  ift_cases_run = 0;
  ift_cases_failed = 0;
  ift_timeline_memory = -1;
  for (int c = 0; c < IFT_CAUSES; c = c + 1) ift_reaction_known[c] = 1'b0;
  @(posedge tck);
  tck_phase = u_ift.now % IFT_TCK_CYCLES;
  fd = $fopen(IFT_CASES_FILE, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", IFT_CASES_FILE));
    return;
  end
  in_case = 1'b0;
  while ($fgets(line, fd) > 0) begin
    line = line.substr(0, line.len() - 2);
    if ($sscanf(line, "memory %d %s %d %d %d %d %d", g, shape, stages, bound, latency, first, final_position) == 7) begin
      if (g < NM && bound != ift_time_bound(g))
        fail($sformatf("memory %0d: test-time bound %0d in the case file, %0d from the specification", g, bound,
                       ift_time_bound(g)));
      if (g < NM && latency != ift_latency_bound(g))
        fail($sformatf("memory %0d: latency bound %0d in the case file, %0d from the specification", g, latency,
                       ift_latency_bound(g)));
      if (g >= 0 && g < 64) ift_case_stages[g] = stages;
    end
    if (line.substr(0, 4) == "case ") begin
      lines = '{};
      in_case = 1'b1;
    end
    if (in_case) lines.push_back(line);
    if (in_case && line == "end") begin
      in_case = 1'b0;
      if (lines[0].substr(5, 5 + prefix.len() - 1) == prefix) begin
        g = -1;
        void'($sscanf(lines[0], "case %s %d", shape, g));
        ift_begin(64'd1 << g);
        ift_run_case(lines, tck_phase);
      end
    end
  end
  $fclose(fd);
  if (ift_cases_run == 0) fail($sformatf("no case of %s starts with %s", IFT_CASES_FILE, prefix));
  note($sformatf("%0d cases run, %0d failed", ift_cases_run, ift_cases_failed));
  ift_figures();
endtask

task automatic run_infield_test(input string name, output bit found);
  string kind;
  string suffix;
  integer shape;
  integer split;
  found = 1'b1;
  bist_defaults();

  // Tests per shape end in the shape's name, and each test task has one call
  split = -1;
  for (int i = 0; i < name.len(); i = i + 1) if (name[i] == "_") split = i;
  kind = name;
  shape = -1;
  if (split > 0) begin
    suffix = name.substr(split + 1, name.len() - 1);
    shape = suffix == "s72" ? SHAPE_S72 : suffix == "t128" ? SHAPE_T128 : suffix == "s32" ? SHAPE_S32 :
            suffix == "r32" ? SHAPE_R32 : -1;
    if (shape >= 0) kind = name.substr(0, split - 1);
  end
  if (shape < 0 && (kind == "ift_preempt" || kind == "ift_abort" || kind == "ift_hold" || kind == "ift_reset" ||
                    kind == "ift_cases"))
    kind = "";
  case (kind)
    "ift_pass": test_ift_pass();
    "ift_preempt": test_ift_preempt(shape);
    "ift_abort": test_ift_abort(shape);
    "ift_hold": test_ift_hold(shape);
    "ift_reset": test_ift_reset(shape);
    "ift_cases": test_ift_cases(shape == SHAPE_S72 ? "s72_" : shape == SHAPE_T128 ? "t128_" :
                                shape == SHAPE_S32 ? "s32_" : "rom_");
    "ift_no_grant": test_ift_no_grant();
    "ift_grant_edges": test_ift_grant_edges();
    "ift_grant_early": test_ift_grant_early();
    "ift_period": test_ift_period();
    "ift_round_robin": test_ift_round_robin();
    "ift_refused": test_ift_refused();
    "ift_weight": test_ift_weight();
    "ift_tick_start", "ift_tick_fuse": test_ift_tick_meets(kind == "ift_tick_fuse");
    "ift_repaired": test_ift_repaired();
    "ift_results_kept": test_ift_results_kept();
    "ift_checker": test_ift_checker();
    default: found = 1'b0;
  endcase
endtask

`else

// Without the in-field ports every in-field test fails
task automatic run_infield_test(input string name, output bit found);
  found = name.substr(0, 3) == "ift_";
  if (found) fail("this build has no in-field test");
endtask

`endif
