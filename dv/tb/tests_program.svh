// User program tests

localparam integer STREAM_REPORT_LIMIT = 10;

// Expected op stream of one memory
bit stream_armed;
integer stream_memory;
integer stream_shape;
integer stream_local;
integer stream_kind[$];
integer stream_element[$];
integer stream_op[$];
integer stream_address[$];
integer stream_x[$];
integer stream_y[$];
integer stream_pause[$];

// Monitor state
integer stream_index;
integer stream_errors;
integer stream_extra;
longint stream_last;
integer stream_last_element;

localparam integer STREAM_READ = 0;
localparam integer STREAM_WRITE = 1;
localparam integer STREAM_PAUSE = 2;

function automatic [MAX_DW-1:0] class_mask(input integer shape);
  case (shape)
    SHAPE_S72: class_mask = {{(MAX_DW - 72) {1'b0}}, {9{8'hAA}}};
    SHAPE_T128: class_mask = {16{8'hCC}};
    default: class_mask = {{(MAX_DW - 32) {1'b0}}, 32'hF0F0_F0F0};
  endcase
endfunction

function automatic [MAX_DW-1:0] shape_word_mask(input integer shape);
  case (shape)
    SHAPE_S72: shape_word_mask = {{(MAX_DW - 72) {1'b0}}, {72{1'b1}}};
    SHAPE_T128: shape_word_mask = {MAX_DW{1'b1}};
    default: shape_word_mask = {{(MAX_DW - 32) {1'b0}}, 32'hFFFF_FFFF};
  endcase
endfunction

// Test word of class values x and y
function automatic [MAX_DW-1:0] class_word(input integer shape, input integer x, input integer y);
  class_word = ((x != 0 ? ~class_mask(shape) : '0) | (y != 0 ? class_mask(shape) : '0)) & shape_word_mask(shape);
endfunction

task automatic stream_report(input string message);
  stream_errors = stream_errors + 1;
  if (stream_errors <= STREAM_REPORT_LIMIT) fail(message);
  else if (stream_errors == STREAM_REPORT_LIMIT + 1) fail("further op stream mismatches not shown");
endtask

// Compare one macro op with the next expected op and the pauses ahead of it
task automatic stream_compare(input bit write, input integer address, input logic [MAX_DW-1:0] data);
  longint pause_cycles;
  integer pauses;
  longint gap;
  logic [MAX_DW-1:0] expected;

  pause_cycles = 0;
  pauses = 0;
  while (stream_index < stream_kind.size() && stream_kind[stream_index] == STREAM_PAUSE) begin
    pause_cycles = pause_cycles + stream_pause[stream_index];
    pauses = pauses + 1;
    stream_index = stream_index + 1;
  end
  if (stream_index >= stream_kind.size()) begin
    stream_extra = stream_extra + 1;
    stream_report($sformatf("memory %0d: %s of 0x%0h beyond the expected stream", stream_memory, write ? "write" : "read",
                            address));
    return;
  end

  // Kind, address and written data
  expected = class_word(stream_shape, stream_x[stream_index], stream_y[stream_index]);
  if (write != (stream_kind[stream_index] == STREAM_WRITE) || address != stream_address[stream_index]
      || (write && data !== expected))
    stream_report($sformatf("memory %0d op %0d: seen %s 0x%0h data 0x%0h, expected %s element %0d op %0d 0x%0h x%0d y%0d",
                            stream_memory, stream_index, write ? "W" : "R", address, write ? data : '0,
                            stream_kind[stream_index] == STREAM_WRITE ? "W" : "R", stream_element[stream_index],
                            stream_op[stream_index], stream_address[stream_index], stream_x[stream_index],
                            stream_y[stream_index]));

  // No idle cycle inside an element, the pauses and a few cycles between elements
  if (stream_last >= 0) begin
    gap = longint'(cycle) - stream_last - 1;
    if (pauses == 0 && stream_element[stream_index] == stream_last_element) begin
      if (gap != 0) stream_report($sformatf("memory %0d: %0d idle cycles inside element %0d", stream_memory, gap,
                                            stream_element[stream_index]));
    end else if (gap < pause_cycles || gap > pause_cycles + 8 * (pauses + 1))
      stream_report($sformatf("memory %0d: %0d idle cycles ahead of element %0d, pauses of %0d cycles", stream_memory,
                              gap, stream_element[stream_index], pause_cycles));
  end
  stream_last = longint'(cycle);
  stream_last_element = stream_element[stream_index];
  stream_index = stream_index + 1;
endtask

// Sample the macro ports of the watched memory between clock edges
always @(negedge clk) begin : stream_monitor
  integer k;
  if (stream_armed) begin
    k = stream_local;
    case (stream_shape)
      SHAPE_S72:
      if (m72_me[k])
        stream_compare(m72_we[k], m72_addr[k*S72_AW+:S72_AW], {{(MAX_DW - S72_DW) {1'b0}}, m72_din[k*S72_DW+:S72_DW]});
      SHAPE_T128: begin
        if (m128_re[k] && m128_we[k]) stream_report($sformatf("memory %0d: test read and write in one cycle", stream_memory));
        if (m128_re[k]) stream_compare(1'b0, m128_raddr[k*T128_AW+:T128_AW], '0);
        if (m128_we[k]) stream_compare(1'b1, m128_waddr[k*T128_AW+:T128_AW], m128_din[k*T128_DW+:T128_DW]);
      end
      default:
      if (m32_me[k])
        stream_compare(m32_we[k], m32_addr[k*S32_AW+:S32_AW], {{(MAX_DW - S32_DW) {1'b0}}, m32_din[k*S32_DW+:S32_DW]});
    endcase
  end
end

// Read an op stream file into the expected queues
task automatic stream_load(input string file, output integer config_values[0:7], output logic [19:0] store[0:PROG_WORDS-1],
                           output bit has_store, output integer operations);
  integer fd;
  integer n;
  integer element;
  integer op;
  integer address;
  integer x;
  integer y;
  integer bound;
  string line;
  string keyword;

  stream_kind.delete();
  stream_element.delete();
  stream_op.delete();
  stream_address.delete();
  stream_x.delete();
  stream_y.delete();
  stream_pause.delete();
  has_store = 1'b0;
  operations = -1;
  for (n = 0; n < 8; n = n + 1) config_values[n] = -1;
  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open op stream %s", file));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", keyword) != 1 || keyword.substr(0, 0) == "#") continue;
    case (keyword)
      "cfg":
      if ($sscanf(line, "cfg %d %d %d %d %d %d %d %d", config_values[0], config_values[1], config_values[2],
                  config_values[3], config_values[4], config_values[5], config_values[6], config_values[7]) != 8)
        fail($sformatf("bad cfg record in %s: %s", file, line));
      "prog": begin
        n = $sscanf(line, "prog %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", store[0], store[1],
                    store[2], store[3], store[4], store[5], store[6], store[7], store[8], store[9], store[10], store[11],
                    store[12], store[13], store[14], store[15], store[16], store[17], store[18], store[19], store[20],
                    store[21], store[22], store[23]);
        if (n != PROG_WORDS) fail($sformatf("prog record with %0d words in %s", n, file));
        has_store = 1'b1;
      end
      "R", "W":
      if ($sscanf(line.substr(2, line.len() - 1), "%d %d %h %d %d", element, op, address, x, y) == 5) begin
        stream_kind.push_back(keyword == "W" ? STREAM_WRITE : STREAM_READ);
        stream_element.push_back(element);
        stream_op.push_back(op);
        stream_address.push_back(address);
        stream_x.push_back(x);
        stream_y.push_back(y);
        stream_pause.push_back(0);
      end else fail($sformatf("bad op record in %s: %s", file, line));
      "P":
      if ($sscanf(line, "P %d %d", element, x) == 2) begin
        stream_kind.push_back(STREAM_PAUSE);
        stream_element.push_back(element);
        stream_op.push_back(0);
        stream_address.push_back(0);
        stream_x.push_back(0);
        stream_y.push_back(0);
        stream_pause.push_back(x);
      end else fail($sformatf("bad pause record in %s: %s", file, line));
      "end":
      if ($sscanf(line, "end %d %d", operations, bound) != 2) fail($sformatf("bad end record in %s: %s", file, line));
      default: fail($sformatf("unknown record in %s: %s", file, line));
    endcase
  end
  $fclose(fd);
endtask

// Load the store, run one memory of the file's shape and compare its op stream
task automatic program_stream(input string name);
  integer config_values[0:7];
  logic [19:0] store[0:PROG_WORDS-1];
  logic [31:0] word;
  logic [31:0] data;
  logic [63:0] select;
  bit has_store;
  integer operations;
  integer n;
  integer c;
  integer seen;

  stream_load({CASES_FOLDER, "/", name}, config_values, store, has_store, operations);
  if (!has_store || config_values[0] < 0 || operations < 0) begin
    fail($sformatf("%s lacks its cfg, prog or end record", name));
    return;
  end
  stream_shape = config_values[0];
  stream_memory = shape_global(stream_shape, 0);
  stream_local = 0;
  c = mem_cluster(stream_memory);
  note($sformatf("%s: %s memory %0d, ALGO %0d, %0d ops expected", name, shape_name(stream_shape), stream_memory,
                 config_values[1], operations));

  // Store, selection and controller
  for (n = 0; n < PROG_WORDS; n = n + 1) bist_write(REG_PROG0 + n, {12'd0, store[n]});
  for (n = 0; n < PROG_WORDS; n = n + 1) begin
    bist_read(REG_PROG0 + n, data);
    check_eq($sformatf("PROG%0d read back", n), data, {12'd0, store[n]});
  end
  for (n = 0; n < NUM_WEIGHT_REGS; n = n + 1) bist_write(REG_WEIGHT0 + n, WEIGHT_RESET & weight_mask(n));
  bist_write(REG_BUDGET, BUDGET_RESET);
  select = '0;
  select[stream_memory] = 1'b1;
  bist_select(select);
  word = '0;
  word[CFG_ALGO_LSB+:ALGO_W] = config_values[1];
  word[CFG_ORDER_LSB+:2] = config_values[2];
  word[CFG_BG_LSB+:2] = config_values[3];
  word[CFG_PAUSE_SHIFT_LSB+:4] = config_values[5];
  bist_write(controller_register(c, CREG_CFG), word);
  bist_write(controller_register(c, CREG_PAUSE), config_values[4]);
  bist_write(controller_register(c, CREG_DIAG_START), 32'd0);
  bist_write(controller_register(c, CREG_STOP_AT), 32'd0);

  // Run with the monitor armed
  stream_index = 0;
  stream_errors = 0;
  stream_extra = 0;
  stream_last = -1;
  stream_last_element = -1;
  stream_armed = 1'b1;
  bist_start();
  bist_wait_idle(4 * stream_kind.size() + 400000);
  clk_wait(8);
  stream_armed = 1'b0;

  // Every expected op seen, nothing after
  seen = 0;
  for (n = 0; n < stream_index; n = n + 1) if (stream_kind[n] != STREAM_PAUSE) seen = seen + 1;
  note($sformatf("%s: %0d of %0d ops seen, %0d mismatches", name, seen, operations, stream_errors));
  if (seen != operations) fail($sformatf("%s: %0d ops seen, the model expects %0d", name, seen, operations));
  bist_read(REG_STATUS, data);
  check_eq($sformatf("STATUS.DONE of controller %0d after %s", c, name), data[STATUS_DONE_LSB+c], 1'b1);
  check_eq($sformatf("STATUS.ABORTED after %s", name), data[STATUS_ABORTED_BIT], 1'b0);
endtask

// Program store writes while a run uses it
task automatic program_guard();
  logic [19:0] store[0:PROG_WORDS-1];
  integer config_values[0:7];
  logic [31:0] data;
  logic [31:0] previous;
  logic [31:0] word;
  logic [63:0] select;
  bit has_store;
  bit error;
  bit idle;
  integer operations;
  integer g;
  integer c;
  integer n;

  // User run with long pauses, so the writes below meet it
  stream_load({CASES_FOLDER, "/ops_s32_prog.txt"}, config_values, store, has_store, operations);
  g = 0;
  c = mem_cluster(g);
  note($sformatf("PROG writes while memory %0d runs ALGO 33 from the store", g));
  for (n = 0; n < PROG_WORDS; n = n + 1) bist_write(REG_PROG0 + n, {12'd0, store[n]});
  select = '0;
  select[g] = 1'b1;
  bist_select(select);
  word = '0;
  word[CFG_ALGO_LSB+:ALGO_W] = 33;
  word[CFG_PAUSE_SHIFT_LSB+:4] = 4'd8;
  bist_write(controller_register(c, CREG_CFG), word);
  bist_write(controller_register(c, CREG_PAUSE), 32'd256);
  bist_start();
  wait_test_access(4'b1 << c, 20000);

  // Refused with no effect, on every store word touched
  for (n = 3; n < PROG_WORDS; n = n + 8) begin
    bist_read(REG_PROG0 + n, previous);
    bist_access(1'b1, REG_PROG0 + n, previous ^ 32'h000A_5A5A, data, error);
    bist_read(REG_STATUS, data);
    if (!data[STATUS_BUSY_LSB+c]) fail($sformatf("run over when PROG%0d was written", n));
    if (!error) fail($sformatf("PROG%0d write during a run that uses the store not refused", n));
    bist_read(REG_PROG0 + n, data);
    check_eq($sformatf("PROG%0d after the refused write", n), data, previous);
  end

  // Accepted again once the run is over
  scenario_wait_idle(4'hF, 2_000_000, idle);
  if (!idle) fail("user program run still busy");
  bist_access(1'b1, REG_PROG0 + 3, 32'h0000_0000, data, error);
  if (error) fail("PROG3 write refused after the run");
  bist_read(REG_PROG0 + 3, data);
  check_eq("PROG3 written after the run", data, 32'd0);
endtask

// User program through the register path of the plusargs

task automatic test_bist_program();
  bist_use_path();
  scenario_run_file({CASES_FOLDER, "/scn_program.txt"}, -1, 1'b0);
  mem_clear_all_faults();
  program_stream("ops_s72_prog_end.txt");
  program_stream("ops_t128_prog.txt");
  program_stream("ops_s32_prog.txt");
  program_stream("ops_s32_prog_end.txt");
  program_guard();
endtask

task automatic run_program_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "bist_program": test_bist_program();
    default: found = 1'b0;
  endcase
endtask
