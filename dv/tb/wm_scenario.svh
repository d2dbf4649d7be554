// Scenario file runner

localparam integer SCENARIO_MAX_MEMORIES = 64;
localparam integer SCENARIO_MAX_READOUTS = 16;

// Options of the current scenario
string scenario_file;
integer scenario_only;
bit scenario_time_check;

// Header records
bit scenario_header_done;
bit scenario_faulty[0:SCENARIO_MAX_MEMORIES-1];
bit scenario_has_prog;
logic [19:0] scenario_prog[0:PROG_WORDS-1];

// Run records
integer scenario_run_number;
integer scenario_budget;
integer scenario_weight[0:SCENARIO_MAX_MEMORIES-1];
bit scenario_select[0:SCENARIO_MAX_MEMORIES-1];
bit scenario_has_controller[0:MAX_CLUSTERS-1];
integer scenario_algorithm[0:MAX_CLUSTERS-1];
integer scenario_order[0:MAX_CLUSTERS-1];
integer scenario_background[0:MAX_CLUSTERS-1];
integer scenario_stop_on_fail[0:MAX_CLUSTERS-1];
integer scenario_stop_at_enable[0:MAX_CLUSTERS-1];
integer scenario_pause_shift[0:MAX_CLUSTERS-1];
integer scenario_pause[0:MAX_CLUSTERS-1];
integer scenario_diag_start[0:MAX_CLUSTERS-1];
integer scenario_stop_element[0:MAX_CLUSTERS-1];
integer scenario_stop_address[0:MAX_CLUSTERS-1];
integer scenario_stop_op[0:MAX_CLUSTERS-1];
integer scenario_batches[0:MAX_CLUSTERS-1];
integer scenario_bound[0:MAX_CLUSTERS-1];
integer scenario_readouts;
integer scenario_readout_controller[0:SCENARIO_MAX_READOUTS-1];
integer scenario_readout_collar[0:SCENARIO_MAX_READOUTS-1];
integer scenario_readout_window[0:SCENARIO_MAX_READOUTS-1];
logic [31:0] scenario_readout_value[0:SCENARIO_MAX_READOUTS-1];
integer scenario_fifo_count[0:MAX_CLUSTERS-1];
integer scenario_fifo_element[0:MAX_CLUSTERS-1][0:FIFO_DEPTH-1];
integer scenario_fifo_op[0:MAX_CLUSTERS-1][0:FIFO_DEPTH-1];
integer scenario_fifo_address[0:MAX_CLUSTERS-1][0:FIFO_DEPTH-1];
integer scenario_fifo_map[0:MAX_CLUSTERS-1][0:FIFO_DEPTH-1];
bit scenario_has_diag[0:MAX_CLUSTERS-1];
integer scenario_diag_count[0:MAX_CLUSTERS-1];
integer scenario_diag_overflow[0:MAX_CLUSTERS-1];
integer scenario_diag_stopped[0:MAX_CLUSTERS-1];
integer scenario_diag_filled[0:MAX_CLUSTERS-1];
integer scenario_diag_dropped[0:MAX_CLUSTERS-1];
bit scenario_admitted[0:SCENARIO_MAX_MEMORIES-1];
bit scenario_has_result[0:SCENARIO_MAX_MEMORIES-1];
integer scenario_result[0:SCENARIO_MAX_MEMORIES-1];

// Power budget watch of the port checks
task automatic budget_watch_start();
  logic [4*64-1:0] weights;
  integer g;
  weights = '0;
  for (g = 0; g < SCENARIO_MAX_MEMORIES; g = g + 1) weights[4*g+:4] = scenario_weight[g][3:0];
  u_checks.budget_check_start(scenario_budget, weights);
endtask

task automatic budget_watch_stop();
  u_checks.budget_check_stop();
endtask

// Normal elements of a built-in algorithm
function automatic integer algorithm_elements(input integer algorithm);
  case (algorithm)
    ALGO_MATS_PLUS: algorithm_elements = 3;
    ALGO_MARCH_SSR: algorithm_elements = 7;
    ALGO_ROM_READ: algorithm_elements = 2;
    default: algorithm_elements = 6;
  endcase
endfunction

function automatic string scenario_build_name();
`ifdef WM_BUILD_NOROM
  scenario_build_name = "norom";
`elsif WM_BUILD_REDUCED
  scenario_build_name = "reduced";
`else
  scenario_build_name = "default";
`endif
endfunction

// Memory taken into the run under the controller filter
function automatic bit scenario_selected(input integer g);
  scenario_selected = scenario_select[g] && (scenario_only < 0 || mem_cluster(g) == scenario_only);
endfunction

function automatic bit scenario_controller_used(input integer c);
  integer g;
  scenario_controller_used = 1'b0;
  for (g = 0; g < NM; g = g + 1) if (scenario_selected(g) && mem_cluster(g) == c) scenario_controller_used = 1'b1;
endfunction

// Controller ended its list without a stop or a filled FIFO
function automatic bit scenario_controller_completes(input integer c);
  scenario_controller_completes = scenario_controller_used(c) && !scenario_stop_at_enable[c] && !(scenario_has_diag[c] && scenario_diag_filled[c]);
endfunction

// Pause cycles of one pass of the controller's program
function automatic longint scenario_pause_cycles(input integer c);
  integer start;
  integer element;
  logic [19:0] word;
  longint count;
  scenario_pause_cycles = 0;
  if (scenario_algorithm[c] == ALGO_MARCH_SSR) scenario_pause_cycles = 2 * (longint'(scenario_pause[c]) << scenario_pause_shift[c]);
  if (scenario_algorithm[c] >= 32) begin
    start = scenario_algorithm[c] - 32;
    for (element = start; element < PROG_WORDS; element = element + 1) begin
      word = scenario_prog[element];
      if (word[ELEM_PAUSE_BIT]) begin
        count = word[15:0] == 0 ? scenario_pause[c] : word[15:0];
        scenario_pause_cycles = scenario_pause_cycles + (count << scenario_pause_shift[c]);
      end
      if (word[ELEM_LAST_BIT]) element = PROG_WORDS;
    end
  end
endfunction

task automatic scenario_clear_run();
  integer g;
  integer c;
  integer e;
  scenario_budget = BUDGET_RESET;
  for (g = 0; g < SCENARIO_MAX_MEMORIES; g = g + 1) begin
    scenario_weight[g] = 1;
    scenario_select[g] = 1'b0;
    scenario_admitted[g] = 1'b0;
    scenario_has_result[g] = 1'b0;
    scenario_result[g] = 0;
  end
  for (c = 0; c < MAX_CLUSTERS; c = c + 1) begin
    scenario_has_controller[c] = 1'b0;
    scenario_algorithm[c] = c < NC && rom_cluster(c) ? ALGO_ROM_READ : ALGO_MATS_PLUS;
    scenario_order[c] = 0;
    scenario_background[c] = 0;
    scenario_stop_on_fail[c] = 0;
    scenario_stop_at_enable[c] = 0;
    scenario_pause_shift[c] = 0;
    scenario_pause[c] = PAUSE_RESET;
    scenario_diag_start[c] = 0;
    scenario_stop_element[c] = 0;
    scenario_stop_address[c] = 0;
    scenario_stop_op[c] = 0;
    scenario_batches[c] = 0;
    scenario_bound[c] = 0;
    scenario_fifo_count[c] = 0;
    scenario_has_diag[c] = 1'b0;
    for (e = 0; e < FIFO_DEPTH; e = e + 1) begin
      scenario_fifo_element[c][e] = 0;
      scenario_fifo_op[c][e] = 0;
      scenario_fifo_address[c][e] = 0;
      scenario_fifo_map[c][e] = 0;
    end
  end
  scenario_readouts = 0;
endtask

// Load faults and the program store before the first run
task automatic scenario_apply_header();
  integer g;
  integer n;
  mem_clear_all_faults();
  for (g = 0; g < NM; g = g + 1)
    if (scenario_faulty[g]) begin
      note($sformatf("faults of memory %0d loaded", g));
      mem_load_faults(g, scenario_file);
    end
  if (scenario_has_prog)
    for (n = 0; n < PROG_WORDS; n = n + 1) bist_write(REG_PROG0 + n, {12'd0, scenario_prog[n]});
  scenario_header_done = 1'b1;
endtask

// Parse one line; a 'done' line runs the collected run
task automatic scenario_parse_line(input string line);
  string keyword;
  string text;
  integer n;
  integer a;
  integer b;
  integer c;
  integer d;
  integer e;
  integer f[0:11];
  logic [31:0] value;

  if ($sscanf(line, "%s", keyword) != 1 || keyword.substr(0, 0) == "#") return;
  case (keyword)
    "build": begin
      n = $sscanf(line, "build %s", text);
      if (n != 1 || text != scenario_build_name()) fail($sformatf("%s needs the %s build, this is %s", scenario_file, text, scenario_build_name()));
    end

    "fault": begin
      n = $sscanf(line, "fault %d", a);
      if (n == 1 && a >= 0 && a < NM) scenario_faulty[a] = 1'b1;
      else fail($sformatf("fault line for a memory this build lacks: %s", line));
    end

    "prog": begin
      n = $sscanf(line, "prog %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  scenario_prog[0], scenario_prog[1], scenario_prog[2], scenario_prog[3], scenario_prog[4], scenario_prog[5], scenario_prog[6],
                  scenario_prog[7], scenario_prog[8], scenario_prog[9], scenario_prog[10], scenario_prog[11], scenario_prog[12], scenario_prog[13],
                  scenario_prog[14], scenario_prog[15], scenario_prog[16], scenario_prog[17], scenario_prog[18], scenario_prog[19],
                  scenario_prog[20], scenario_prog[21], scenario_prog[22], scenario_prog[23]);
      if (n != PROG_WORDS) fail($sformatf("prog line with %0d words", n));
      scenario_has_prog = 1'b1;
    end

    "run": begin
      if (!scenario_header_done) scenario_apply_header();
      scenario_clear_run();
      void'($sscanf(line, "run %d", scenario_run_number));
    end

    "budget": void'($sscanf(line, "budget %d", scenario_budget));

    "weight": begin
      n = $sscanf(line, "weight %d %d", a, b);
      if (n == 2 && a < SCENARIO_MAX_MEMORIES) scenario_weight[a] = b;
    end

    "select": begin
      n = $sscanf(line, "select %d", a);
      if (n == 1 && a < NM) scenario_select[a] = 1'b1;
      else fail($sformatf("select of a memory this build lacks: %s", line));
    end

    "ctrl": begin
      n = $sscanf(line, "ctrl %d %d %d %d %d %d %d %d %d %d %h %d", c, f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7],
                  f[8], f[9], f[10]);
      if (n != 12 || c >= NC) fail($sformatf("bad ctrl line: %s", line));
      else begin
        scenario_has_controller[c] = 1'b1;
        scenario_algorithm[c] = f[0];
        scenario_order[c] = f[1];
        scenario_background[c] = f[2];
        scenario_stop_on_fail[c] = f[3];
        scenario_stop_at_enable[c] = f[4];
        scenario_pause_shift[c] = f[5];
        scenario_pause[c] = f[6];
        scenario_diag_start[c] = f[7];
        scenario_stop_element[c] = f[8];
        scenario_stop_address[c] = f[9];
        scenario_stop_op[c] = f[10];
      end
    end

    "batch": begin
      n = $sscanf(line, "batch %d %d %d %d", c, b, a, d);
      if (n == 4 && c < NC && a < NM) begin
        scenario_admitted[a] = 1'b1;
        if (b + 1 > scenario_batches[c]) scenario_batches[c] = b + 1;
        scenario_bound[c] = d;
      end
    end

    "readout": begin
      n = $sscanf(line, "readout %d %d %d %h", c, a, b, value);
      if (n == 4 && scenario_readouts < SCENARIO_MAX_READOUTS) begin
        scenario_readout_controller[scenario_readouts] = c;
        scenario_readout_collar[scenario_readouts] = a;
        scenario_readout_window[scenario_readouts] = b;
        scenario_readout_value[scenario_readouts] = value;
        scenario_readouts = scenario_readouts + 1;
      end else fail($sformatf("bad readout line: %s", line));
    end

    "fifo": begin
      n = $sscanf(line, "fifo %d %d %d %h %h", c, a, b, d, e);
      if (n == 5 && c < NC && scenario_fifo_count[c] < FIFO_DEPTH) begin
        scenario_fifo_element[c][scenario_fifo_count[c]] = a;
        scenario_fifo_op[c][scenario_fifo_count[c]] = b;
        scenario_fifo_address[c][scenario_fifo_count[c]] = d;
        scenario_fifo_map[c][scenario_fifo_count[c]] = e;
        scenario_fifo_count[c] = scenario_fifo_count[c] + 1;
      end else fail($sformatf("bad fifo line: %s", line));
    end

    "diag": begin
      n = $sscanf(line, "diag %d %d %d %d %d %d", c, f[0], f[1], f[2], f[3], f[4]);
      if (n == 6 && c < NC) begin
        scenario_has_diag[c] = 1'b1;
        scenario_diag_count[c] = f[0];
        scenario_diag_overflow[c] = f[1];
        scenario_diag_stopped[c] = f[2];
        scenario_diag_filled[c] = f[3];
        scenario_diag_dropped[c] = f[4];
      end else fail($sformatf("bad diag line: %s", line));
    end

    "result": begin
      n = $sscanf(line, "result %d %d", a, b);
      if (n == 2 && a < NM) begin
        scenario_has_result[a] = 1'b1;
        scenario_result[a] = b;
      end else fail($sformatf("bad result line: %s", line));
    end

    "done": scenario_execute_run();

    default: fail($sformatf("unknown record in %s: %s", scenario_file, line));
  endcase
endtask

// Run every run of a scenario file
task automatic scenario_run_file(input string file, input integer only, input bit time_check);
  integer fd;
  integer g;
  string line;
  scenario_file = file;
  scenario_only = only;
  scenario_time_check = time_check;
  scenario_header_done = 1'b0;
  scenario_has_prog = 1'b0;
  for (g = 0; g < SCENARIO_MAX_MEMORIES; g = g + 1) scenario_faulty[g] = 1'b0;
  fd = $fopen(file, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open scenario %s", file));
    return;
  end
  note($sformatf("scenario %s%s", file, only >= 0 ? $sformatf(", controller %0d alone", only) : ""));
  while ($fgets(line, fd) > 0) scenario_parse_line(line);
  $fclose(fd);
endtask

// Write the run's registers
task automatic scenario_configure();
  integer n;
  integer j;
  integer c;
  logic [31:0] word;
  logic [63:0] select;

  // Weights and budget
  for (n = 0; n < NUM_WEIGHT_REGS; n = n + 1) begin
    word = '0;
    for (j = 0; j < 8; j = j + 1) word[4*j+:4] = scenario_weight[8*n+j][3:0];
    bist_write(REG_WEIGHT0 + n, word);
  end
  bist_write(REG_BUDGET, scenario_budget);

  // Selection
  select = '0;
  for (n = 0; n < NM; n = n + 1) select[n] = scenario_selected(n);
  bist_write(REG_RUN_SEL0, select[31:0]);
  bist_write(REG_RUN_SEL1, select[63:32]);

  // Controllers
  for (c = 0; c < NC; c = c + 1) begin
    word = '0;
    word[CFG_ALGO_LSB+:ALGO_W] = scenario_algorithm[c];
    word[CFG_ORDER_LSB+:2] = scenario_order[c];
    word[CFG_BG_LSB+:2] = scenario_background[c];
    word[CFG_STOP_ON_FAIL_BIT] = scenario_stop_on_fail[c][0];
    word[CFG_STOP_AT_EN_BIT] = scenario_stop_at_enable[c][0];
    word[CFG_PAUSE_SHIFT_LSB+:4] = scenario_pause_shift[c];
    bist_write(controller_register(c, CREG_CFG), word);
    bist_write(controller_register(c, CREG_PAUSE), scenario_pause[c]);
    bist_write(controller_register(c, CREG_DIAG_START), scenario_diag_start[c]);
    word = '0;
    word[DIAG_ADDR_LSB+:11] = scenario_stop_address[c];
    word[DIAG_ELEM_LSB+:5] = scenario_stop_element[c];
    word[DIAG_OP_LSB+:3] = scenario_stop_op[c];
    bist_write(controller_register(c, CREG_STOP_AT), word);
  end
endtask

// Readouts of a stopped controller, then its abort
task automatic scenario_readout_and_abort(input integer c);
  integer r;
  integer n;
  logic [31:0] data;
  logic [31:0] word;
  bit error;

  bist_read(controller_register(c, CREG_CTRL_STATUS), data);
  check_eq($sformatf("controller %0d CTRL_STATUS.STATE when stopped", c), data[CSTAT_STATE_LSB+:3], CST_STOPPED);
  for (r = 0; r < scenario_readouts; r = r + 1)
    if (scenario_readout_controller[r] == c) begin
      word = '0;
      word[ROUT_COLLAR_LSB+:4] = scenario_readout_collar[r];
      word[ROUT_WINDOW_LSB+:2] = scenario_readout_window[r];
      word[ROUT_GO_BIT] = 1'b1;
      bist_access(1'b1, controller_register(c, CREG_READOUT_CTRL), word, data, error);
      if (error) fail($sformatf("READOUT_CTRL write refused while controller %0d is stopped", c));

      // Wait for GO to clear
      n = 0;
      data = word;
      while (data[ROUT_GO_BIT] && n < 100) begin
        clk_wait(8);
        bist_read(controller_register(c, CREG_READOUT_CTRL), data);
        n = n + 1;
      end
      if (data[ROUT_GO_BIT]) fail($sformatf("controller %0d readout GO still set after %0d polls", c, n));
      bist_read(controller_register(c, CREG_READOUT_DATA), data);
      note($sformatf("readout controller %0d collar %0d window %0d: 0x%08h", c, scenario_readout_collar[r],
                     scenario_readout_window[r], data));
      check_eq($sformatf("READOUT_DATA of controller %0d collar %0d window %0d", c, scenario_readout_collar[r],
                         scenario_readout_window[r]), data, scenario_readout_value[r]);
    end

  // End the stop
  word = '0;
  word[RUN_CTRL_ABORT_LSB+c] = 1'b1;
  bist_write(REG_RUN_CTRL, word);
endtask

// Wait for every named controller to leave busy; polls through the register path
task automatic scenario_wait_idle(input logic [3:0] mask, input longint limit, output bit idle);
  logic [31:0] status;
  longint start;
  start = cycle;
  idle = 1'b0;
  while (!idle && cycle - start < limit) begin
    clk_wait(64);
    bist_read(REG_STATUS, status);
    idle = (status[STATUS_BUSY_LSB+:4] & mask) == 0;
  end
endtask

// Run the collected run and compare its outcome
task automatic scenario_execute_run();
  integer c;
  integer g;
  integer e;
  integer b;
  logic [31:0] data;
  logic [31:0] word;
  logic [3:0] used;
  logic [3:0] completes;
  bit any_fail;
  bit any_overflow;
  bit any_abort;
  bit error;
  bit idle;
  longint limit;
  longint pauses;
  longint measured;
  longint bound;
  longint minimum;
  integer timed;
  integer concurrent;
  bit single;

  note($sformatf("%s run %0d", scenario_file, scenario_run_number));
  used = '0;
  completes = '0;
  limit = 20000;
  for (c = 0; c < NC; c = c + 1) begin
    used[c] = scenario_controller_used(c);
    completes[c] = scenario_controller_completes(c);
    if (used[c]) limit = limit + 2 * scenario_batches[c] * (scenario_bound[c] + scenario_pause_cycles(c));
  end
  if (bist_path != PATH_APB) limit = limit + 400000;

  // Expected outcome for the port checks
  u_checks.clear_expectations();
  for (g = 0; g < NM; g = g + 1) u_checks.expect_detect(g, scenario_has_result[g] && scenario_selected(g) && scenario_result[g] == RES_FAIL);

  // Protection R while DIAG_STATUS.STOPPED is clear
  for (c = 0; c < NC; c = c + 1)
    if (used[c] && scenario_stop_at_enable[c]) begin
      bist_read(controller_register(c, CREG_DIAG_STATUS), data);
      if (!data[DSTAT_STOPPED_BIT]) begin
        bist_access(1'b1, controller_register(c, CREG_READOUT_CTRL), 32'h0000_0100, data, error);
        if (!error) fail($sformatf("READOUT_CTRL write of controller %0d not refused without STOPPED", c));
      end
    end

  scenario_configure();
  bist_write(REG_IRQ_STATUS, {{(32 - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}});
  timed = -1;
  if (scenario_time_check)
    for (c = 0; c < NC; c = c + 1) if (completes[c] && scenario_batches[c] == 1 && used == (4'b1 << c)) timed = c;
  word = '0;
  if (timed >= 0) word[IRQ_DONE_LSB+timed] = 1'b1;
  bist_write(REG_IRQ_ENABLE, word);
  budget_watch_start();
  batch_watch_start();
  if (timed >= 0) time_watch_start(timed);

  // Start
  bist_access(1'b1, REG_RUN_CTRL, 32'h1, data, error);
  if (error) begin
    bist_read(REG_RUN_ERR, data);
    fail($sformatf("start refused, RUN_ERR %0d", data[2:0]));
  end

  // Test time from the first test access to irq
  if (timed >= 0) begin
    time_watch_wait(limit, measured);
    pauses = scenario_pause_cycles(timed);
    bound = scenario_bound[timed] + pauses;
    note($sformatf("test time %s %s: %0d cycles, bound %0d", shape_name(wm_cl_shape(CL_SHAPE, timed)),
                   algorithm_name(scenario_algorithm[timed]), measured, bound));
    if (measured < 0) fail($sformatf("no test time measured on controller %0d", timed));
    else if (measured > bound) fail($sformatf("test time %0d cycles above the bound %0d", measured, bound));

    // One cycle per op and the full pauses at least
    if (scenario_algorithm[timed] < NUM_BUILTIN) begin
      minimum = scenario_bound[timed] - 8 * (algorithm_elements(scenario_algorithm[timed]) + 1) + pauses - 1;
      if (measured >= 0 && measured < minimum)
        fail($sformatf("test time %0d cycles below the %0d cycles of its ops and pauses", measured, minimum));
    end
  end

  // Stops
  for (c = 0; c < NC; c = c + 1)
    if (used[c] && scenario_stop_at_enable[c]) begin
      scenario_wait_stopped(c, limit, idle);
      if (!idle) fail($sformatf("controller %0d never set DIAG_STATUS.STOPPED", c));
      else scenario_readout_and_abort(c);
    end

  scenario_wait_idle(4'hF, limit, idle);
  if (!idle) begin
    fail($sformatf("run %0d still busy after %0d cycles", scenario_run_number, limit));
    return;
  end
  budget_watch_stop();
  clk_wait(4);

  // Batch times up to the release of the collars
  for (c = 0; c < NC; c = c + 1)
    if (completes[c]) begin
      if (batch_count[c] != scenario_batches[c])
        fail($sformatf("controller %0d ran %0d batches, the model expects %0d", c, batch_count[c], scenario_batches[c]));
      for (b = 0; b < batch_count[c] && b < BATCH_MAX; b = b + 1)
        if (batch_time[c][b] > scenario_bound[c] + scenario_pause_cycles(c))
          fail($sformatf("controller %0d batch %0d took %0d cycles to its release, bound %0d", c, b, batch_time[c][b],
                         scenario_bound[c] + scenario_pause_cycles(c)));
    end

  // One batch per controller runs every admitted memory at once
  concurrent = 0;
  single = 1'b1;
  for (g = 0; g < NM; g = g + 1) if (scenario_selected(g) && scenario_admitted[g]) concurrent = concurrent + 1;
  for (c = 0; c < NC; c = c + 1) if (used[c] && (scenario_batches[c] != 1 || !completes[c])) single = 1'b0;
  note($sformatf("at most %0d memories under test at once", peak_active));
  if (single && peak_active != concurrent)
    fail($sformatf("at most %0d memories under test at once, the single batches hold %0d", peak_active, concurrent));

  // Status and interrupts
  any_fail = 1'b0;
  any_overflow = 1'b0;
  any_abort = 1'b0;
  for (g = 0; g < NM; g = g + 1) if (scenario_selected(g) && scenario_has_result[g] && scenario_result[g] == RES_FAIL) any_fail = 1'b1;
  for (c = 0; c < NC; c = c + 1)
    if (used[c]) begin
      if (scenario_has_diag[c] && scenario_diag_overflow[c]) any_overflow = 1'b1;
      if (!completes[c]) any_abort = 1'b1;
    end
  bist_read(REG_STATUS, data);
  check_eq("STATUS.DONE of controllers that completed", data[STATUS_DONE_LSB+:4] & completes, completes);
  check_eq("STATUS.ABORTED", data[STATUS_ABORTED_BIT], any_abort);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.DONE of controllers that completed", data[IRQ_DONE_LSB+:4] & completes, completes);
  check_eq("IRQ_STATUS.FAIL", data[IRQ_FAIL_BIT], any_fail);
  check_eq("IRQ_STATUS.OVERFLOW", data[IRQ_OVERFLOW_BIT], any_overflow);
  check_eq("IRQ_STATUS.ABORT", data[IRQ_ABORT_BIT], any_abort);

  // Results
  for (g = 0; g < NM; g = g + 1) begin
    if (g % 8 == 0) bist_read(REG_RESULT0 + g / 8, data);
    if (!scenario_has_result[g]) fail($sformatf("%s run %0d gives no result for memory %0d", scenario_file, scenario_run_number, g));
    else begin
      word = scenario_selected(g) ? scenario_result[g] : RES_NOT_RUN;
      check_eq($sformatf("RESULT of memory %0d", g), data[4*(g%8)+:4], word[3:0]);
      u_checks.check_result(g, data[4*(g%8)+:4]);
    end
  end

  // Diagnosis FIFOs
  for (c = 0; c < NC; c = c + 1)
    if (scenario_has_diag[c] && (scenario_only < 0 || scenario_only == c)) begin
      bist_read(controller_register(c, CREG_DIAG_STATUS), data);
      note($sformatf("controller %0d DIAG_STATUS 0x%08h", c, data));
      check_eq($sformatf("controller %0d DIAG_STATUS.COUNT", c), data[DSTAT_COUNT_LSB+:3], scenario_diag_count[c]);
      check_eq($sformatf("controller %0d DIAG_STATUS.OVERFLOW", c), data[DSTAT_OVERFLOW_BIT], scenario_diag_overflow[c]);
      check_eq($sformatf("controller %0d DIAG_STATUS.STOPPED", c), data[DSTAT_STOPPED_BIT], scenario_diag_stopped[c]);
      check_eq($sformatf("controller %0d DIAG_STATUS.FILLED", c), data[DSTAT_FILLED_BIT], scenario_diag_filled[c]);
      check_eq($sformatf("controller %0d DIAG_STATUS.DROPPED", c), data[DSTAT_DROPPED_LSB+:16], scenario_diag_dropped[c]);
      for (e = 0; e < scenario_fifo_count[c]; e = e + 1) begin
        bist_read(controller_register(c, CREG_DIAG_HEAD), data);
        word = '0;
        word[DIAG_VALID_BIT] = 1'b1;
        word[DIAG_ADDR_LSB+:11] = scenario_fifo_address[c][e];
        word[DIAG_ELEM_LSB+:5] = scenario_fifo_element[c][e];
        word[DIAG_OP_LSB+:3] = scenario_fifo_op[c][e];
        check_eq($sformatf("controller %0d DIAG_HEAD entry %0d", c, e), data, word);
        bist_read(controller_register(c, CREG_DIAG_MAP), data);
        check_eq($sformatf("controller %0d DIAG_MAP entry %0d", c, e), data, scenario_fifo_map[c][e]);
      end
      bist_read(controller_register(c, CREG_DIAG_HEAD), data);
      check_eq($sformatf("controller %0d DIAG_HEAD.VALID after the last entry", c), data[DIAG_VALID_BIT], 1'b0);
      bist_read(controller_register(c, CREG_DIAG_MAP), data);
      check_eq($sformatf("controller %0d DIAG_MAP of the empty FIFO", c), data, 32'd0);
    end

  // Collars released
  check_eq("test_active after the run", test_active, '0);
  note($sformatf("%s run %0d checked, %0d errors so far", scenario_file, scenario_run_number, errors));
endtask

task automatic scenario_wait_stopped(input integer c, input longint limit, output bit stopped);
  logic [31:0] data;
  longint start;
  start = cycle;
  stopped = 1'b0;
  while (!stopped && cycle - start < limit) begin
    clk_wait(64);
    bist_read(controller_register(c, CREG_DIAG_STATUS), data);
    stopped = data[DSTAT_STOPPED_BIT];
  end
endtask
