// Repair and fuse tests

localparam integer SPARE_FIELDS = 4;
localparam logic [15:0] PORT_FIELD_MASK = 16'h11FF;

// Repair ports of a memory in the REPAIR_DATA field layout, spare rows first
function automatic logic [SPARE_FIELDS*16-1:0] port_fields(input integer g);
  integer k;
  logic [SPARE_FIELDS*16-1:0] fields;
  fields = '0;
  k = mem_local(g);
  case (mem_shape(g))
    SHAPE_S72: begin
      for (int s = 0; s < S72_SPARE_ROWS; s = s + 1) begin
        fields[16*s+RDATA_VALID_BIT] = m72_rr_valid[k*S72_SPARE_ROWS+s];
        fields[16*s+:S72_ROW_W] = m72_rr_addr[(k*S72_SPARE_ROWS+s)*S72_ROW_W+:S72_ROW_W];
      end
      for (int j = 0; j < S72_SPARE_COLS; j = j + 1) begin
        fields[16*(2+j)+RDATA_VALID_BIT] = m72_cr_valid[k*S72_SPARE_COLS+j];
        fields[16*(2+j)+:IO_IDX_W] = m72_cr_io[(k*S72_SPARE_COLS+j)*IO_IDX_W+:IO_IDX_W];
      end
    end
    SHAPE_T128: begin
      fields[RDATA_VALID_BIT] = m128_rr_valid[k];
      fields[0+:T128_ROW_W] = m128_rr_addr[k*T128_ROW_W+:T128_ROW_W];
      for (int j = 0; j < T128_SPARE_COLS; j = j + 1) begin
        fields[16*(2+j)+RDATA_VALID_BIT] = m128_cr_valid[k*T128_SPARE_COLS+j];
        fields[16*(2+j)+:IO_IDX_W] = m128_cr_io[(k*T128_SPARE_COLS+j)*IO_IDX_W+:IO_IDX_W];
      end
    end
    default: ;
  endcase
  port_fields = fields;
endfunction

// Address bits only count for a spare in service
function automatic logic [SPARE_FIELDS*16-1:0] in_service(input logic [SPARE_FIELDS*16-1:0] fields);
  in_service = '0;
  for (int s = 0; s < SPARE_FIELDS; s = s + 1)
    if (fields[16*s+RDATA_VALID_BIT]) in_service[16*s+:16] = fields[16*s+:16] & PORT_FIELD_MASK;
endfunction

// Isolation windows per memory; the second one of a run is its repair phase
integer window_arm;
integer window_arm_seen;
integer window_count[0:63];
longint window_start[0:63];
longint repair_window[0:63];
bit window_previous[0:63];

initial begin
  window_arm = 0;
  window_arm_seen = 0;
end

always @(posedge clk) begin : window_watch
  for (int g = 0; g < NM; g = g + 1) begin
    if (window_arm != window_arm_seen) begin
      window_count[g] = 0;
      repair_window[g] = -1;
    end else if (test_active[g] && !window_previous[g]) begin
      window_count[g] = window_count[g] + 1;
      window_start[g] = cycle;
    end else if (!test_active[g] && window_previous[g] && window_count[g] == 2) repair_window[g] = cycle - window_start[g];
    window_previous[g] = test_active[g];
  end
  window_arm_seen = window_arm;
end

// Line tokens
task automatic split_tokens(input string line, output string tokens[$]);
  string token;
  tokens = {};
  token = "";
  for (int n = 0; n < line.len(); n = n + 1) begin
    if (line[n] == " " || line[n] == "\n" || line[n] == "\t") begin
      if (token.len() > 0) tokens.push_back(token);
      token = "";
    end else token = {token, string'(line[n])};
  end
  if (token.len() > 0) tokens.push_back(token);
endtask

// Wait for REPAIR_READY after a core reset; func_rst_n rises with it. A STATUS
// read shows the register a few cycles before it returns, so func_rst_n may
// rise that much before a read that still shows REPAIR_READY clear.
localparam integer STATUS_READ_LAG = 4;
longint func_release_cycle;

always @(posedge func_rst_n) func_release_cycle = cycle;

task automatic wait_repair_ready(input integer limit);
  logic [31:0] data;
  longint start;
  bit ready;
  bit error;
  start = cycle;
  ready = 1'b0;
  while (!ready && cycle - start < limit) begin
    if (bist_path == PATH_APB) begin
      apb_read({REG_STATUS, 2'b00}, data, error);
      if (error) fail("APB read of STATUS answered with PSLVERR");
    end else bist_read(REG_STATUS, data);
    ready = data[STATUS_REPAIR_READY_BIT];

    // A scan samples STATUS long before it returns, so only APB bounds the lag
    if (!ready && bist_path == PATH_APB && func_rst_n === 1'b1 && cycle - func_release_cycle > STATUS_READ_LAG)
      fail($sformatf("func_rst_n released %0d cycles before STATUS.REPAIR_READY", cycle - func_release_cycle));
  end
  if (!ready) fail($sformatf("STATUS.REPAIR_READY not set within %0d cycles of the reset", limit));
  else begin
    note($sformatf("REPAIR_READY %0d cycles after the reset", cycle - start));
    check_eq("func_rst_n with REPAIR_READY", func_rst_n, 1'b1);
  end
endtask

task automatic pulse_core_reset();
  core_reset(4);
  wait_repair_ready(5000);
endtask

// Controller configuration with CFG.REPAIR
task automatic repair_configure(input integer c, input integer algorithm, input integer order, input integer background,
                                input bit repair);
  logic [31:0] word;
  word = '0;
  word[CFG_ALGO_LSB+:ALGO_W] = algorithm;
  word[CFG_ORDER_LSB+:2] = order;
  word[CFG_BG_LSB+:2] = background;
  word[CFG_REPAIR_BIT] = repair;
  bist_write(controller_register(c, CREG_CFG), word);
  bist_write(controller_register(c, CREG_PAUSE), PAUSE_RESET);
  bist_write(controller_register(c, CREG_DIAG_START), 32'd0);
  bist_write(controller_register(c, CREG_STOP_AT), 32'd0);
endtask

task automatic script_program(input string tokens[$]);
  logic [19:0] store[0:PROG_WORDS-1];
  logic [31:0] data;
  if (tokens.size() != PROG_WORDS + 1) begin
    fail($sformatf("prog step with %0d words", tokens.size() - 1));
    return;
  end
  for (int n = 0; n < PROG_WORDS; n = n + 1) store[n] = 20'(tokens[1+n].atohex());
  for (int n = 0; n < PROG_WORDS; n = n + 1) bist_write(REG_PROG0 + n, {12'd0, store[n]});
  for (int n = 0; n < PROG_WORDS; n = n + 1) begin
    bist_read(REG_PROG0 + n, data);
    check_eq($sformatf("PROG%0d read back", n), data, {12'd0, store[n]});
  end
endtask

task automatic set_repair_bit(input integer c, input bit repair);
  logic [31:0] word;
  bist_read(controller_register(c, CREG_CFG), word);
  word[CFG_REPAIR_BIT] = repair;
  bist_write(controller_register(c, CREG_CFG), word);
endtask

// Segment of a memory through REPAIR_SEL, DATA0 then DATA1
task automatic read_segment(input integer g, output logic [63:0] fields);
  logic [31:0] data;
  bit error;
  longint start;
  bist_access(1'b1, REG_REPAIR_SEL, (32'd1 << RSEL_GO_BIT) | g, data, error);
  if (error) fail($sformatf("REPAIR_SEL write for memory %0d refused", g));
  start = cycle;
  data = 32'd1 << RSEL_GO_BIT;
  while (data[RSEL_GO_BIT] && cycle - start < 1000) bist_read(REG_REPAIR_SEL, data);
  if (data[RSEL_GO_BIT]) fail($sformatf("REPAIR_SEL.GO of memory %0d still set after 1000 cycles", g));
  bist_read(REG_REPAIR_DATA0, data);
  fields[31:0] = data;
  bist_read(REG_REPAIR_DATA1, data);
  fields[63:32] = data;
endtask

task automatic wait_fuse_idle(input longint limit);
  logic [31:0] data;
  longint start;
  start = cycle;
  data = 32'd1 << STATUS_FUSE_BUSY_BIT;
  while (data[STATUS_FUSE_BUSY_BIT] && cycle - start < limit) begin
    clk_wait(32);
    bist_read(REG_STATUS, data);
  end
  if (data[STATUS_FUSE_BUSY_BIT]) fail($sformatf("STATUS.FUSE_BUSY still set after %0d cycles", limit));
  else note($sformatf("programming over after %0d cycles", cycle - start));
endtask

task automatic fuse_program();
  logic [31:0] data;
  bit error;
  bist_write(REG_IRQ_STATUS, (32'd1 << IRQ_FUSE_DONE_BIT) | (32'd1 << IRQ_FUSE_ERR_BIT));
  bist_access(1'b1, REG_FUSE_CTRL, 32'd1 << FUSE_CTRL_PROGRAM_BIT, data, error);
  if (error) fail("FUSE_CTRL.PROGRAM refused");
endtask

// Script records
string script_file;
integer script_memories_with_faults[$];
integer script_transient[$];
longint script_run_limit;

task automatic script_load(input integer phase, input bit exact);
  mem_clear_all_faults();
  for (int g = 0; g < 64; g = g + 1) transient_armed[g] = 1'b0;
  fault_phase = exact ? -phase : phase;
  foreach (script_memories_with_faults[n]) begin
    note($sformatf("faults of memory %0d %s phase %0d loaded", script_memories_with_faults[n], exact ? "of" : "up to",
                   phase));
    mem_load_faults(script_memories_with_faults[n], script_file);
  end
  foreach (script_transient[n]) transient_armed[script_transient[n]] = 1'b1;
  fault_phase = 1 << 30;
endtask

task automatic script_run(input logic [63:0] mask, input bit repair);
  for (int c = 0; c < NC; c = c + 1) set_repair_bit(c, repair);
  bist_select(mask);
  window_arm = window_arm + 1;
  clk_wait(2);
  bist_start();
  script_wait_idle();
  clk_wait(4);
endtask

// Wait for the run's end; on a time-out show where every controller stands
task automatic script_wait_idle();
  logic [31:0] data;
  bit idle;
  scenario_wait_idle(4'hF, script_run_limit, idle);
  if (!idle) begin
    fail($sformatf("controllers still busy after %0d cycles", script_run_limit));
    for (int c = 0; c < NC; c = c + 1) begin
      bist_read(controller_register(c, CREG_CTRL_STATUS), data);
      note($sformatf("controller %0d CTRL_STATUS 0x%08h, test_active 0x%0h, last test access %0d cycles ago", c, data,
                     test_active, cycle - last_access[c]));
    end

    // End the hang so that the later steps still run
    bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_ALL_BIT);
    scenario_wait_idle(4'hF, 20000, idle);
    if (!idle) fail("controllers still busy 20000 cycles after ABORT_ALL");
  end
endtask

// Wait until the memory's ports have shown the target for 32 cycles, then DELAY cycles more
task automatic start_and_wait_step(input logic [63:0] mask, input integer g, input string step, input integer delay,
                                   input logic [63:0] target);
  integer stable;
  longint start;
  for (int c = 0; c < NC; c = c + 1) set_repair_bit(c, 1'b1);
  bist_select(mask);
  window_arm = window_arm + 1;
  clk_wait(2);
  bist_start();
  stable = 0;
  start = cycle;

  while (stable < 32 && cycle - start < script_run_limit) begin
    @(posedge clk);
    if (test_active[g] && in_service(port_fields(g)) == in_service(target)) stable = stable + 1;
    else stable = 0;
  end
  if (stable < 32) fail($sformatf("memory %0d never showed the %s step on its repair ports", g, step));

  note($sformatf("memory %0d in the %s step at cycle %0d, stopped in %0d cycles", g, step, cycle, delay));
  clk_wait(delay);
endtask

// Repair sequencers as their checkers record them
// Clusters 0 and 1 have spares in every Full build, so only their checkers are referenced.
localparam integer SEQ_CLUSTERS = 2;
localparam integer SEQ_STATE_CODES = 16;

wire [3:0] seq_state_of[0:SEQ_CLUSTERS-1];
wire [3:0] seq_stop_state_of[0:SEQ_CLUSTERS-1];
wire [31:0] seq_stop_count_of[0:SEQ_CLUSTERS-1];

assign seq_state_of[0] = u_dut.u_core.g_cl[0].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.state;
assign seq_state_of[1] = u_dut.u_core.g_cl[1].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.state;
assign seq_stop_state_of[0] = u_dut.u_core.g_cl[0].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.stop_state;
assign seq_stop_state_of[1] = u_dut.u_core.g_cl[1].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.stop_state;
assign seq_stop_count_of[0] = u_dut.u_core.g_cl[0].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.stop_count;
assign seq_stop_count_of[1] = u_dut.u_core.g_cl[1].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.stop_count;

function automatic string seq_state_name(input integer code);
  return u_dut.u_core.g_cl[0].g_built.u_cluster.u_ctrl.g_repair.u_seq.u_repair_seq_sva.state_name(4'(code));
endfunction

function automatic integer seq_state_code(input string name);
  for (int code = 0; code < SEQ_STATE_CODES; code = code + 1) if (seq_state_name(code) == name) return code;
  return -1;
endfunction

// Watch one sequencer from the start of a run
// Every sample is taken on the falling edge, and every aimed write is issued there too, so the
// cycles of the timeline, the writes and the landings never race the flops.
bit seq_watch;
integer seq_cluster;
longint seq_origin;
integer seq_visit_state[$];
longint seq_visit_start[$];
longint seq_count_before;
longint seq_landed_at;
integer seq_landed_state;
integer seq_landings;

initial seq_watch = 1'b0;

always @(negedge clk) begin : seq_watch_process
  integer state;
  longint count;
  if (seq_watch) begin
    state = seq_state_of[seq_cluster];
    if (seq_visit_state.size() == 0 || seq_visit_state[$] != state) begin
      seq_visit_state.push_back(state);
      seq_visit_start.push_back(cycle - seq_origin);
    end
    count = seq_stop_count_of[seq_cluster];
    if (count != seq_count_before) begin
      seq_landings = seq_landings + int'(count - seq_count_before);
      if (seq_landed_at < 0) begin
        seq_landed_at = cycle - seq_origin - 1;
        seq_landed_state = seq_stop_state_of[seq_cluster];
      end
      seq_count_before = count;
    end
  end
end

// Timeline of the earlier aborted runs, valid up to the latest landing among them
integer seq_ref_state[$];
longint seq_ref_start[$];
longint seq_ref_end;
integer seq_ref_memory;
integer seq_abort_latency;
integer seq_hits[0:SEQ_STATE_CODES-1];

task automatic seq_forget();
  seq_ref_state = {};
  seq_ref_start = {};
  seq_ref_end = -1;
  seq_ref_memory = -1;
endtask

task automatic seq_reset_tally();
  seq_forget();
  seq_abort_latency = -1;
  for (int code = 0; code < SEQ_STATE_CODES; code = code + 1) seq_hits[code] = 0;
endtask

function automatic integer seq_state_at(input integer states[$], input longint starts[$], input longint at);
  integer state;
  state = -1;
  foreach (starts[n]) if (starts[n] <= at) state = states[n];
  return state;
endfunction

// First and last cycle of a state's nth visit, or -1
task automatic seq_find_visit(input integer states[$], input longint starts[$], input longint limit, input integer code,
                              input integer visit, output longint first, output longint last);
  integer seen;
  seen = 0;
  first = -1;
  last = -1;
  foreach (states[n]) begin
    if (states[n] == code && starts[n] <= limit) begin
      seen = seen + 1;
      if (seen == visit) begin
        first = starts[n];
        last = (n + 1 < starts.size()) ? starts[n+1] - 1 : limit;
        return;
      end
    end
  end
endtask

function automatic string seq_tally();
  string line;
  line = "";
  for (int code = 0; code < SEQ_STATE_CODES; code = code + 1)
    if (seq_hits[code] > 0) line = {line, $sformatf(" %s %0d", seq_state_name(code), seq_hits[code])};
  return line.len() > 0 ? line : " none";
endfunction

task automatic seq_run_start(input logic [63:0] mask, input integer g);
  for (int c = 0; c < NC; c = c + 1) set_repair_bit(c, 1'b1);
  bist_select(mask);
  window_arm = window_arm + 1;
  clk_wait(2);
  bist_start();
  @(negedge clk);
  seq_cluster = mem_cluster(g);
  seq_origin = cycle;
  seq_visit_state = {};
  seq_visit_start = {};
  seq_count_before = seq_stop_count_of[seq_cluster];
  seq_landed_at = -1;
  seq_landings = 0;
  seq_watch = 1'b1;
endtask

task automatic seq_abort_now(output longint issued);
  issued = cycle - seq_origin;
  bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_ALL_BIT);
endtask

// End the aborted run and check that its abort landed in the aimed cycles
// A negative last cycle stands for the end of the visit that begins at the first.
task automatic seq_run_end(input integer g, input integer code, input longint first, input longint last,
                           input longint issued);
  longint at;
  integer n;
  script_wait_idle();
  clk_wait(4);
  seq_watch = 1'b0;
  if (last < 0) begin
    last = cycle - seq_origin;
    foreach (seq_visit_start[v]) if (seq_visit_start[v] > first && seq_visit_start[v] <= last) last = seq_visit_start[v] - 1;
  end
  check_eq($sformatf("test_active of memory %0d after the abort", g), test_active[g], 1'b0);
  if (seq_landings != 1) begin
    fail($sformatf("%0d stops reached the sequencer of cluster %0d, one expected", seq_landings, seq_cluster));
    return;
  end
  note($sformatf("abort written at cycle %0d landed in %s at cycle %0d, %0d cycles after its write", issued,
                 seq_state_name(seq_landed_state), seq_landed_at, seq_landed_at - issued));
  if (seq_landed_state != code || seq_landed_at < first || seq_landed_at > last)
    fail($sformatf("abort aimed at %s in cycles %0d to %0d landed in %s at cycle %0d", seq_state_name(code), first, last,
                   seq_state_name(seq_landed_state), seq_landed_at));
  check_eq("state of the timeline at the landing", seq_state_at(seq_visit_state, seq_visit_start, seq_landed_at),
           seq_landed_state);
  seq_hits[seq_landed_state] = seq_hits[seq_landed_state] + 1;
  note($sformatf("landings so far:%s", seq_tally()));

  // Keep the write latency, which every precise aim relies on
  if (seq_abort_latency >= 0 && seq_landed_at - issued != seq_abort_latency)
    fail($sformatf("abort took %0d cycles to land, earlier ones %0d", seq_landed_at - issued, seq_abort_latency));
  seq_abort_latency = int'(seq_landed_at - issued);

  // Compare the timeline up to the landing with the earlier runs of this memory
  // The first visit is the idle wait of the batch, whose first sample may fall either side of the origin.
  if (seq_ref_memory == g) begin
    at = seq_ref_end < seq_landed_at ? seq_ref_end : seq_landed_at;
    n = 0;
    while (n < seq_visit_start.size() && seq_visit_start[n] <= at) begin
      if (n >= seq_ref_start.size() || seq_ref_start[n] > at || seq_ref_state[n] != seq_visit_state[n] ||
          (n > 0 && seq_ref_start[n] != seq_visit_start[n])) begin
        fail($sformatf("sequencer timeline differs from the earlier runs at cycle %0d (%s)", seq_visit_start[n],
                       seq_state_name(seq_visit_state[n])));
        break;
      end
      n = n + 1;
    end
    if (n < seq_ref_start.size() && seq_ref_start[n] <= at && n == seq_visit_start.size())
      fail($sformatf("sequencer timeline stops short of the earlier runs at cycle %0d", seq_ref_start[n]));
  end

  if (seq_ref_memory != g || seq_landed_at > seq_ref_end) begin
    seq_ref_state = seq_visit_state;
    seq_ref_start = seq_visit_start;
    seq_ref_end = seq_landed_at;
    seq_ref_memory = g;
  end
endtask

// Abort DELAY cycles into the nth visit of a state, seen live; it must land in that visit
task automatic script_abort_in(input logic [63:0] mask, input integer g, input string name, input integer visit,
                               input integer delay);
  integer code;
  integer seen;
  longint first;
  longint last;
  longint issued;
  seq_aim_check(g, name, code);
  if (code < 0) return;
  seq_run_start(mask, g);

  // Count the visits as they begin
  first = -1;
  seen = 0;
  while (first < 0 && cycle - seq_origin < script_run_limit) begin
    @(negedge clk);
    if (seq_visit_state.size() > seen) begin
      seen = seq_visit_state.size();
      seq_find_visit(seq_visit_state, seq_visit_start, cycle - seq_origin, code, visit, first, last);
    end
  end
  if (first < 0) fail($sformatf("sequencer of memory %0d never made visit %0d to %s", g, visit, name));
  else note($sformatf("%s visit %0d began at cycle %0d, abort in %0d cycles", name, visit, first, delay));

  while (cycle - seq_origin < first + delay) @(negedge clk);
  seq_abort_now(issued);
  seq_run_end(g, code, first, -1, issued);
endtask

// Abort landing OFFSET cycles after the nth visit of a state begins, placed from the earlier timeline
task automatic script_abort_at(input logic [63:0] mask, input integer g, input string name, input integer visit,
                               input integer offset);
  integer code;
  longint first;
  longint last;
  longint aim;
  longint issued;
  integer state;
  seq_aim_check(g, name, code);
  if (code < 0) return;
  first = -1;
  if (seq_ref_memory == g) seq_find_visit(seq_ref_state, seq_ref_start, seq_ref_end, code, visit, first, last);
  aim = first + offset;
  if (first < 0 || seq_abort_latency < 0 || aim > seq_ref_end || aim < seq_abort_latency) begin
    fail($sformatf("no earlier timeline of memory %0d places an abort at cycle %0d of %s visit %0d", g, offset, name,
                   visit));
    return;
  end
  state = seq_state_at(seq_ref_state, seq_ref_start, aim);
  note($sformatf("abort aimed at cycle %0d, %s, cycle %0d of %s visit %0d", aim, seq_state_name(state), offset, name,
                 visit));
  seq_run_start(mask, g);
  while (cycle - seq_origin < aim - seq_abort_latency) @(negedge clk);
  seq_abort_now(issued);
  seq_run_end(g, state, aim, aim, issued);
endtask

// Name a state and a memory whose sequencer has a record, or fail
task automatic seq_aim_check(input integer g, input string name, output integer code);
  code = seq_state_code(name);
  if (code < 0) fail($sformatf("unknown sequencer state %s", name));
  if (mem_cluster(g) >= SEQ_CLUSTERS) begin
    fail($sformatf("memory %0d is in cluster %0d, whose sequencer has no record here", g, mem_cluster(g)));
    code = -1;
  end
endtask

// Every listed state must have taken an abort of the script
task automatic script_abort_hits(input string tokens[$]);
  integer code;
  note($sformatf("landings per state:%s", seq_tally()));
  for (int n = 1; n < tokens.size(); n = n + 1) begin
    code = seq_state_code(tokens[n]);
    if (code < 0) fail($sformatf("unknown sequencer state %s", tokens[n]));
    else if (seq_hits[code] == 0) fail($sformatf("no abort landed in %s", tokens[n]));
  end
endtask

task automatic script_run_abort(input logic [63:0] mask, input integer g, input string step, input integer delay,
                                input logic [63:0] target);
  longint issued;
  integer code;
  start_and_wait_step(mask, g, step, delay, target);
  seq_aim_check(g, "SUB", code);
  if (code < 0) return;

  // Watch from the abort's write, which must land in the sub-run the ports show
  @(negedge clk);
  seq_cluster = mem_cluster(g);
  seq_origin = cycle;
  seq_visit_state = {};
  seq_visit_start = {};
  seq_count_before = seq_stop_count_of[seq_cluster];
  seq_landed_at = -1;
  seq_landings = 0;
  seq_watch = 1'b1;
  seq_abort_now(issued);
  seq_run_end(g, code, 0, -1, issued);
  seq_forget();
endtask

// Load one WIR instruction into a cluster through the TAP or its WSP
task automatic hold_wir(input string path, input integer c, input [WIR_W-1:0] instruction,
                        output [WIR_W-1:0] captured);
  logic [MAX_CLUSTERS*WIR_W-1:0] all_captured;
  if (path == "tap") begin
    tap_wir(MAX_CLUSTERS'(1) << c, (MAX_CLUSTERS*WIR_W)'(instruction) << (c * WIR_W), all_captured);
    captured = all_captured[c*WIR_W+:WIR_W];
  end else wsp_wir(c, instruction, captured);
endtask

// WS_SAFE on the memory's cluster once its ports have shown the step. The ports
// must be back to the segment as read before the run when the aborted
// controller goes idle (IRQ_STATUS.ABORT on irq) and when the hold ends.
bit hold_watch_stop;

task automatic script_run_hold(input logic [63:0] mask, input integer g, input string step, input integer delay,
                               input string path, input logic [63:0] target);
  logic [SPARE_FIELDS*16-1:0] as_read;
  logic [WIR_W-1:0] captured;
  logic [31:0] data;
  logic [31:0] enable;
  integer c;
  bit irq_seen;
  c = mem_cluster(g);
  as_read = in_service(port_fields(g));
  bist_read(REG_IRQ_ENABLE, enable);
  bist_write(REG_IRQ_ENABLE, 32'd1 << IRQ_ABORT_BIT);
  start_and_wait_step(mask, g, step, delay, target);

  // Hold and watch the ports until the controller is idle
  note($sformatf("WS_SAFE on cluster %0d through the %s", c, path == "tap" ? "TAP" : "WSP"));
  hold_watch_stop = 1'b0;
  irq_seen = 1'b0;
  fork
    hold_wir(path, c, WIR_SAFE, captured);
    begin
      while (!hold_watch_stop) begin
        @(posedge clk);
        if (irq === 1'b1 && !irq_seen) begin
          irq_seen = 1'b1;
          note($sformatf("irq at cycle %0d, repair ports of memory %0d 0x%016h", cycle, g, in_service(port_fields(g))));
          check_eq($sformatf("repair ports of memory %0d when the held controller is idle", g), in_service(port_fields(g)),
                   as_read);
        end
      end
    end
    begin
      clk_wait(20);
      script_wait_idle();
      clk_wait(4);
      hold_watch_stop = 1'b1;
    end
  join
  if (!irq_seen) fail("irq never rose for the aborted controller");
  bist_read(controller_register(c, CREG_CTRL_STATUS), data);
  note($sformatf("controller %0d CTRL_STATUS 0x%08h under the hold", c, data));
  check_eq($sformatf("CTRL_STATUS.WRAPPER_ABORT of controller %0d", c), data[CSTAT_WRAPPER_ABORT_BIT], 1'b1);
  check_eq($sformatf("test_active of memory %0d under the hold", g), test_active[g], 1'b1);

  // Release the hold; the ports must not move as isolation ends
  check_eq($sformatf("repair ports of memory %0d before the hold ends", g), in_service(port_fields(g)), as_read);
  hold_wir(path, c, WIR_BYPASS, captured);
  check_eq("WIR captured under the hold", captured, WIR_SAFE);
  clk_wait(10);
  check_eq($sformatf("test_active of memory %0d after the hold", g), test_active[g], 1'b0);
  check_eq($sformatf("repair ports of memory %0d after the hold", g), in_service(port_fields(g)), as_read);
  bist_write(REG_IRQ_ENABLE, enable);
endtask

// Every fail cell of the model is on a row or an I/O that a spare in service serves
task automatic check_cover(input integer g, input string tokens[$]);
  logic [63:0] fields;
  logic [31:0] data;
  integer count;
  integer row;
  integer io;
  integer missed;
  bit covered;
  bist_read(REG_RESULT0 + g / 8, data);
  if (result_of(data, g) != RES_REPAIRED) return;
  fields = port_fields(g);
  count = tokens[2].atoi();
  if (tokens.size() != 3 + 2 * count) begin
    fail($sformatf("bad cells record of memory %0d", g));
    return;
  end
  missed = 0;
  for (int n = 0; n < count; n = n + 1) begin
    row = tokens[3+2*n].atohex();
    io = tokens[4+2*n].atoi();
    covered = 1'b0;
    for (int s = 0; s < 2; s = s + 1)
      if (fields[16*s+RDATA_VALID_BIT] && fields[16*s+:9] == row) covered = 1'b1;
    for (int s = 2; s < 4; s = s + 1)
      if (fields[16*s+RDATA_VALID_BIT] && fields[16*s+:7] == io) covered = 1'b1;
    if (!covered) begin
      missed = missed + 1;
      if (missed <= 4) fail($sformatf("memory %0d fail cell row %0d I/O %0d not covered by its repair ports", g, row, io));
    end
  end
  note($sformatf("memory %0d repair covers %0d of %0d fail cells", g, count - missed, count));
endtask

task automatic check_segment(input integer g, input string tokens[$]);
  logic [63:0] expected;
  logic [63:0] seen;
  for (int s = 0; s < SPARE_FIELDS; s = s + 1) expected[16*s+:16] = tokens[2+s].atohex();
  read_segment(g, seen);
  check_eq($sformatf("REPAIR_DATA of memory %0d", g), seen, expected);
  check_eq($sformatf("repair ports of memory %0d", g), in_service(port_fields(g)), in_service(expected));
endtask

task automatic check_image(input string tokens[$]);
  bit expected[0:FUSE_BITS-1];
  integer count;
  integer wrong;
  for (int n = 0; n < FUSE_BITS; n = n + 1) expected[n] = 1'b0;
  count = tokens[1].atoi();
  for (int n = 0; n < count; n = n + 1) expected[tokens[2+n].atoi()] = 1'b1;
  wrong = 0;
  for (int n = 0; n < FUSE_BITS; n = n + 1)
    if (u_efuse.fuse[n] !== expected[n]) begin
      wrong = wrong + 1;
      if (wrong <= 4) fail($sformatf("fuse bit %0d reads %0d, the model expects %0d", n, u_efuse.fuse[n], expected[n]));
    end
  note($sformatf("FIGURE fuse array: %0d bits blown, %0d differ from the model", u_efuse.count_ones(), wrong));
endtask

task automatic check_fuse_status(input string tokens[$]);
  logic [31:0] data;
  bist_read(REG_FUSE_STATUS, data);
  note($sformatf("FUSE_STATUS 0x%08h, %0d fuse bits used", data, data[FSTAT_USED_LSB+:FUSE_USED_W]));
  check_eq("FUSE_STATUS.USED", data[FSTAT_USED_LSB+:FUSE_USED_W], tokens[1].atoi());
  check_eq("FUSE_STATUS.NO_ROOM", data[FSTAT_NO_ROOM_BIT], tokens[2].atoi());
  check_eq("FUSE_STATUS.VERIFY_ERR", data[FSTAT_VERIFY_ERR_BIT], tokens[3].atoi());
  check_eq("FUSE_STATUS.BAD_INDEX", data[FSTAT_BAD_INDEX_BIT], tokens[4].atoi());
  check_eq("FUSE_STATUS.SKIPPED", data[FSTAT_SKIPPED_BIT], tokens[5].atoi());
endtask

task automatic check_bound(input integer g, input integer runs, input longint bound);
  if (repair_window[g] < 0) fail($sformatf("no repair phase seen on memory %0d", g));
  else begin
    $display("FIGURE repair phase of memory %0d (%s): %0d cycles, bound %0d for %0d runs", g,
             shape_name(mem_shape(g)), repair_window[g], bound, runs);
    if (repair_window[g] > bound) fail($sformatf("repair phase of memory %0d took %0d cycles, bound %0d", g, repair_window[g], bound));
  end
endtask

// Wait for the programming's pulses, then assert rst_n just after one ends
task automatic program_torn(input integer pulses);
  integer target;
  longint start;
  target = u_efuse.pulses + pulses;
  fuse_program();
  start = cycle;
  while (u_efuse.pulses < target && cycle - start < 100000) @(posedge clk);
  if (u_efuse.pulses < target) fail($sformatf("only %0d of %0d program pulses seen", u_efuse.pulses - target + pulses, pulses));
  @(negedge clk);
  rst_n = 1'b0;
  note($sformatf("rst_n after %0d program pulses, last bit %0d", pulses, u_efuse.pulse_log[$]));
  clk_wait(4);
  @(negedge clk);
  rst_n = 1'b1;
  wait_repair_ready(5000);
endtask

// A second rst_n pulse once the power-on load has read eight words, then an APB
// access in the first cycle after its release
task automatic reset_in_load();
  logic [31:0] data;
  integer target;
  longint start;
  core_reset(4);
  target = u_efuse.reads + 8;
  start = cycle;
  while (u_efuse.reads < target && cycle - start < 2000) @(posedge clk);
  if (u_efuse.reads < target) fail("power-on load read fewer than eight eFuse words");
  check_eq("func_rst_n during the power-on load", func_rst_n, 1'b0);
  note($sformatf("rst_n again after %0d eFuse reads of the power-on load", u_efuse.reads - target + 8));
  @(negedge clk);
  rst_n = 1'b0;
  clk_wait(3);
  @(negedge clk);
  rst_n = 1'b1;
  bist_read(REG_ID, data);
  check_eq("ID read in the first cycle after rst_n", data, REG_ID_VALUE);
  wait_repair_ready(5000);
endtask

// trst_n once the power-on load has read eight words, then IDCODE through the TAP
task automatic trst_in_load();
  logic [JTAG_MAX-1:0] out;
  integer target;
  longint start;
  core_reset(4);
  target = u_efuse.reads + 8;
  start = cycle;
  while (u_efuse.reads < target && cycle - start < 2000) @(posedge clk);
  if (u_efuse.reads < target) fail("power-on load read fewer than eight eFuse words");
  tap_reset();
  jtag_reset_tms();
  jtag_dr(32, '0, out);
  check_eq("IDCODE after trst_n during the power-on load", out[31:0], IDCODE);
  wait_repair_ready(5000);
endtask

// WRSTN of one cluster once the power-on load has read eight words, then WIR and
// a register read through that WSP right after it
task automatic wrstn_in_load(input integer c);
  logic [WIR_W-1:0] captured;
  logic [31:0] data;
  bit error;
  integer target;
  longint start;
  core_reset(4);
  target = u_efuse.reads + 8;
  start = cycle;
  while (u_efuse.reads < target && cycle - start < 2000) @(posedge clk);
  if (u_efuse.reads < target) fail("power-on load read fewer than eight eFuse words");
  check_eq("func_rst_n during the power-on load", func_rst_n, 1'b0);
  note($sformatf("WRSTN of cluster %0d after %0d eFuse reads of the power-on load", c, u_efuse.reads - target + 8));
  wsp_reset(c);
  wsp_wir(c, WIR_REGACC, captured);
  check_eq($sformatf("WIR of cluster %0d captured after WRSTN during the power-on load", c), captured, WIR_BYPASS);
  note($sformatf("WIR access through WSP %0d done at cycle %0d, func_rst_n %0d", c, cycle, func_rst_n));
  wdr_access(PATH_WSP, c, 1'b0, REG_ID, 32'd0, data, error);
  check_eq("ERROR of an ID read through the WSP after WRSTN", error, 1'b0);
  check_eq("ID read through the WSP after WRSTN", data, REG_ID_VALUE);
  note($sformatf("ID read through WSP %0d done at cycle %0d, func_rst_n %0d", c, cycle, func_rst_n));
  wsp_wir(c, WIR_BYPASS, captured);
  wait_repair_ready(5000);
endtask

// Start, FUSE_CTRL and REPAIR_SEL while the power-on load runs
task automatic refuse_in_load();
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  integer pulses;
  pulses = u_efuse.pulses;
  core_reset(4);
  bist_access(1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  check_eq("PSLVERR of a start during the power-on load", error, 1'b1);
  bist_access(1'b1, REG_FUSE_CTRL, 32'd1 << FUSE_CTRL_PROGRAM_BIT, data, error);
  check_eq("PSLVERR of FUSE_CTRL during the power-on load", error, 1'b1);
  bist_access(1'b1, REG_REPAIR_SEL, 32'd1 << RSEL_GO_BIT, data, error);
  check_eq("PSLVERR of REPAIR_SEL during the power-on load", error, 1'b1);
  bist_read(REG_STATUS, status);
  if (status[STATUS_REPAIR_READY_BIT]) fail("power-on load over before the refused requests were checked");
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR of a start during the power-on load", data[2:0], 3'd2);
  wait_repair_ready(5000);
  bist_read(REG_STATUS, status);
  check_eq("STATUS.BUSY after the refused start", status[STATUS_BUSY_LSB+:4], 4'd0);
  check_eq("STATUS.FUSE_BUSY after the refused programming", status[STATUS_FUSE_BUSY_BIT], 1'b0);
  check_eq("eFuse pulses after the refused programming", u_efuse.pulses - pulses, 0);
endtask

// FUSE_CTRL and REPAIR_SEL while a plain run is active
task automatic refuse_in_run(input logic [63:0] mask);
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  integer pulses;
  pulses = u_efuse.pulses;
  for (int c = 0; c < NC; c = c + 1) set_repair_bit(c, 1'b0);
  bist_select(mask);
  bist_start();
  bist_access(1'b1, REG_FUSE_CTRL, 32'd1 << FUSE_CTRL_PROGRAM_BIT, data, error);
  check_eq("PSLVERR of FUSE_CTRL during a run", error, 1'b1);
  bist_access(1'b1, REG_REPAIR_SEL, 32'd1 << RSEL_GO_BIT, data, error);
  check_eq("PSLVERR of REPAIR_SEL during a run", error, 1'b1);
  bist_read(REG_STATUS, status);
  if (status[STATUS_BUSY_LSB+:4] == 0) fail("run over before the refused requests were checked");
  check_eq("STATUS.FUSE_BUSY during a run", status[STATUS_FUSE_BUSY_BIT], 1'b0);
  script_wait_idle();
  check_eq("eFuse pulses after the refused programming", u_efuse.pulses, pulses);
endtask

// Start, FUSE_CTRL and REPAIR_SEL while a programming runs
task automatic refuse_in_program();
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  fuse_program();
  bist_access(1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  check_eq("PSLVERR of a start during programming", error, 1'b1);
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR of a start during programming", data[2:0], 3'd3);
  bist_access(1'b1, REG_FUSE_CTRL, 32'd1 << FUSE_CTRL_PROGRAM_BIT, data, error);
  check_eq("PSLVERR of FUSE_CTRL during programming", error, 1'b1);
  bist_access(1'b1, REG_REPAIR_SEL, 32'd1 << RSEL_GO_BIT, data, error);
  check_eq("PSLVERR of REPAIR_SEL during programming", error, 1'b1);
  bist_read(REG_STATUS, status);
  if (!status[STATUS_FUSE_BUSY_BIT]) fail("programming over before the refused requests were checked");
  check_eq("STATUS.BUSY during programming", status[STATUS_BUSY_LSB+:4], 4'd0);
  wait_fuse_idle(200000);
endtask

// Start during a REPAIR_SEL read, over APB or WDR_REG
// Samples are taken at the falling clk edge, so they show what the next rising edge
// performs: the macro enables of every memory and the START's APB transfer.
localparam integer RSEL_QUIET = 256;
localparam integer RSEL_POLL_LIMIT = 400;
bit rsel_watch = 1'b0;
integer rsel_memory;
integer rsel_cluster;
integer rsel_ops;
integer rsel_apb_starts;
bit rsel_isolated;
longint rsel_update_cycle;

always @(negedge clk)
  if (rsel_watch) begin
    if (|macro_active) rsel_ops = rsel_ops + 1;
    if (psel && penable && pready === 1'b1 && pwrite && paddr == {REG_RUN_CTRL, 2'b00}) begin
      rsel_apb_starts = rsel_apb_starts + 1;
      rsel_isolated = test_active[rsel_memory];
    end
  end

always @(posedge tck)
  if (rsel_watch && rsel_update_cycle < 0 && wsp_updatewr[rsel_cluster] === 1'b1) rsel_update_cycle = cycle;

task automatic rsel_wait_go(input integer g, input longint written);
  logic [31:0] go;
  bit error;
  go = 32'd1 << RSEL_GO_BIT;
  while (go[RSEL_GO_BIT] && cycle - written < 1000) apb_read({REG_REPAIR_SEL, 2'b00}, go, error);
  if (go[RSEL_GO_BIT]) fail($sformatf("REPAIR_SEL.GO of memory %0d still set after 1000 cycles", g));
  else note($sformatf("GO read 0 %0d cycles after the REPAIR_SEL write", cycle - written));
endtask

task automatic rsel_start(input integer g, input string path, input [RUN_ERR_W-1:0] reason,
                          input integer address, input logic [SPARE_FIELDS*16-1:0] expected);
  logic [31:0] status_before;
  logic [31:0] results_before[0:7];
  logic [31:0] data;
  logic [31:0] poll;
  logic [31:0] go;
  logic [31:0] select;
  logic [SPARE_FIELDS*16-1:0] fields;
  logic [MAX_DW-1:0] word;
  logic [MAX_DW-1:0] seen;
  logic [MAX_DW-1:0] width_mask;
  bit sec;
  bit ded;
  bit error;
  bit poll_error;
  bit refused;
  longint written;
  integer shifts;
  integer c;
  c = mem_cluster(g);
  select = (32'd1 << RSEL_GO_BIT) | g;

  // Memory alone, plain run, and the state the refused start must leave
  for (int n = 0; n < NC; n = n + 1) set_repair_bit(n, 1'b0);
  bist_select(64'd1 << g);
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR before the REPAIR_SEL read", data[RUN_ERR_W-1:0], RUN_ERR_NONE);
  bist_read(REG_STATUS, status_before);
  for (int n = 0; n < 8; n = n + 1) bist_read(REG_RESULT0 + n, results_before[n]);
  if (path == "wsp") wsp_regacc_select(c);

  // Complement the spare row's word that a run writes first. The last run left the
  // background there, which a write lost to the rotating segment would not disturb.
  width_mask = (MAX_DW'(1) << (mem_shape(g) == SHAPE_S72 ? S72_FDW : T128_DW)) - 1;
  func_read(g, address, word, sec, ded);
  func_write(g, address, ~word & width_mask);
  func_read(g, address, seen, sec, ded);
  check_eq($sformatf("memory %0d word 0x%0h after its complement was written", g, address), seen, ~word & width_mask);
  clk_wait(2);

  rsel_memory = g;
  rsel_cluster = c;
  rsel_ops = 0;
  rsel_apb_starts = 0;
  rsel_isolated = 1'b0;
  rsel_update_cycle = -1;
  rsel_watch = 1'b1;
  if (path == "apb") begin
    // REPAIR_SEL, then the start in the very next transfer
    note($sformatf("REPAIR_SEL read of memory %0d, then a start over APB", g));
    apb_write({REG_REPAIR_SEL, 2'b00}, select, error);
    written = cycle;
    if (error) fail($sformatf("REPAIR_SEL write for memory %0d refused", g));
    apb_write({REG_RUN_CTRL, 2'b00}, 32'd1 << RUN_CTRL_START_BIT, refused);
    apb_read({REG_REPAIR_SEL, 2'b00}, go, poll_error);
    note($sformatf("start transfer %0d cycles after the REPAIR_SEL write: PSLVERR %0d, test_active %0d, GO %0d after it",
                   cycle - written, refused, rsel_isolated, go[RSEL_GO_BIT]));
    check_eq("APB transfers of RUN_CTRL seen by the watch", rsel_apb_starts, 1);
    if (!go[RSEL_GO_BIT]) fail("REPAIR_SEL.GO read 0 right after the start, so the start missed the read");
    rsel_wait_go(g, written);
  end else begin
    // The REPAIR_SEL write goes in during the last shift of the start's scan, before its Update edge.
    // The first RUN_ERR read that shows the refusal comes after the start landed, so a GO
    // read of 1 after it proves that the read was still in progress.
    note($sformatf("REPAIR_SEL read of memory %0d over APB, then a start through the WSP of cluster %0d", g, c));
    fork
      wdr_access(PATH_WSP, c, 1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, refused);
      begin
        shifts = 0;
        while (shifts < WDR_REG_W) begin
          @(posedge tck);
          if (wsp_shiftwr[rsel_cluster] === 1'b1) shifts = shifts + 1;
        end
        apb_write({REG_REPAIR_SEL, 2'b00}, select, error);
        written = cycle;
        if (error) fail($sformatf("REPAIR_SEL write for memory %0d refused", g));
        poll = '0;
        while (poll[RUN_ERR_W-1:0] != reason && cycle - written < RSEL_POLL_LIMIT)
          apb_read({REG_RUN_ERR, 2'b00}, poll, poll_error);
        apb_read({REG_REPAIR_SEL, 2'b00}, go, poll_error);
        if (poll[RUN_ERR_W-1:0] != reason)
          fail($sformatf("RUN_ERR never read %0d within %0d cycles of the REPAIR_SEL write, so the start's landing is unknown",
                         reason, RSEL_POLL_LIMIT));
        else begin
          note($sformatf("RUN_ERR read %0d and then GO %0d, %0d cycles after the REPAIR_SEL write", reason,
                         go[RSEL_GO_BIT], cycle - written));
          if (!go[RSEL_GO_BIT]) fail("REPAIR_SEL.GO read 0 after the refusal showed, so the start missed the read");
        end
        rsel_wait_go(g, written);
      end
    join
    if (rsel_update_cycle < written) fail("start's Update edge not after the REPAIR_SEL write");
    else note($sformatf("start's Update edge %0d cycles after the REPAIR_SEL write, ERROR %0d", rsel_update_cycle - written,
                        refused));
  end
  check_eq($sformatf("%s of the start during the read", path == "apb" ? "PSLVERR" : "ERROR"), refused, 1'b1);

  // Keep watching for an op after the read
  clk_wait(RSEL_QUIET);
  rsel_watch = 1'b0;
  check_eq($sformatf("cycles with a macro op from the REPAIR_SEL write to %0d cycles after GO read 0", RSEL_QUIET),
           rsel_ops, 0);

  // Nothing but RUN_ERR changed
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR of the start during the read", data[RUN_ERR_W-1:0], reason);
  bist_read(REG_STATUS, data);
  check_eq("STATUS after the refused start", data, status_before);
  for (int n = 0; n < 8; n = n + 1) begin
    bist_read(REG_RESULT0 + n, data);
    check_eq($sformatf("RESULT%0d after the refused start", n), data, results_before[n]);
  end
  bist_read(REG_REPAIR_DATA0, data);
  fields[31:0] = data;
  bist_read(REG_REPAIR_DATA1, data);
  fields[63:32] = data;
  check_eq($sformatf("REPAIR_DATA of memory %0d", g), fields, expected);
  check_eq($sformatf("repair ports of memory %0d", g), in_service(port_fields(g)), in_service(expected));

  // Let a start that went through end, and show what it did
  if (!refused) begin
    script_wait_idle();
    bist_read(REG_RESULT0 + g / 8, data);
    note($sformatf("the accepted start ended memory %0d with result %0d", g, result_of(data, g)));
  end
endtask

// Repair ports of the watched memories stay as they were until traffic_stop
bit traffic_stop;

task automatic watch_ports(input logic [63:0] watched, input string what);
  logic [SPARE_FIELDS*16-1:0] held[0:63];
  integer changes;
  for (int g = 0; g < NM; g = g + 1) held[g] = in_service(port_fields(g));
  changes = 0;
  while (!traffic_stop) begin
    @(posedge clk);
    for (int g = 0; g < NM; g = g + 1)
      if (watched[g] && in_service(port_fields(g)) !== held[g]) begin
        changes = changes + 1;
        if (changes <= 4) fail($sformatf("repair ports of memory %0d changed %s", g, what));
        held[g] = in_service(port_fields(g));
      end
  end
endtask

// Repair ports change only while their memory is isolated, or before func_rst_n
logic [SPARE_FIELDS*16-1:0] port_sample[0:63];
bit active_sample[0:63];
integer port_errors = 0;

always @(posedge clk) begin : port_static_check
  #1;
  for (int g = 0; g < NM; g = g + 1) begin
    if (func_rst_n === 1'b1 && !test_active[g] && !active_sample[g] && in_service(port_fields(g)) !== port_sample[g]) begin
      port_errors = port_errors + 1;
      if (port_errors <= 4) fail($sformatf("repair ports of memory %0d changed while it was not isolated", g));
    end
    port_sample[g] = in_service(port_fields(g));
    active_sample[g] = test_active[g];
  end
end

// Functional traffic on one memory while stop is clear; an op that meets the
// memory's isolation leaves its word unknown. A ROM takes reads of its image alone.
task automatic traffic(input integer g, input logic [MAX_AW-1:0] addresses[$], output integer ops,
                       output integer isolated);
  logic [MAX_DW-1:0] shadow[$];
  bit known[$];
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  bit touched;
  bit rom;
  integer n;
  ops = 0;
  isolated = 0;
  rom = mem_shape(g) == SHAPE_R32;
  foreach (addresses[i]) begin
    shadow.push_back(rom ? rom_image_word(addresses[i]) : random_word(g));
    known.push_back(1'b1);
    if (!rom) func_write(g, addresses[i], shadow[i]);
  end
  while (!traffic_stop) begin
    n = $urandom % addresses.size();
    touched = test_active[g];
    if (!rom && $urandom % 2) begin
      shadow[n] = random_word(g);
      func_write(g, addresses[n], shadow[n]);
      touched = touched | test_active[g];
      known[n] = !touched;
    end else begin
      func_read(g, addresses[n], seen, sec, ded);
      touched = touched | test_active[g];
      if (!touched && known[n])
        check_eq($sformatf("memory %0d functional read of 0x%0h", g, addresses[n]), seen, shadow[n]);
    end
    if (touched) isolated = isolated + 1;
    ops = ops + 1;
  end
  foreach (addresses[i]) begin
    if (!known[i]) continue;
    func_read(g, addresses[i], seen, sec, ded);
    check_eq($sformatf("memory %0d read of 0x%0h after the traffic", g, addresses[i]), seen, shadow[i]);
  end
endtask

task automatic run_with_traffic(input logic [63:0] mask, input bit repair, input integer g,
                                input logic [MAX_AW-1:0] addresses[$]);
  integer ops;
  integer isolated;
  for (int c = 0; c < NC; c = c + 1) set_repair_bit(c, repair);
  bist_select(mask);
  window_arm = window_arm + 1;
  clk_wait(2);
  traffic_stop = 1'b0;
  bist_start();
  fork
    begin
      script_wait_idle();
      traffic_stop = 1'b1;
    end
    traffic(g, addresses, ops, isolated);
    watch_ports(64'd1 << g, "during a run that does not select it");
  join
  note($sformatf("%0d functional operations on memory %0d during the run", ops, g));
  check_eq($sformatf("ops of memory %0d that met its isolation", g), isolated, 0);
  if (ops < 8) fail("too little functional traffic during the run");
  clk_wait(4);
endtask

// Watch the ports of the traffic memories only, because the pending memory's ports shift
// during its own chain access while it is isolated, which the port check above allows
task automatic program_with_traffic(input integer memories[$]);
  integer ops[0:1];
  integer isolated[0:1];
  logic [MAX_AW-1:0] chosen[0:1][$];
  if (memories.size() != 2) begin
    fail("programming traffic needs two memories");
    return;
  end
  for (int m = 0; m < 2; m = m + 1)
    for (int i = 0; i < 8; i = i + 1) chosen[m].push_back($urandom % memory_words(memories[m]));
  traffic_stop = 1'b0;
  fuse_program();
  fork
    begin
      wait_fuse_idle(200000);
      traffic_stop = 1'b1;
    end
    watch_ports((64'd1 << memories[0]) | (64'd1 << memories[1]), "during programming");
    traffic(memories[0], chosen[0], ops[0], isolated[0]);
    traffic(memories[1], chosen[1], ops[1], isolated[1]);
  join
  for (int m = 0; m < 2; m = m + 1) begin
    note($sformatf("%0d functional operations on memory %0d during programming, %0d met its isolation", ops[m],
                   memories[m], isolated[m]));
    if (ops[m] < 8) fail($sformatf("too little functional traffic on memory %0d", memories[m]));
  end
endtask

// trst_n or WRSTN of one cluster during a programming, then an access in the first cycle after it
task automatic program_under(input string domain, input integer c);
  logic [JTAG_MAX-1:0] out;
  logic [WIR_W-1:0] captured;
  integer target;
  longint start;
  fuse_program();
  target = u_efuse.pulses + 3;
  start = cycle;
  while (u_efuse.pulses < target && cycle - start < 100000) @(posedge clk);
  if (domain == "trst") begin
    note("trst_n during programming");
    tap_reset();
    jtag_reset_tms();
    jtag_dr(32, '0, out);
    check_eq("IDCODE after trst_n during programming", out[31:0], IDCODE);
  end else begin
    note($sformatf("WRSTN of cluster %0d during programming", c));
    wsp_reset(c);
    wsp_wir(c, WIR_BYPASS, captured);
    check_eq("WIR captured after WRSTN during programming", captured, WIR_BYPASS);
  end
  wait_fuse_idle(200000);
endtask

// Power-on load time from the rst_n release to func_rst_n
longint rst_release_cycle;

always @(posedge rst_n) rst_release_cycle = cycle;

task automatic check_load_time(input longint bound, input integer records);
  longint taken;
  if (func_release_cycle <= rst_release_cycle) begin
    fail("func_rst_n has not risen since the last rst_n release");
    return;
  end
  taken = func_release_cycle - rst_release_cycle;
  $display("FIGURE power-on load with %0d records: %0d cycles from rst_n release to func_rst_n, bound %0d", records,
           taken, bound);
  if (taken > bound) fail($sformatf("power-on load took %0d cycles, bound %0d", taken, bound));
endtask

// rst_n in the program pulse that follows PULSE completed ones, in the pulse cycle that
// cut_cycle gives for the cut's place in the test, so successive cuts land in the first
// cycle, the last one and cycles between. The eFuse model blows the cut bit when BLOWS
// is set, since the macro decides.
localparam integer CUT_POINTS = 6;
localparam integer PULSE_LENGTH = 8;
integer cut_number = 0;

function automatic integer cut_cycle(input integer n);
  case (n % CUT_POINTS)
    0: cut_cycle = 0;
    1: cut_cycle = PULSE_LENGTH - 1;
    2: cut_cycle = 3;
    3: cut_cycle = PULSE_LENGTH - 2;
    4: cut_cycle = PULSE_LENGTH - 1;
    default: cut_cycle = 0;
  endcase
endfunction

task automatic program_cut(input integer pulse, input integer bit_index, input bit blows);
  integer base;
  integer cuts;
  integer rises;
  integer offset;
  longint start;
  base = u_efuse.pulses;
  cuts = u_efuse.cuts;
  offset = cut_cycle(cut_number);
  cut_number = cut_number + 1;
  u_efuse.cut_blows = blows;
  u_efuse.cut_expected = 1'b1;
  fuse_program();
  start = cycle;
  while (u_efuse.pulses < base + pulse && cycle - start < 100000) @(negedge clk);
  while (efuse_pgm !== 1'b1 && cycle - start < 100000) @(negedge clk);
  if (efuse_pgm !== 1'b1) begin
    fail($sformatf("program pulse %0d of the programming never started", pulse));
    return;
  end
  check_eq("bit of the program pulse that the reset cuts", efuse_bit, bit_index);

  // Assert rst_n between clk edges, in pulse cycle OFFSET counted from 0
  if (offset > 0) begin
    clk_wait(offset);
    @(negedge clk);
  end
  #(CLK_HALF / 2);
  rst_n = 1'b0;
  #1;
  if (blows)
    note($sformatf("rst_n in cycle %0d of program pulse %0d (bit %0d), which the eFuse model blows", offset, pulse,
                   bit_index));
  else
    note($sformatf("rst_n in cycle %0d of program pulse %0d (bit %0d), which the eFuse model leaves intact", offset,
                   pulse, bit_index));
  check_eq("efuse_pgm right after rst_n falls, before a clk edge", efuse_pgm, 1'b0);
  check_eq("efuse_rd right after rst_n falls, before a clk edge", efuse_rd, 1'b0);
  check_eq("efuse_bit right after rst_n falls, before a clk edge", efuse_bit, bit_index);

  // Check the address through the reset
  @(posedge clk);
  #1;
  check_eq("efuse_bit after the first clk edge of the cutting rst_n", efuse_bit, bit_index);
  clk_wait(2);
  #1;
  check_eq("efuse_bit after the third clk edge of the cutting rst_n", efuse_bit, 11'd0);
  @(negedge clk);
  check_core_in_reset("three cycles into the rst_n that cut a pulse");
  clk_wait(1);
  @(negedge clk);
  rises = func_rises;
  rst_n = 1'b1;
  wait_repair_ready(5000);
  clk_wait(4);
  rises = func_rises - rises;
  u_efuse.cut_expected = 1'b0;
  check_eq("program pulses cut short by rst_n", u_efuse.cuts - cuts, 1);
  check_eq("program pulses completed before the cut", u_efuse.pulses - base, pulse);
  check_eq("func_rst_n rises after the cut", rises, 1);
  check_eq("rising clk edges of the cut pulse", u_efuse.cut_length, offset);
  note($sformatf("cut pulse saw %0d rising clk edges, bit %0d reads %0d, efuse_bit errors so far %0d",
                 u_efuse.cut_length, bit_index, u_efuse.fuse_bit(bit_index), u_efuse.bit_errors));
endtask

// The power-on load at the ports. The load isolates no memory, a wrapper hold
// still does, and functional requests reach the macros while func_rst_n is low.
// A held memory may show test_active low for up to six cycles after the rst_n
// release, the reset synchronizer and the mode synchronizer taking up to three
// cycles each.
localparam integer HOLD_SYNC_CYCLES = 6;

bit load_watch_on = 1'b0;
integer load_watch_cluster;
integer load_watch_active;
integer load_watch_held;
integer load_watch_changes[0:63];

always @(posedge clk) begin : load_watch
  static logic [SPARE_FIELDS*16-1:0] previous[0:63];
  bit held;
  #1;
  for (int g = 0; g < NM; g = g + 1) begin
    held = load_watch_cluster >= 0 && mem_cluster(g) == load_watch_cluster;
    if (load_watch_on) begin
      if (rst_n !== 1'b1 || !held) begin
        if (test_active[g] !== 1'b0) begin
          load_watch_active = load_watch_active + 1;
          if (load_watch_active <= 4) fail($sformatf("test_active of memory %0d high during the power-on load", g));
        end
      end else if (cycle - rst_release_cycle > HOLD_SYNC_CYCLES && test_active[g] !== 1'b1) begin
        load_watch_held = load_watch_held + 1;
        if (load_watch_held <= 4) fail($sformatf("test_active of held memory %0d low during the power-on load", g));
      end
      if (port_fields(g) !== previous[g]) load_watch_changes[g] = load_watch_changes[g] + 1;
    end
    previous[g] = port_fields(g);
  end
end

// One functional read of a ROM, checked at its macro port and against the image
task automatic load_rom_request(input integer g);
  logic [MAX_AW-1:0] address;
  integer k;
  k = mem_local(g);
  address = (g * 37 + 5) % memory_words(g);
  @(negedge clk);
  fr32_me[k] = 1'b1;
  fr32_addr[k*R32_AW+:R32_AW] = address[R32_AW-1:0];
  #1;
  check_eq($sformatf("ROM %0d macro read during the load", g), {mr32_me[k], mr32_cken[k], mr32_addr[k*R32_AW+:R32_AW]},
           {2'b11, address[R32_AW-1:0]});
  @(negedge clk);
  func_idle(g);
  check_eq($sformatf("ROM %0d read data during the load", g), fr32_rdata[k*R32_DW+:R32_DW],
           rom_image_word(address) & 32'hFFFF_FFFF);
endtask

// One functional write and read per memory outside the hold, each checked at
// the macro port in the cycle it is driven; a ROM takes the read alone
task automatic load_requests(input integer held, output integer checked);
  logic [MAX_DW-1:0] data;
  logic [MAX_AW-1:0] address;
  integer k;
  checked = 0;
  for (int g = 0; g < NM; g = g + 1) begin
    if (held >= 0 && mem_cluster(g) == held) continue;
    if (mem_shape(g) == SHAPE_R32) begin
      load_rom_request(g);
      checked = checked + 1;
      continue;
    end
    k = mem_local(g);
    address = (g * 37 + 5) % memory_words(g);
    data = {$urandom, $urandom, $urandom, $urandom};
    @(negedge clk);
    case (mem_shape(g))
      SHAPE_S72: begin
        f72_me[k] = 1'b1;
        f72_we[k] = 1'b1;
        f72_addr[k*S72_AW+:S72_AW] = address[S72_AW-1:0];
        f72_wdata[k*S72_FDW+:S72_FDW] = data[S72_FDW-1:0];
        #1;
        check_eq($sformatf("S72 memory %0d macro write during the load", g),
                 {m72_me[k], m72_we[k], m72_addr[k*S72_AW+:S72_AW]}, {2'b11, address[S72_AW-1:0]});
      end
      SHAPE_T128: begin
        f128_we[k] = 1'b1;
        f128_waddr[k*T128_AW+:T128_AW] = address[T128_AW-1:0];
        f128_wdata[k*T128_DW+:T128_DW] = data[T128_DW-1:0];
        #1;
        check_eq($sformatf("T128 memory %0d macro write during the load", g),
                 {m128_we[k], m128_wcken[k], m128_waddr[k*T128_AW+:T128_AW]}, {2'b11, address[T128_AW-1:0]});
        check_eq($sformatf("T128 memory %0d macro write data during the load", g), m128_din[k*T128_DW+:T128_DW],
                 data[T128_DW-1:0]);
      end
      default: begin
        f32_me[k] = 1'b1;
        f32_we[k] = 1'b1;
        f32_addr[k*S32_AW+:S32_AW] = address[S32_AW-1:0];
        f32_wdata[k*S32_DW+:S32_DW] = data[S32_DW-1:0];
        #1;
        check_eq($sformatf("S32 memory %0d macro write during the load", g),
                 {m32_me[k], m32_we[k], m32_addr[k*S32_AW+:S32_AW], m32_din[k*S32_DW+:S32_DW]},
                 {2'b11, address[S32_AW-1:0], data[S32_DW-1:0]});
      end
    endcase
    @(negedge clk);
    func_idle(g);
    @(negedge clk);
    case (mem_shape(g))
      SHAPE_S72: begin
        f72_me[k] = 1'b1;
        f72_addr[k*S72_AW+:S72_AW] = address[S72_AW-1:0];
        #1;
        check_eq($sformatf("S72 memory %0d macro read during the load", g),
                 {m72_me[k], m72_we[k], m72_addr[k*S72_AW+:S72_AW]}, {2'b10, address[S72_AW-1:0]});
      end
      SHAPE_T128: begin
        f128_re[k] = 1'b1;
        f128_raddr[k*T128_AW+:T128_AW] = address[T128_AW-1:0];
        #1;
        check_eq($sformatf("T128 memory %0d macro read during the load", g),
                 {m128_re[k], m128_rcken[k], m128_raddr[k*T128_AW+:T128_AW]}, {2'b11, address[T128_AW-1:0]});
      end
      default: begin
        f32_me[k] = 1'b1;
        f32_addr[k*S32_AW+:S32_AW] = address[S32_AW-1:0];
        #1;
        check_eq($sformatf("S32 memory %0d macro read during the load", g),
                 {m32_me[k], m32_we[k], m32_addr[k*S32_AW+:S32_AW]}, {2'b10, address[S32_AW-1:0]});
      end
    endcase
    @(negedge clk);
    func_idle(g);

    // S32 has no spares, so its word is read back whatever the load does
    if (mem_shape(g) == SHAPE_S32)
      check_eq($sformatf("S32 memory %0d read data during the load", g), f32_rdata[k*S32_DW+:S32_DW], data[S32_DW-1:0]);
    checked = checked + 1;
  end
endtask

task automatic reset_watch(input integer held);
  logic [WIR_W-1:0] captured;
  integer checked;
  longint start;

  // Hold the cluster before the reset
  if (held >= 0) begin
    wsp_wir(held, WIR_SAFE, captured);
    clk_wait(8);
    check_eq($sformatf("test_active of cluster %0d under WS_SAFE before the reset", held), cluster_active(held), 1'b1);
  end

  // Reset and watch the load
  load_watch_cluster = held;
  load_watch_active = 0;
  load_watch_held = 0;
  for (int g = 0; g < 64; g = g + 1) load_watch_changes[g] = 0;
  load_watch_on = 1'b1;
  @(negedge clk);
  rst_n = 1'b0;
  clk_wait(4);
  @(negedge clk);
  rst_n = 1'b1;
  load_requests(held, checked);
  note($sformatf("%0d memories took a functional write and read during the load", checked));
  check_eq("func_rst_n after the functional requests", func_rst_n, 1'b0);
  start = cycle;
  while (func_rst_n !== 1'b1 && cycle - start < 5000) @(negedge clk);
  clk_wait(4);
  load_watch_on = 1'b0;
  note($sformatf("power-on load watched: %0d cycles of test_active on memories outside a hold, %0d of a held memory without it",
                 load_watch_active, load_watch_held));
  for (int g = 0; g < NM; g = g + 1) begin
    if (!wm_shape_repairable(mem_shape(g))) continue;
    note($sformatf("memory %0d repair ports changed in %0d cycles, now 0x%016h", g, load_watch_changes[g],
                   in_service(port_fields(g))));
    if (in_service(port_fields(g)) != '0 && load_watch_changes[g] == 0)
      fail($sformatf("memory %0d shows spares in service but its ports never moved in the load", g));
  end
  wait_repair_ready(5000);

  // End the hold
  if (held >= 0) begin
    wsp_wir(held, WIR_BYPASS, captured);
    clk_wait(8);
    check_eq($sformatf("test_active of cluster %0d after WS_BYPASS", held), cluster_free(held), 1'b1);
  end
endtask

// Repair with a new fault injected once the memory's ports show the tentative segment
task automatic script_run_inject(input logic [63:0] mask, input integer g, input integer phase,
                                 input logic [63:0] target);
  start_and_wait_step(mask, g, "verify", 0, target);
  note($sformatf("faults of phase %0d added to memory %0d in its verify rerun", phase, g));
  mem_add_faults(g, script_file, phase);
  script_wait_idle();
  clk_wait(4);
endtask

// Raw repair port changes, and those in a cycle after one without isolation
integer raw_changes[0:63];
integer raw_unisolated[0:63];
bit raw_watch;

always @(posedge clk) begin : raw_port_watch
  logic [SPARE_FIELDS*16-1:0] ports;
  static logic [SPARE_FIELDS*16-1:0] previous[0:63];
  static bit active_before[0:63];
  #1;
  for (int g = 0; g < NM; g = g + 1) begin
    ports = port_fields(g);
    if (raw_watch && ports !== previous[g]) begin
      raw_changes[g] = raw_changes[g] + 1;
      if (!active_before[g]) raw_unisolated[g] = raw_unisolated[g] + 1;
    end
    previous[g] = ports;
    active_before[g] = test_active[g];
  end
end

task automatic raw_watch_start();
  for (int g = 0; g < 64; g = g + 1) begin
    raw_changes[g] = 0;
    raw_unisolated[g] = 0;
  end
  raw_watch = 1'b1;
endtask

// Programming with traffic on every memory without pending spares. Their
// isolation and ports must not move, and every port change of a pending memory
// must come with test_active high since the cycle before.
task automatic program_pending(input logic [63:0] pending);
  integer ops[0:63];
  integer isolated[0:63];
  integer active_cycles[0:63];
  logic [MAX_AW-1:0] chosen[0:63][$];
  integer users;
  users = 0;
  for (int g = 0; g < NM; g = g + 1) begin
    active_cycles[g] = 0;
    if (!pending[g]) begin
      for (int i = 0; i < 8; i = i + 1) chosen[g].push_back($urandom % memory_words(g));
      users = users + 1;
    end
  end
  note($sformatf("programming of pending memories 0x%0h beside traffic on %0d memories", pending, users));
  traffic_stop = 1'b0;
  raw_watch_start();
  fuse_program();
  fork
    begin
      wait_fuse_idle(200000);
      traffic_stop = 1'b1;
    end
    begin
      while (!traffic_stop) begin
        @(posedge clk);
        for (int g = 0; g < NM; g = g + 1) if (!pending[g] && test_active[g]) active_cycles[g] = active_cycles[g] + 1;
      end
    end
    begin
      for (int g = 0; g < NM; g = g + 1)
        if (!pending[g])
          fork
            automatic integer m = g;
            traffic(m, chosen[m], ops[m], isolated[m]);
          join_none
      wait fork;
    end
  join
  raw_watch = 1'b0;
  for (int g = 0; g < NM; g = g + 1) begin
    if (pending[g]) begin
      note($sformatf("memory %0d repair ports changed in %0d cycles during programming, %0d without isolation", g,
                     raw_changes[g], raw_unisolated[g]));
      if (raw_changes[g] == 0) fail($sformatf("no chain access of pending memory %0d seen at its repair ports", g));
      check_eq($sformatf("port changes of pending memory %0d without test_active the cycle before", g),
               raw_unisolated[g], 0);
    end else begin
      note($sformatf("memory %0d: %0d functional operations, %0d met isolation, %0d isolated cycles", g, ops[g],
                     isolated[g], active_cycles[g]));
      if (ops[g] < 8) fail($sformatf("too little functional traffic on memory %0d", g));
      check_eq($sformatf("isolated cycles of memory %0d without pending spares", g), active_cycles[g], 0);
      check_eq($sformatf("repair port changes of memory %0d without pending spares", g), raw_changes[g], 0);
    end
  end
endtask

// WSP raw sequences: shift a WIR value without its update, then the update alone
task automatic wsp_wir_shift_only(input integer c, input [WIR_W-1:0] instruction);
  bit unused;
  while (wsp_busy[c]) @(wsp_busy);
  wsp_busy[c] = 1'b1;
  wsp_step(c, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, unused);
  for (int i = 0; i < WIR_W; i = i + 1) wsp_step(c, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, instruction[i], unused);
  wsp_release(c);
  wsp_busy[c] = 1'b0;
endtask

task automatic wsp_wir_update_only(input integer c);
  bit unused;
  while (wsp_busy[c]) @(wsp_busy);
  wsp_busy[c] = 1'b1;
  wsp_step(c, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, unused);
  mark_update();
  wsp_release(c);
  wsp_busy[c] = 1'b0;
endtask

// Wait for the next change of memory g's raw repair ports, 0 when none comes
task automatic wait_port_change(input integer g, input integer limit, output longint seen);
  logic [SPARE_FIELDS*16-1:0] previous;
  longint start;
  previous = port_fields(g);
  start = cycle;
  seen = 0;
  while (seen == 0 && cycle - start < limit) begin
    @(posedge clk);
    #1;
    if (port_fields(g) !== previous) seen = cycle;
  end
endtask

// End the WS_SAFE hold of g's cluster once a chain access of g has begun, by
// WRSTN or by an UpdateWR of a BYPASS that the caller shifted in beforehand.
// The other memories must leave isolation while the access still runs.
task automatic hold_end_in_access(input integer g, input integer others[$], input bit by_reset, input string what);
  logic [SPARE_FIELDS*16-1:0] previous;
  longint first_change;
  longint released;
  longint last_change;
  integer c;
  c = mem_cluster(g);
  wait_port_change(g, 20000, first_change);
  if (first_change == 0) fail($sformatf("no chain access of memory %0d seen %s", g, what));
  else
    note($sformatf("chain access of memory %0d %s seen at cycle %0d, the hold ends by %s", g, what, first_change,
                   by_reset ? "WRSTN" : "UpdateWR"));
  if (by_reset) begin
    @(negedge clk);
    wsp_wrstn[c] = 1'b0;
    @(negedge clk);
    wsp_wrstn[c] = 1'b1;
  end else wsp_wir_update_only(c);

  if (first_change == 0) return;

  // Wait for the other memories to leave isolation
  released = 0;
  while (released == 0 && cycle - first_change < 200) begin
    @(posedge clk);
    #1;
    if (!test_active[others[0]]) released = cycle;
  end
  if (released == 0) begin
    fail($sformatf("memory %0d still isolated 200 cycles after the hold ended", others[0]));
    return;
  end
  foreach (others[n]) check_eq($sformatf("test_active of memory %0d after the hold", others[n]), test_active[others[n]], 1'b0);
  check_eq($sformatf("test_active of memory %0d when the hold ends in its chain access", g), test_active[g], 1'b1);

  // The access must still be moving the ports after that
  last_change = 0;
  previous = port_fields(g);
  while (test_active[g] && cycle - released < 1000) begin
    @(posedge clk);
    #1;
    if (port_fields(g) !== previous) last_change = cycle;
    previous = port_fields(g);
  end
  note($sformatf("cluster %0d left the hold at cycle %0d, memory %0d ports last moved at cycle %0d", c, released, g,
                 last_change));
  if (last_change <= released) fail($sformatf("the hold did not end during the chain access of memory %0d %s", g, what));
endtask

task automatic traffic_on(input integer others[$], output integer ops[$], output integer isolated[$]);
  integer counts[0:63];
  integer met[0:63];
  logic [MAX_AW-1:0] chosen[0:63][$];
  foreach (others[n]) for (int i = 0; i < 8; i = i + 1) chosen[others[n]].push_back($urandom % memory_words(others[n]));

  // Each memory starts once it is out of isolation, so its first writes land
  foreach (others[n])
    fork
      automatic integer m = others[n];
      begin
        while (test_active[m] && !traffic_stop) @(posedge clk);
        counts[m] = 0;
        met[m] = 0;
        if (!traffic_stop) traffic(m, chosen[m], counts[m], met[m]);
      end
    join_none
  wait fork;
  ops = {};
  isolated = {};
  foreach (others[n]) begin
    ops.push_back(counts[others[n]]);
    isolated.push_back(met[others[n]]);
  end
endtask

task automatic report_traffic(input integer others[$], input integer ops[$], input integer isolated[$]);
  foreach (others[n]) begin
    note($sformatf("memory %0d: %0d functional operations, %0d met isolation", others[n], ops[n], isolated[n]));
    if (ops[n] - isolated[n] < 8) fail($sformatf("too little functional traffic outside isolation on memory %0d", others[n]));
    check_eq($sformatf("repair port changes of memory %0d", others[n]), raw_changes[others[n]], 0);
  end
endtask

// Repair of g held in STEP by WS_SAFE, the hold ending in the write-back chain access
task automatic script_run_hold_chain(input logic [63:0] mask, input integer g, input string step, input integer delay,
                                     input logic [63:0] target, input integer others[$]);
  logic [WIR_W-1:0] captured;
  integer ops[$];
  integer isolated[$];
  integer c;
  c = mem_cluster(g);
  traffic_stop = 1'b0;
  fork
    begin
      start_and_wait_step(mask, g, step, delay, target);
      raw_watch_start();
      note($sformatf("WS_SAFE on cluster %0d through its WSP", c));
      wsp_wir(c, WIR_SAFE, captured);
      hold_end_in_access(g, others, 1'b1, "after the abort");
      script_wait_idle();
      clk_wait(200);
      traffic_stop = 1'b1;
    end
    traffic_on(others, ops, isolated);
  join
  raw_watch = 1'b0;
  report_traffic(others, ops, isolated);
  clk_wait(4);
endtask

// Programming of one pending memory under WS_SAFE on its cluster, the hold ending in its chain access
task automatic program_hold(input integer g, input integer others[$]);
  logic [WIR_W-1:0] captured;
  integer ops[$];
  integer isolated[$];
  integer c;
  c = mem_cluster(g);
  note($sformatf("WS_SAFE on cluster %0d through its WSP, then programming of memory %0d", c, g));
  wsp_wir(c, WIR_SAFE, captured);
  wsp_wir_shift_only(c, WIR_BYPASS);
  clk_wait(8);
  traffic_stop = 1'b0;
  raw_watch_start();
  fuse_program();
  fork
    begin
      hold_end_in_access(g, others, 1'b0, "in the programming");
      wait_fuse_idle(200000);
      clk_wait(200);
      traffic_stop = 1'b1;
    end
    traffic_on(others, ops, isolated);
  join
  raw_watch = 1'b0;
  report_traffic(others, ops, isolated);
endtask

task automatic script_step(input string line);
  string tokens[$];
  logic [63:0] target;
  logic [31:0] data;
  logic [MAX_AW-1:0] addresses[$];
  integer memories[$];
  split_tokens(line, tokens);
  if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") return;

  // Drop the timeline of earlier aborts once anything else may change the run
  if (!(tokens[0] inside {"abort_in", "abort_at", "abort_hits", "expect", "status", "cells", "segment", "bound", "irq",
                          "end_run"}))
    seq_forget();

  case (tokens[0])
    "preload": for (int n = 0; n < tokens[1].atoi(); n = n + 1) u_efuse.blow(tokens[2+n].atoi());
    "stuck_fuse": u_efuse.set_stuck(tokens[1].atoi());
    "reset": begin
      note("core reset and power-on load");
      pulse_core_reset();
    end
    "load": script_load(tokens[1].atoi(), 1'b0);
    "load_only": script_load(tokens[1].atoi(), 1'b1);
    "prog": begin
      note("program store write");
      script_program(tokens);
    end
    "ctrl": repair_configure(tokens[1].atoi(), tokens[2].atoi(), tokens[3].atoi(), tokens[4].atoi(), tokens[5].atoi() != 0);
    "run": begin
      if (tokens[2] == "1") note($sformatf("run of memories 0x%s with repair", tokens[1]));
      else note($sformatf("run of memories 0x%s", tokens[1]));
      script_run(tokens[1].atohex(), tokens[2] == "1");
    end
    "run_traffic": begin
      addresses = {};
      for (int n = 4; n < tokens.size(); n = n + 1) addresses.push_back(tokens[n].atohex());
      note($sformatf("run of memories 0x%s beside traffic on memory %s", tokens[1], tokens[3]));
      run_with_traffic(tokens[1].atohex(), tokens[2] == "1", tokens[3].atoi(), addresses);
    end
    "refuse_in_load": begin
      note("requests refused during the power-on load");
      refuse_in_load();
    end
    "trst_in_load": begin
      note("trst_n during the power-on load");
      trst_in_load();
    end
    "reset_in_load": begin
      note("rst_n again during the power-on load");
      reset_in_load();
    end
    "refuse_in_run": begin
      note("requests refused during a run");
      refuse_in_run(tokens[1].atohex());
    end
    "refuse_in_program": begin
      note("requests refused during programming");
      refuse_in_program();
    end
    "rsel_start": begin
      for (int s = 0; s < SPARE_FIELDS; s = s + 1) target[16*s+:16] = tokens[5+s].atohex();
      rsel_start(tokens[1].atoi(), tokens[2], tokens[3].atoi(), tokens[4].atohex(), target);
    end
    "program_traffic": begin
      memories = {};
      for (int n = 1; n < tokens.size(); n = n + 1) memories.push_back(tokens[n].atoi());
      note("fuse programming beside functional traffic");
      program_with_traffic(memories);
    end
    "program_under": program_under(tokens[1], tokens.size() > 2 ? tokens[2].atoi() : 0);
    "wrstn_in_load": wrstn_in_load(tokens[1].atoi());
    "run_hold": begin
      for (int s = 0; s < SPARE_FIELDS; s = s + 1) target[16*s+:16] = tokens[6+s].atohex();
      note($sformatf("repair of memory %s held in its %s step", tokens[2], tokens[3]));
      script_run_hold(tokens[1].atohex(), tokens[2].atoi(), tokens[3], tokens[4].atoi(), tokens[5], target);
    end
    "run_inject": begin
      for (int s = 0; s < SPARE_FIELDS; s = s + 1) target[16*s+:16] = tokens[4+s].atohex();
      note($sformatf("repair of memories 0x%s, memory %s meeting new faults in its verify rerun", tokens[1], tokens[2]));
      script_run_inject(tokens[1].atohex(), tokens[2].atoi(), tokens[3].atoi(), target);
    end
    "run_hold_chain": begin
      for (int s = 0; s < SPARE_FIELDS; s = s + 1) target[16*s+:16] = tokens[6+s].atohex();
      memories = {};
      for (int n = 10; n < tokens.size(); n = n + 1) memories.push_back(tokens[n].atoi());
      note($sformatf("repair of memory %s held in its %s step, the hold ending in a chain access", tokens[2], tokens[3]));
      script_run_hold_chain(tokens[1].atohex(), tokens[2].atoi(), tokens[3], tokens[4].atoi(), target, memories);
    end
    "program_hold": begin
      memories = {};
      for (int n = 3; n < tokens.size(); n = n + 1) memories.push_back(tokens[n].atoi());
      program_hold(tokens[1].atoi(), memories);
    end
    "program_pending": program_pending(tokens[1].atohex());
    "reset_watch": begin
      if (tokens[1] == "-1") note("core reset and power-on load, watched at the ports");
      else note($sformatf("core reset and power-on load under WS_SAFE on cluster %s, watched at the ports", tokens[1]));
      reset_watch(tokens[1].atoi());
    end
    "program_cut": program_cut(tokens[1].atoi(), tokens[2].atoi(), tokens[3] == "1");
    "reset_timed": begin
      note("core reset and power-on load, timed");
      pulse_core_reset();
    end
    "load_time": check_load_time(tokens[1].atoi(), tokens[2].atoi());
    "run_abort": begin
      for (int s = 0; s < SPARE_FIELDS; s = s + 1) target[16*s+:16] = tokens[5+s].atohex();
      note($sformatf("repair of memory %s aborted in its %s step", tokens[2], tokens[3]));
      script_run_abort(tokens[1].atohex(), tokens[2].atoi(), tokens[3], tokens[4].atoi(), target);
    end
    "abort_in": begin
      note($sformatf("repair of memory %s aborted %s cycles into %s visit %s", tokens[2], tokens[5], tokens[3], tokens[4]));
      script_abort_in(tokens[1].atohex(), tokens[2].atoi(), tokens[3], tokens[4].atoi(), tokens[5].atoi());
    end
    "abort_at": begin
      note($sformatf("repair of memory %s aborted at cycle %s of %s visit %s", tokens[2], tokens[5], tokens[3], tokens[4]));
      script_abort_at(tokens[1].atohex(), tokens[2].atoi(), tokens[3], tokens[4].atoi(), tokens[5].atoi());
    end
    "abort_hits": script_abort_hits(tokens);
    "expect": check_result(tokens[1].atoi(), tokens[2].atoi());
    "status": begin
      bist_read(controller_register(tokens[1].atoi(), CREG_REPAIR_STATUS), data);
      note($sformatf("controller %s REPAIR_STATUS 0x%08h", tokens[1], data));
      check_eq($sformatf("controller %s REPAIR_STATUS", tokens[1]), data,
               tokens[2].atoi() << RSTAT_MEM_LSB | tokens[3].atoi() << RSTAT_OUTCOME_LSB | tokens[4].atohex() << RSTAT_NEW_LSB |
               tokens[5].atohex() << RSTAT_BAD_LSB | tokens[6].atohex() << RSTAT_SUPERSEDED_LSB);
    end
    "cells": check_cover(tokens[1].atoi(), tokens);
    "segment": check_segment(tokens[1].atoi(), tokens);
    "bound": check_bound(tokens[1].atoi(), tokens[2].atoi(), tokens[3].atoi());
    "irq": begin
      bist_read(REG_IRQ_STATUS, data);
      check_eq($sformatf("IRQ_STATUS under mask 0x%s", tokens[1]), data & tokens[1].atohex(), tokens[2].atohex());
    end
    "end_run": check_eq("test_active after the run", test_active, '0);
    "program": begin
      note("fuse programming");
      fuse_program();
      wait_fuse_idle(200000);
    end
    "program_torn": program_torn(tokens[1].atoi());
    "program_reset":
    program_reset(tokens[1], tokens[2], tokens[3].atoi(), tokens[4].atoi(), tokens[5].atoi(), tokens[6].atoi(),
                  tokens[7].atoi());
    "load_reset": load_reset(tokens[1], tokens[2], tokens[3].atoi(), tokens[4].atoi());
    "fuse": check_fuse_status(tokens);
    "fuse_verify_error": begin
      bist_read(REG_FUSE_STATUS, data);
      note($sformatf("FUSE_STATUS 0x%08h", data));
      check_eq("FUSE_STATUS.VERIFY_ERR", data[FSTAT_VERIFY_ERR_BIT], 1'b1);
      check_eq("FUSE_STATUS.NO_ROOM", data[FSTAT_NO_ROOM_BIT], 1'b0);
    end
    "image": check_image(tokens);
    "done": note($sformatf("%s done, %0d errors so far", script_file, errors));
    default: fail($sformatf("unknown step in %s: %s", script_file, line));
  endcase
endtask

task automatic script_run_file(input string file);
  integer fd;
  integer n;
  integer g;
  bit in_steps;
  string line;
  string tokens[$];
  script_file = file;
  script_memories_with_faults = {};
  script_transient = {};
  seq_reset_tally();
  if (!$value$plusargs("RUN_LIMIT=%d", script_run_limit)) script_run_limit = 2000000;
  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open script %s", file));
    return;
  end
  note($sformatf("script %s", file));
  in_steps = 1'b0;
  while ($fgets(line, fd) > 0) begin
    if (in_steps) script_step(line);
    else begin
      split_tokens(line, tokens);
      if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") continue;
      case (tokens[0])
        "build": if (tokens[1] != scenario_build_name()) fail($sformatf("%s needs the %s build", file, tokens[1]));
        "phase": ;
        "fault": begin
          g = tokens[1].atoi();
          if (g >= NM) fail($sformatf("fault line for a memory this build lacks: %s", line));
          else if (!(g inside {script_memories_with_faults})) script_memories_with_faults.push_back(g);
        end
        "transient": script_transient.push_back(tokens[1].atoi());
        "steps": in_steps = 1'b1;
        default: fail($sformatf("unknown record in %s: %s", file, line));
      endcase
    end
  end
  $fclose(fd);
  if (!in_steps) fail($sformatf("%s has no steps", file));
endtask

task automatic test_repair_script();
  string file;
  if (!$value$plusargs("SCRIPT=%s", file)) begin
    fail("no +SCRIPT=file given");
    return;
  end
  bist_use_path();
  script_run_file(file);
endtask

// Dispatcher

task automatic run_repair_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_script": test_repair_script();
    default: found = 1'b0;
  endcase
endtask
