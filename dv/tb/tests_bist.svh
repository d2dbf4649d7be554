// BIST path tests

localparam integer BATCH_MAX = 16;
localparam string CASES_FOLDER = "dv/tests/cases";

// Register path
integer bist_path;
integer bist_path_cluster;

function automatic [REG_ADDR_W-1:0] controller_register(input integer c, input [3:0] offset);
  controller_register = REG_CTRL0 + c * REG_CTRL_STRIDE + offset;
endfunction

// Register server. Every register access of these tests goes through this one
// process, so the path tasks are elaborated once rather than at every call.
integer bist_request_count;
integer bist_served_count;
bit bist_request_write;
logic [REG_ADDR_W-1:0] bist_request_word;
logic [31:0] bist_request_data;
logic [31:0] bist_response_data;
bit bist_response_error;

initial begin : register_server
  bist_request_count = 0;
  bist_served_count = 0;
  forever begin
    wait (bist_request_count != bist_served_count);
    reg_access(bist_path, bist_path_cluster, bist_request_write, bist_request_word, bist_request_data,
               bist_response_data, bist_response_error);
    bist_served_count = bist_served_count + 1;
  end
end

task automatic bist_access(input bit write, input [REG_ADDR_W-1:0] word, input [31:0] write_data,
                           output [31:0] read_data, output bit error);
  bist_request_write = write;
  bist_request_word = word;
  bist_request_data = write_data;
  bist_request_count = bist_request_count + 1;
  wait (bist_served_count == bist_request_count);
  read_data = bist_response_data;
  error = bist_response_error;
endtask

task automatic bist_write(input [REG_ADDR_W-1:0] word, input [31:0] data);
  logic [31:0] unused;
  bit error;
  bist_access(1'b1, word, data, unused, error);
  if (error) fail($sformatf("write of 0x%08h to register 0x%03h refused", data, {word, 2'b00}));
endtask

task automatic bist_read(input [REG_ADDR_W-1:0] word, output [31:0] data);
  bit error;
  bist_access(1'b0, word, 32'd0, data, error);
  if (error) fail($sformatf("read of register 0x%03h answered with an error", {word, 2'b00}));
endtask

function automatic string shape_name(input integer shape);
  case (shape)
    SHAPE_S72: shape_name = "S72";
    SHAPE_T128: shape_name = "T128";
    SHAPE_R32: shape_name = "R32";
    default: shape_name = "S32";
  endcase
endfunction

function automatic string algorithm_name(input integer algorithm);
  case (algorithm)
    0: algorithm_name = "MATS+";
    1: algorithm_name = "March C-";
    2: algorithm_name = "March SS";
    3: algorithm_name = "March SS-R";
    4: algorithm_name = "ROM read";
    default: algorithm_name = $sformatf("program %0d", algorithm - 32);
  endcase
endfunction

// Test accesses on the macro ports, by global index
wire [NM-1:0] macro_access;
genvar access_index;
generate
  for (access_index = 0; access_index < N72; access_index = access_index + 1) begin : g_access72
    assign macro_access[shape_global(SHAPE_S72, access_index)] = m72_me[access_index];
  end
  for (access_index = 0; access_index < N128; access_index = access_index + 1) begin : g_access128
    assign macro_access[shape_global(SHAPE_T128, access_index)] = m128_re[access_index] | m128_we[access_index];
  end
  for (access_index = 0; access_index < N32; access_index = access_index + 1) begin : g_access32
    assign macro_access[shape_global(SHAPE_S32, access_index)] = m32_me[access_index];
  end
  for (access_index = 0; access_index < NR32; access_index = access_index + 1) begin : g_access_r32
    assign macro_access[shape_global(SHAPE_R32, access_index)] = mr32_me[access_index];
  end
endgenerate

wire [NM-1:0] test_access = macro_access & test_active;

logic [NM-1:0] cluster_mask[0:MAX_CLUSTERS-1];

initial begin : masks
  integer c;
  integer g;
  for (c = 0; c < MAX_CLUSTERS; c = c + 1) begin
    cluster_mask[c] = '0;
    for (g = 0; g < NM; g = g + 1) if (c < NC && mem_cluster(g) == c) cluster_mask[c][g] = 1'b1;
  end
end

// Batch windows: first test access of a cluster to the release of its collars
integer batch_arm;
integer batch_arm_seen;
bit batch_open[0:MAX_CLUSTERS-1];
longint batch_first[0:MAX_CLUSTERS-1];
integer batch_count[0:MAX_CLUSTERS-1];
longint batch_time[0:MAX_CLUSTERS-1][0:BATCH_MAX-1];
longint last_access[0:MAX_CLUSTERS-1];
integer peak_active;

always @(posedge clk) begin : batch_watch
  integer c;
  for (c = 0; c < NC; c = c + 1) begin
    if (batch_arm != batch_arm_seen) begin
      batch_open[c] = 1'b0;
      batch_count[c] = 0;
    end else if (!batch_open[c] && |(test_access & cluster_mask[c])) begin
      batch_open[c] = 1'b1;
      batch_first[c] = cycle;
    end else if (batch_open[c] && !(|(test_active & cluster_mask[c]))) begin
      batch_open[c] = 1'b0;
      if (batch_count[c] < BATCH_MAX) batch_time[c][batch_count[c]] = cycle - batch_first[c];
      batch_count[c] = batch_count[c] + 1;
    end
    if (|(test_access & cluster_mask[c])) last_access[c] = cycle;
  end
  if (batch_arm != batch_arm_seen) peak_active = 0;
  else if ($countones(test_active) > peak_active) peak_active = $countones(test_active);
  batch_arm_seen = batch_arm;
end

task automatic batch_watch_start();
  batch_arm = batch_arm + 1;
  clk_wait(2);
endtask

// Test time of one controller: first test access of its cluster to irq
integer time_arm;
integer time_arm_seen;
integer time_cluster;
bit time_started;
bit time_done;
longint time_first;
longint time_last;

always @(posedge clk) begin : time_watch
  if (time_arm != time_arm_seen) begin
    time_started = 1'b0;
    time_done = 1'b0;
  end else if (time_cluster >= 0 && time_cluster < NC) begin
    if (!time_started && |(test_access & cluster_mask[time_cluster])) begin
      time_started = 1'b1;
      time_first = cycle;
    end
    if (time_started && !time_done && irq === 1'b1) begin
      time_done = 1'b1;
      time_last = cycle;
    end
  end
  time_arm_seen = time_arm;
end

task automatic time_watch_start(input integer c);
  time_cluster = c;
  time_arm = time_arm + 1;
  clk_wait(2);
endtask

task automatic time_watch_wait(input longint limit, output longint measured);
  longint start;
  start = cycle;
  while (!time_done && cycle - start < limit) @(posedge clk);
  measured = time_done ? time_last - time_first : -1;
  time_cluster = -1;
endtask

`include "wm_scenario.svh"
`include "tests_program.svh"
`include "tests_lean.svh"

// Plain run helpers

task automatic bist_set_controller(input integer c, input [5:0] algorithm, input [1:0] order, input [1:0] background);
  logic [31:0] word;
  word = '0;
  word[CFG_ALGO_LSB+:ALGO_W] = algorithm;
  word[CFG_ORDER_LSB+:2] = order;
  word[CFG_BG_LSB+:2] = background;
  bist_write(controller_register(c, CREG_CFG), word);
  bist_write(controller_register(c, CREG_PAUSE), PAUSE_RESET);
  bist_write(controller_register(c, CREG_DIAG_START), 32'd0);
  bist_write(controller_register(c, CREG_STOP_AT), 32'd0);
endtask

task automatic bist_select(input logic [63:0] mask);
  bist_write(REG_RUN_SEL0, mask[31:0]);
  bist_write(REG_RUN_SEL1, mask[63:32]);
endtask

task automatic bist_start();
  logic [31:0] data;
  bit error;
  bist_write(REG_IRQ_STATUS, {{(32 - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}});
  bist_access(1'b1, REG_RUN_CTRL, 32'h1, data, error);
  if (error) begin
    bist_read(REG_RUN_ERR, data);
    fail($sformatf("start refused, RUN_ERR %0d", data[2:0]));
  end
endtask

task automatic bist_wait_idle(input longint limit);
  bit idle;
  scenario_wait_idle(4'hF, limit, idle);
  if (!idle) fail($sformatf("controllers still busy after %0d cycles", limit));
endtask

// Wait until every cluster in the mask has carried a test access
task automatic wait_test_access(input logic [3:0] clusters, input integer limit);
  integer c;
  integer n;
  logic [3:0] seen;
  seen = '0;
  n = 0;
  while (seen != clusters && n < limit) begin
    @(posedge clk);
    for (c = 0; c < NC; c = c + 1) if (|(test_access & cluster_mask[c])) seen[c] = 1'b1;
    n = n + 1;
  end
  if (seen != clusters) fail($sformatf("clusters 0x%0h carried no test access within %0d cycles", clusters & ~seen, limit));
endtask

function automatic [3:0] result_of(input logic [31:0] word, input integer g);
  result_of = word[4*(g%8)+:4];
endfunction

task automatic check_result(input integer g, input [3:0] expected);
  logic [31:0] data;
  bist_read(REG_RESULT0 + g / 8, data);
  check_eq($sformatf("RESULT of memory %0d", g), result_of(data, g), expected);
endtask

function automatic integer cluster_stages(input integer c);
  cluster_stages = wm_cl_max_stage(CL_STAGES, CL_MEMS, c);
endfunction

// ROM clusters

function automatic bit rom_cluster(input integer c);
  rom_cluster = wm_cl_shape(CL_SHAPE, c) == SHAPE_R32;
endfunction

// ROM read is the only algorithm an R32 controller accepts, so it stands in for
// the March algorithm of a test that runs every controller
function automatic [ALGO_W-1:0] cluster_algorithm(input integer c, input [ALGO_W-1:0] algorithm);
  cluster_algorithm = rom_cluster(c) ? ALGO_ROM_READ : algorithm;
endfunction

// Every controller with its shape's form of one setting; a ROM takes the default order and background
task automatic bist_set_controllers(input [5:0] algorithm, input [1:0] order, input [1:0] background);
  for (int c = 0; c < NC; c = c + 1)
    if (rom_cluster(c)) bist_set_controller(c, ALGO_ROM_READ, ORDER_FAST_ROW, BG_SOLID);
    else bist_set_controller(c, algorithm, order, background);
endtask

// Highest cluster of SRAMs, which takes the tests' runs on the last controller
function automatic integer last_sram_cluster();
  last_sram_cluster = 0;
  for (int c = 0; c < NC; c = c + 1) if (!rom_cluster(c)) last_sram_cluster = c;
endfunction

// Memories of the SRAM clusters
function automatic logic [63:0] sram_memories();
  sram_memories = '0;
  for (int g = 0; g < NM; g = g + 1) if (!rom_cluster(mem_cluster(g))) sram_memories[g] = 1'b1;
endfunction

// Word of the reference model's ROM image, which every ROM of the testbench holds
logic [R32_DW-1:0] rom_image_words[0:(1 << R32_AW) - 1];
bit rom_image_loaded;

initial begin : rom_image_load
  rom_image_loaded = 1'b0;
  if (NR32 > 0) begin
    $readmemh({CASES_FOLDER, "/rom_image.hex"}, rom_image_words);
    rom_image_loaded = !$isunknown(rom_image_words[0]) && !$isunknown(rom_image_words[(1 << R32_AW) - 1]);
  end
end

function automatic [MAX_DW-1:0] rom_image_word(input integer address);
  rom_image_word = '0;
  rom_image_word[R32_DW-1:0] = rom_image_words[address];
endfunction

// A functional access of memory g at an address: write and read back on an SRAM,
// read against the image on a ROM
task automatic func_check(input integer g, input [MAX_AW-1:0] address, input string what);
  logic [MAX_DW-1:0] word;
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  if (mem_shape(g) == SHAPE_R32) begin
    if (!rom_image_loaded) fail("ROM image not loaded");
    func_read(g, address, seen, sec, ded);
    check_eq($sformatf("ROM %0d functional read of 0x%0h %s", g, address, what), seen, rom_image_word(address));
  end else begin
    word = random_word(g);
    func_write(g, address, word);
    func_read(g, address, seen, sec, ded);
    check_eq($sformatf("memory %0d read back of 0x%0h %s", g, address, what), seen, word);
  end
endtask

// Register path from the plusargs

task automatic bist_use_path();
  string path;
  if (!$value$plusargs("PATH=%s", path)) path = "apb";
  if (!$value$plusargs("CLUSTER=%d", bist_path_cluster)) bist_path_cluster = 0;
  case (path)
    "tap": begin
      bist_path = PATH_TAP;
      note($sformatf("registers through the TAP and WDR_REG of cluster %0d", bist_path_cluster));
      tap_regacc_select(bist_path_cluster);
    end
    "wsp": begin
      bist_path = PATH_WSP;
      note($sformatf("registers through the WSP and WDR_REG of cluster %0d", bist_path_cluster));
      wsp_regacc_select(bist_path_cluster);
    end
    "apb": note("registers through APB");
    default: fail($sformatf("unknown register path '%s'", path));
  endcase
endtask

// Scenario from the plusargs

task automatic test_bist_scenario();
  string file;
  integer only;
  if (!$value$plusargs("SCN=%s", file)) begin
    fail("no +SCN=file given");
    return;
  end
  only = -1;
  void'($value$plusargs("ONLY=%d", only));
  bist_use_path();
  scenario_run_file(file, only, 1'b0);
endtask

// Test time of every March algorithm on every SRAM shape, one controller at a time

task automatic test_bist_time();
  integer algorithm;
  integer only;
  integer c;
  if (!$value$plusargs("ALGO=%d", only)) only = -1;
  for (algorithm = 0; algorithm < ALGO_ROM_READ; algorithm = algorithm + 1)
    if (only < 0 || only == algorithm)
      for (c = 0; c < NC; c = c + 1)
        if (!rom_cluster(c)) scenario_run_file($sformatf("%s/scn_algo%0d.txt", CASES_FOLDER, algorithm), c, 1'b1);
endtask

// Abort in mid-element

task automatic test_bist_abort();
  logic [31:0] data;
  logic [31:0] results_before;
  longint abort_cycle;
  integer g;
  integer c;
  integer late;

  mem_clear_all_faults();
  bist_write(REG_IRQ_ENABLE, 32'd1 << IRQ_ABORT_BIT);

  // Abort controller 0 inside its second element
  note("abort of controller 0 in mid-element");
  for (c = 0; c < NC; c = c + 1) bist_set_controller(c, ALGO_MATS_PLUS, ORDER_FAST_ROW, BG_CHECKER);
  bist_select(64'd1 << wm_cl_first(CL_MEMS, 0));
  batch_watch_start();
  bist_start();
  wait_test_access(4'b0001, 2000);
  clk_wait(3 * (1 << wm_shape_aw(wm_cl_shape(CL_SHAPE, 0))) / 2);
  bist_read(controller_register(0, CREG_CTRL_STATUS), data);
  note($sformatf("controller 0 CTRL_STATUS 0x%08h before the abort", data));
  check_eq("CTRL_STATUS.STATE before the abort", data[CSTAT_STATE_LSB+:3], CST_RUN);
  check_eq("CTRL_STATUS.ELEMENT before the abort", data[CSTAT_ELEM_LSB+:5], 5'd1);
  bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_LSB);
  abort_cycle = cycle;
  bist_wait_idle(5000);
  late = last_access[0] > abort_cycle ? last_access[0] - abort_cycle : 0;
  note($sformatf("last test access %0d cycles after the abort write returned", late));
  if (late > cluster_stages(0) + 4)
    fail($sformatf("test accesses went on %0d cycles after the abort, spine depth %0d", late, cluster_stages(0)));
  check_result(wm_cl_first(CL_MEMS, 0), RES_ABORTED);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.BUSY after the abort", data[STATUS_BUSY_LSB+:4], 4'd0);
  check_eq("STATUS.ABORTED after the abort", data[STATUS_ABORTED_BIT], 1'b1);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.ABORT after the abort", data[IRQ_ABORT_BIT], 1'b1);
  check_eq("IRQ_STATUS.FAIL after the abort", data[IRQ_FAIL_BIT], 1'b0);
  check_eq("irq with ABORT enabled", irq, 1'b1);
  bist_read(controller_register(0, CREG_CTRL_STATUS), data);
  check_eq("CTRL_STATUS.BUSY after the abort", data[CSTAT_BUSY_BIT], 1'b0);
  check_eq("CTRL_STATUS.WRAPPER_ABORT after a register abort", data[CSTAT_WRAPPER_ABORT_BIT], 1'b0);
  bist_read(controller_register(0, CREG_DIAG_STATUS), data);
  check_eq("DIAG_STATUS after the abort of a clean memory", data, 32'd0);
  check_eq("test_active after the abort", test_active, '0);

  // Clear the interrupt, then abort an idle controller
  note("abort of an idle controller");
  bist_write(REG_IRQ_STATUS, {{(32 - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}});
  check_eq("irq after clearing IRQ_STATUS", irq, 1'b0);
  bist_read(REG_RESULT0, results_before);
  bist_write(REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + 1));
  clk_wait(50);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS after aborting an idle controller", data, 32'd0);
  bist_read(REG_RESULT0, data);
  check_eq("RESULT0 after aborting an idle controller", data, results_before);
  check_eq("irq after aborting an idle controller", irq, 1'b0);

  // Abort every controller with ABORT_ALL
  note("ABORT_ALL with every controller running");
  bist_set_controllers(ALGO_MARCH_CM, ORDER_FAST_ROW, BG_SOLID);
  bist_select((64'd1 << NM) - 1);
  bist_start();
  wait_test_access((4'd1 << NC) - 1, 2000);
  clk_wait(300);
  bist_write(REG_RUN_CTRL, 32'd1 << RUN_CTRL_ABORT_ALL_BIT);
  bist_wait_idle(5000);
  for (g = 0; g < NM; g = g + 1) check_result(g, RES_ABORTED);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.ABORTED after ABORT_ALL", data[STATUS_ABORTED_BIT], 1'b1);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.ABORT after ABORT_ALL", data[IRQ_ABORT_BIT], 1'b1);
  check_eq("test_active after ABORT_ALL", test_active, '0);

  // A new start clears ABORTED and runs to the end
  note("clean run after the aborts");
  c = last_sram_cluster();
  bist_select(64'd1 << wm_cl_first(CL_MEMS, c));
  bist_set_controller(c, ALGO_MATS_PLUS, ORDER_FAST_ROW, BG_SOLID);
  bist_start();
  bist_read(REG_STATUS, data);
  check_eq("STATUS.ABORTED after a new start", data[STATUS_ABORTED_BIT], 1'b0);
  bist_wait_idle(20000);
  for (g = 0; g < NM; g = g + 1) check_result(g, g == wm_cl_first(CL_MEMS, c) ? RES_PASS : RES_NOT_RUN);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.DONE after the clean run", data[STATUS_DONE_LSB+c], 1'b1);
  check_eq("STATUS.ABORTED after the clean run", data[STATUS_ABORTED_BIT], 1'b0);
endtask

// Abort of a batch with memories still queued (default build)

task automatic test_bist_abort_queued();
  logic [31:0] data;
  integer g;
  integer c;
  integer first;

  c = last_sram_cluster();
  first = wm_cl_first(CL_MEMS, c);
  mem_clear_all_faults();
  note($sformatf("controller %0d with its memories in batches of three, aborted in the first", c));
  for (g = 0; g < NUM_WEIGHT_REGS; g = g + 1) bist_write(REG_WEIGHT0 + g, 32'h3333_3333);
  bist_write(REG_BUDGET, 32'd10);
  bist_set_controller(c, ALGO_MARCH_CM, ORDER_FAST_ROW, BG_CHECKER);
  bist_select(((64'd1 << wm_cl_mems(CL_MEMS, c)) - 1) << first);
  bist_start();
  wait_test_access(4'd1 << c, 5000);
  clk_wait(500);
  check_eq("test_active of the first batch", test_active[first+:4], 4'b0111);
  bist_read(REG_RESULT0 + first / 8, data);
  note($sformatf("results while running 0x%08h", data));
  check_eq("RESULT of a memory under test", result_of(data, first), RES_TESTING);
  check_eq("RESULT of a queued memory", result_of(data, first + 3), RES_QUEUED);
  bist_write(REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + c));
  bist_wait_idle(5000);
  for (g = first; g < first + wm_cl_mems(CL_MEMS, c); g = g + 1) check_result(g, g < first + 3 ? RES_ABORTED : RES_NOT_RUN);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.ABORTED", data[STATUS_ABORTED_BIT], 1'b1);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.ABORT", data[IRQ_ABORT_BIT], 1'b1);
  check_eq("test_active after the abort", test_active, '0);
endtask

// SAFE through a WSP in mid-run

task automatic test_bist_safe_abort();
  logic [31:0] data;
  logic [WIR_W-1:0] captured;
  bit error;
  integer held;
  integer other;
  integer c;

  held = 0;
  other = last_sram_cluster();
  mem_clear_all_faults();
  for (c = 0; c < NC; c = c + 1) bist_set_controller(c, ALGO_MARCH_CM, ORDER_FAST_ROW, BG_CHECKER);
  bist_write(REG_IRQ_ENABLE, 32'd1 << IRQ_ABORT_BIT);
  bist_select((64'd1 << wm_cl_first(CL_MEMS, held)) | (64'd1 << wm_cl_first(CL_MEMS, other)));

  // Hold cluster 0 while both run
  note($sformatf("WS_SAFE on cluster %0d through its WSP while controllers %0d and %0d run", held, held, other));
  bist_start();
  wait_test_access((4'd1 << held) | (4'd1 << other), 2000);
  clk_wait(200);
  wsp_wir(held, WIR_SAFE, captured);
  clk_wait(10);
  check_eq("test_active of the held cluster", test_active & cluster_mask[held], cluster_mask[held]);
  check_eq("S72 macro enable under WS_SAFE", m72_me[0], 1'b0);
  bist_read(controller_register(held, CREG_CTRL_STATUS), data);
  note($sformatf("controller %0d CTRL_STATUS 0x%08h after WS_SAFE", held, data));
  bist_wait_idle(40000);
  bist_read(controller_register(held, CREG_CTRL_STATUS), data);
  check_eq("CTRL_STATUS.WRAPPER_ABORT of the held controller", data[CSTAT_WRAPPER_ABORT_BIT], 1'b1);
  bist_read(controller_register(other, CREG_CTRL_STATUS), data);
  check_eq("CTRL_STATUS.WRAPPER_ABORT of the other controller", data[CSTAT_WRAPPER_ABORT_BIT], 1'b0);
  check_result(wm_cl_first(CL_MEMS, held), RES_ABORTED);
  check_result(wm_cl_first(CL_MEMS, other), RES_PASS);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.ABORTED after WS_SAFE", data[STATUS_ABORTED_BIT], 1'b1);
  check_eq("STATUS.DONE of the other controller", data[STATUS_DONE_LSB+other], 1'b1);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.ABORT after WS_SAFE", data[IRQ_ABORT_BIT], 1'b1);
  check_eq("irq after WS_SAFE", irq, 1'b1);
  check_eq("test_active of the held cluster after the run", test_active & cluster_mask[held], cluster_mask[held]);

  // A start that selects the held cluster is refused
  note("start refused while the cluster is held");
  bist_access(1'b1, REG_RUN_CTRL, 32'h1, data, error);
  check_eq("PSLVERR of a start on a held cluster", error, 1'b1);
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR of a start on a held cluster", data[2:0], RUN_ERR_HELD);

  // Release the hold; WRAPPER_ABORT stays until the next start
  note("hold released, then a new run");
  wsp_wir(held, WIR_BYPASS, captured);
  check_eq("WIR captured while held", captured, WIR_SAFE);
  clk_wait(10);
  check_eq("test_active after the hold", test_active, '0);
  bist_read(controller_register(held, CREG_CTRL_STATUS), data);
  check_eq("CTRL_STATUS.WRAPPER_ABORT before the next start", data[CSTAT_WRAPPER_ABORT_BIT], 1'b1);
  bist_select(64'd1 << wm_cl_first(CL_MEMS, held));
  bist_set_controller(held, ALGO_MATS_PLUS, ORDER_FAST_ROW, BG_SOLID);
  bist_start();
  bist_read(controller_register(held, CREG_CTRL_STATUS), data);
  check_eq("CTRL_STATUS.WRAPPER_ABORT after the next start", data[CSTAT_WRAPPER_ABORT_BIT], 1'b0);
  bist_wait_idle(40000);
  check_result(wm_cl_first(CL_MEMS, held), RES_PASS);
  check_eq("test_active after the last run", test_active, '0);
endtask

// Functional traffic outside test

// Random data of a memory's functional width
function automatic [MAX_DW-1:0] random_word(input integer g);
  logic [MAX_DW-1:0] word;
  word = {$urandom, $urandom, $urandom, $urandom};
  case (mem_shape(g))
    SHAPE_S72: random_word = word & {{(MAX_DW - S72_FDW) {1'b0}}, {S72_FDW{1'b1}}};
    SHAPE_T128: random_word = word;
    default: random_word = word & {{(MAX_DW - S32_DW) {1'b0}}, {S32_DW{1'b1}}};
  endcase
endfunction

function automatic integer memory_words(input integer g);
  memory_words = 1 << wm_shape_aw(mem_shape(g));
endfunction

// Write a set of words, then read each back
task automatic write_read_back(input integer g, input integer count);
  logic [MAX_AW-1:0] address[0:15];
  logic [MAX_DW-1:0] data[0:15];
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  integer i;
  integer j;
  bit repeated;
  for (i = 0; i < count && i < 16; i = i + 1) begin
    address[i] = i == 0 ? 0 : i == 1 ? memory_words(g) - 1 : $urandom % memory_words(g);
    if (i > 1 && address[i] <= 1) address[i] = 2 + i;

    // Draw again until the address is new, so every read expects its own write
    repeated = 1'b1;
    while (repeated) begin
      repeated = 1'b0;
      for (j = 0; j < i; j = j + 1) if (address[j] == address[i]) repeated = 1'b1;
      if (repeated) address[i] = 2 + $urandom % (memory_words(g) - 3);
    end
    data[i] = random_word(g);
    func_write(g, address[i], data[i]);
  end
  for (i = 0; i < count && i < 16; i = i + 1) begin
    func_read(g, address[i], seen, sec, ded);
    check_eq($sformatf("memory %0d functional read of 0x%0h", g, address[i]), seen, data[i]);
    if (mem_shape(g) == SHAPE_S72) begin
      check_eq($sformatf("memory %0d sec at 0x%0h", g, address[i]), sec, 1'b0);
      check_eq($sformatf("memory %0d ded at 0x%0h", g, address[i]), ded, 1'b0);
    end
  end
endtask

// Reads of a ROM against the image: the first and last word and random ones
task automatic rom_read_back(input integer g, input integer count);
  logic [MAX_AW-1:0] address;
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  if (!rom_image_loaded) fail("ROM image not loaded");
  for (int i = 0; i < count; i = i + 1) begin
    address = i == 0 ? 0 : i == 1 ? memory_words(g) - 1 : $urandom % memory_words(g);
    func_read(g, address, seen, sec, ded);
    check_eq($sformatf("ROM %0d functional read of 0x%0h", g, address), seen, rom_image_word(address));
  end
endtask

task automatic test_func_traffic();
  integer g;
  check_eq("test_active outside test", test_active, '0);
  for (g = 0; g < NM; g = g + 1) begin
    if (mem_shape(g) == SHAPE_R32) begin
      note($sformatf("functional reads on ROM %0d", g));
      rom_read_back(g, NM > 8 ? 4 : 16);
      continue;
    end
    note($sformatf("functional writes and reads on memory %0d (%s)", g, shape_name(mem_shape(g))));
    write_read_back(g, NM > 8 ? 4 : 16);
  end
endtask

// T128 read and write of one address in one cycle
task automatic test_func_t128_rw();
  integer g;
  integer i;
  logic [MAX_AW-1:0] address;
  logic [MAX_DW-1:0] old_word;
  logic [MAX_DW-1:0] new_word;
  logic [MAX_DW-1:0] seen;
  bit sec;
  bit ded;
  for (g = 0; g < NM; g = g + 1)
    if (mem_shape(g) == SHAPE_T128 && (NM <= 8 || g == wm_cl_first(CL_MEMS, mem_cluster(g)))) begin
      note($sformatf("same-cycle read and write on T128 memory %0d", g));
      for (i = 0; i < 8; i = i + 1) begin
        address = $urandom % memory_words(g);
        old_word = random_word(g);
        new_word = random_word(g);
        func_write(g, address, old_word);
        func_t128_read_write(g, address, new_word, seen);
        check_eq($sformatf("memory %0d read in the write cycle at 0x%0h", g, address), seen, old_word);
        func_read(g, address, seen, sec, ded);
        check_eq($sformatf("memory %0d read after the write at 0x%0h", g, address), seen, new_word);
      end
    end
endtask

// SECDED through the S72 collar with the model's vectors

task automatic test_func_secded();
  integer fd;
  integer n;
  integer g;
  integer count;
  integer address;
  string line;
  string kind;
  logic [71:0] codeword;
  logic [63:0] data;
  logic [MAX_DW-1:0] seen;
  integer sec;
  integer ded;
  bit seen_sec;
  bit seen_ded;

  g = shape_global(SHAPE_S72, 0);
  fd = $fopen({CASES_FOLDER, "/secded_vectors.txt"}, "r");
  if (fd == 0) begin
    fail("cannot open secded_vectors.txt");
    return;
  end
  note($sformatf("SECDED vectors on S72 memory %0d", g));
  count = 0;
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", kind) != 1) continue;
    address = $urandom % memory_words(g);
    if (kind == "enc") begin
      n = $sscanf(line, "enc %h %h", data, codeword);
      if (n != 2) continue;

      // Encode through a functional write
      func_write(g, address, {64'd0, data});
      check_eq($sformatf("codeword stored for data 0x%016h", data), g_s72[0].u_mem.raw(address), codeword);
      func_read(g, address, seen, seen_sec, seen_ded);
      check_eq($sformatf("read back of data 0x%016h", data), seen, {64'd0, data});
      check_eq($sformatf("sec of a clean word 0x%016h", data), seen_sec, 1'b0);
      check_eq($sformatf("ded of a clean word 0x%016h", data), seen_ded, 1'b0);
      count = count + 1;
    end else if (kind == "dec") begin
      n = $sscanf(line, "dec %h %h %d %d", codeword, data, sec, ded);
      if (n != 4) continue;

      // Decode a raw codeword put in by the backdoor
      g_s72[0].u_mem.write_raw(address, codeword);
      func_read(g, address, seen, seen_sec, seen_ded);
      check_eq($sformatf("data decoded from 0x%018h", codeword), seen, {64'd0, data});
      check_eq($sformatf("sec decoded from 0x%018h", codeword), seen_sec, sec[0]);
      check_eq($sformatf("ded decoded from 0x%018h", codeword), seen_ded, ded[0]);
      count = count + 1;
    end
  end
  $fclose(fd);
  note($sformatf("%0d SECDED vectors applied", count));
  if (count == 0) fail("no SECDED vector applied");
endtask

// SECDED through WS_INTEST with the model's vectors

task automatic intest_scan(input integer c, input logic [INTEST_W-1:0] stimulus, input bit capture,
                           output logic [INTEST_W-1:0] response);
  logic [WSP_MAX-1:0] data_in;
  logic [WSP_MAX-1:0] data_out;
  integer cells;
  cells = cluster_cells(c);
  data_in = '0;
  data_in[2*cells+:INTEST_W] = stimulus;
  wsp_dr(c, wbr_length(c), data_in, data_out, capture, 1'b0);
  response = data_out[2*cells+:INTEST_W];
endtask

task automatic test_secded_intest();
  integer fd;
  integer n;
  integer c;
  integer count;
  integer collar;
  string line;
  string kind;
  logic [71:0] codeword;
  logic [63:0] data;
  integer sec;
  integer ded;
  logic [WIR_W-1:0] captured;
  logic [INTEST_W-1:0] stimulus;
  logic [INTEST_W-1:0] expected;
  logic [INTEST_W-1:0] response;
  logic [INTEST_W-1:0] previous;
  bit pending;

  c = 0;
  collar = wm_cl_mems(CL_MEMS, c) - 1;
  fd = $fopen({CASES_FOLDER, "/secded_vectors.txt"}, "r");
  if (fd == 0) begin
    fail("cannot open secded_vectors.txt");
    return;
  end
  note($sformatf("WS_INTEST on cluster %0d through its WSP, collar %0d", c, collar));
  wsp_wir(c, WIR_INTEST, captured);
  clk_wait(10);
  check_eq("test_active under WS_INTEST", test_active & cluster_mask[c], cluster_mask[c]);
  check_eq("S72 macro enable under WS_INTEST", m72_me[0], 1'b0);

  // Each scan captures the response to the stimulus of the scan before
  count = 0;
  pending = 1'b0;
  expected = '0;
  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", kind) != 1) continue;
    stimulus = '0;
    stimulus[INTEST_COLLAR_LSB+:INTEST_COLLAR_W] = collar;
    if (kind == "enc") begin
      n = $sscanf(line, "enc %h %h", data, codeword);
      if (n != 2) continue;
      stimulus[63:0] = data;
      previous = stimulus;
      previous[71:0] = codeword;
    end else if (kind == "dec") begin
      n = $sscanf(line, "dec %h %h %d %d", codeword, data, sec, ded);
      if (n != 4) continue;
      stimulus[71:0] = codeword;
      stimulus[INTEST_SELECT_BIT] = 1'b1;
      previous = stimulus;
      previous[71:0] = {6'd0, ded[0], sec[0], data};
    end else continue;
    intest_scan(c, stimulus, pending, response);
    if (pending) check_eq($sformatf("INTEST response to vector %0d", count - 1), response, expected);
    expected = previous;
    pending = 1'b1;
    count = count + 1;
  end
  $fclose(fd);
  intest_scan(c, '0, 1'b1, response);
  check_eq($sformatf("INTEST response to vector %0d", count - 1), response, expected);
  note($sformatf("%0d vectors through INTEST", count));
  if (count == 0) fail("no SECDED vector applied");

  // Leave the hold
  wsp_wir(c, WIR_BYPASS, captured);
  check_eq("WIR captured under WS_INTEST", captured, WIR_INTEST);
  clk_wait(10);
  check_eq("test_active after WS_INTEST", test_active, '0);
endtask

// A run on one memory while another memory of its cluster carries traffic (default build)

task automatic test_bist_func_concurrent();
  integer c;
  integer tested;
  integer busy;
  integer i;
  integer ops;
  integer overlap;
  logic [MAX_AW-1:0] address;
  logic [MAX_DW-1:0] shadow[0:15];
  logic [MAX_DW-1:0] seen;
  logic [MAX_DW-1:0] word;
  bit sec;
  bit ded;
  bit run_done;

  mem_clear_all_faults();
  for (c = 0; c < NC; c = c + 1) begin
    if (rom_cluster(c)) continue;
    tested = wm_cl_first(CL_MEMS, c);
    busy = tested + wm_cl_mems(CL_MEMS, c) - 1;
    note($sformatf("run on memory %0d while memory %0d of cluster %0d carries traffic", tested, busy, c));

    // Fill the traffic memory
    for (i = 0; i < 16; i = i + 1) begin
      shadow[i] = random_word(busy);
      func_write(busy, i, shadow[i]);
    end

    bist_set_controller(c, ALGO_MARCH_CM, ORDER_FAST_ROW, BG_CHECKER);
    bist_select(64'd1 << tested);
    bist_start();
    run_done = 1'b0;
    ops = 0;
    overlap = 0;
    fork
      begin
        bist_wait_idle(200000);
        run_done = 1'b1;
      end
      begin
        while (!run_done) begin
          i = $urandom % 16;
          func_read(busy, i, seen, sec, ded);
          check_eq($sformatf("memory %0d read of 0x%0h during the run", busy, i), seen, shadow[i]);
          if (mem_shape(busy) == SHAPE_S72) check_eq("sec and ded during the run", {sec, ded}, 2'b00);
          if (test_active[busy]) fail($sformatf("memory %0d isolated during a run that does not select it", busy));
          if (test_active[tested]) overlap = overlap + 1;
          word = shadow[i];
          shadow[i] = random_word(busy);
          if (mem_shape(busy) == SHAPE_T128 && ops % 2 == 1) begin
            func_t128_read_write(busy, i, shadow[i], seen);
            check_eq($sformatf("memory %0d read in the write cycle at 0x%0h during the run", busy, i), seen, word);
          end else func_write(busy, i, shadow[i]);
          ops = ops + 1;
        end
      end
    join
    note($sformatf("%0d functional operations, %0d of them while memory %0d was under test", ops, overlap, tested));
    if (overlap == 0) fail("no functional traffic overlapped the run");
    check_result(tested, RES_PASS);
    check_result(busy, RES_NOT_RUN);
    for (i = 0; i < 16; i = i + 1) begin
      func_read(busy, i, seen, sec, ded);
      check_eq($sformatf("memory %0d read of 0x%0h after the run", busy, i), seen, shadow[i]);
    end
  end
endtask

// Dispatcher

task automatic bist_defaults();
  bist_path = PATH_APB;
  bist_path_cluster = 0;
  batch_arm = 0;
  time_arm = 0;
  time_cluster = -1;
endtask

task automatic run_bist_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "bist_scenario": test_bist_scenario();
    "bist_time": test_bist_time();
    default: found = 1'b0;
  endcase
endtask

task automatic run_func_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "bist_abort": test_bist_abort();
    "bist_abort_queued": test_bist_abort_queued();
    "bist_safe_abort": test_bist_safe_abort();
    "bist_func_concurrent": test_bist_func_concurrent();
    "func_traffic": test_func_traffic();
    "func_t128_rw": test_func_t128_rw();
    "func_secded": test_func_secded();
    "secded_intest": test_secded_intest();
`ifndef WM_LEAN
    default: run_repair_test(name, found);
`else
    default: found = 1'b0;
`endif
  endcase
endtask
