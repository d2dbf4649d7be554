// Lean variant tests

localparam integer LEAN_SYNC_LIMIT = 4;
localparam integer LEAN_HOLD_COPY_CYCLES = 3;
localparam [REG_ADDR_W-1:0] LEAN_MARK = REG_PROG0 + 5;

// Registers of the Full variant only
function automatic [REG_ADDR_W-1:0] full_only_register(input integer n);
  case (n)
    0: full_only_register = REG_FUSE_CTRL;
    1: full_only_register = REG_FUSE_STATUS;
    2: full_only_register = REG_REPAIR_SEL;
    3: full_only_register = REG_REPAIR_DATA0;
    4: full_only_register = REG_REPAIR_DATA1;
    default: full_only_register = controller_register(n - 5, CREG_REPAIR_STATUS);
  endcase
endfunction

function automatic string full_only_name(input integer n);
  case (n)
    0: full_only_name = "FUSE_CTRL";
    1: full_only_name = "FUSE_STATUS";
    2: full_only_name = "REPAIR_SEL";
    3: full_only_name = "REPAIR_DATA0";
    4: full_only_name = "REPAIR_DATA1";
    default: full_only_name = $sformatf("REPAIR_STATUS of controller %0d", n - 5);
  endcase
endfunction

// Identification, unmapped Full registers, CFG.REPAIR and the reset outputs
task automatic test_lean_regs();
  logic [31:0] data;
  logic [31:0] word;
  bit error;
  integer n;
  integer c;
  integer cycles;

  bist_use_path();

  // First access after reset
  note("STATUS.REPAIR_READY in the first access after reset");
  bist_read(REG_STATUS, data);
  check_eq("STATUS.REPAIR_READY after reset", data[STATUS_REPAIR_READY_BIT], 1'b1);
  check_eq("STATUS.BUSY after reset", data[STATUS_BUSY_LSB+:4], 4'd0);

  // Identification
  note("ID and BUILD");
  bist_read(REG_ID, data);
  check_eq("ID", data, REG_ID_VALUE);
  bist_read(REG_BUILD, data);
  check_eq("BUILD", data, build_value());
  check_eq("BUILD.FULL", data[BUILD_FULL_BIT], 1'b0);

  // Full-only registers answer as unmapped addresses
  note("Full-only registers");
  for (n = 0; n < 5 + NC; n = n + 1) begin
    bist_access(1'b0, full_only_register(n), 32'd0, data, error);
    if (!error) fail($sformatf("read of %s answered without ERROR", full_only_name(n)));
    bist_access(1'b1, full_only_register(n), 32'hFFFF_FFFF, data, error);
    if (!error) fail($sformatf("write of %s answered without ERROR", full_only_name(n)));
  end

  // CFG.REPAIR reads 0 and ignores writes, the other fields take theirs
  note("CFG.REPAIR");
  for (c = 0; c < NC; c = c + 1) begin
    word = '0;
    word[CFG_ALGO_LSB+:ALGO_W] = ALGO_MARCH_SS;
    word[CFG_ORDER_LSB+:2] = 2'd1;
    word[CFG_REPAIR_BIT] = 1'b1;
    bist_write(controller_register(c, CREG_CFG), word);
    bist_read(controller_register(c, CREG_CFG), data);
    word[CFG_REPAIR_BIT] = 1'b0;
    check_eq($sformatf("CFG of controller %0d written with REPAIR", c), data, word);
    bist_write(controller_register(c, CREG_CFG), cfg_reset(c));
  end

  // func_rst_n rises three cycles after the synchronized rst_n, with no repair phase
  note("func_rst_n across rst_n");
  bist_write(REG_BUDGET, 32'h055);
  @(negedge clk);
  rst_n = 1'b0;
  #1;
  check_eq("func_rst_n while rst_n is asserted", func_rst_n, 1'b0);
  clk_wait(4);
  @(negedge clk);
  rst_n = 1'b1;
  cycles = 0;
  while (func_rst_n !== 1'b1 && cycles < 100) begin
    @(posedge clk);
    cycles = cycles + 1;
  end
  note($sformatf("func_rst_n released %0d clk cycles after rst_n", cycles));
  if (cycles <= LEAN_HOLD_COPY_CYCLES || cycles > LEAN_SYNC_LIMIT + LEAN_HOLD_COPY_CYCLES)
    fail($sformatf("func_rst_n released %0d clk cycles after rst_n, expected a synchronizer of at most %0d plus %0d",
                   cycles, LEAN_SYNC_LIMIT, LEAN_HOLD_COPY_CYCLES));
  bist_read(REG_STATUS, data);
  check_eq("STATUS.REPAIR_READY after rst_n", data[STATUS_REPAIR_READY_BIT], 1'b1);
  bist_read(REG_BUDGET, data);
  check_eq("BUDGET after rst_n", data, BUDGET_RESET);
endtask

// Start March SS, or ROM read on a ROM, on every memory through a register path
task automatic lean_start_all(input integer path, input integer c);
  integer controller;
  logic [63:0] select;
  logic [31:0] data;
  bit error;

  for (controller = 0; controller < NC; controller = controller + 1)
    reg_write(path, c, ctrl_word(controller, CREG_CFG), cluster_algorithm(controller, ALGO_MARCH_SS), 1'b0, "CFG");
  select = '0;
  select[NM-1:0] = '1;
  reg_write(path, c, REG_RUN_SEL0, select[31:0], 1'b0, "RUN_SEL0");
  reg_write(path, c, REG_RUN_SEL1, select[63:32], 1'b0, "RUN_SEL1");
  reg_access(path, c, 1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  if (error) fail($sformatf("start through the %s refused", path_name(path)));
endtask

task automatic lean_select(input integer path, input integer c);
  if (path == PATH_TAP) tap_regacc_select(c);
  else wsp_regacc_select(c);
endtask

// One reset alone while a run and a register write are under way
task automatic lean_reset_case(input string kind, input integer c);
  logic [WDR_REG_W-1:0] captured;
  logic [31:0] data;
  logic [31:0] mark;
  bit error;
  bit idle;
  integer path;
  integer host;
  integer host_cluster;
  integer g;
  integer polls;

  path = kind == "trst_n" ? PATH_TAP : PATH_WSP;
  host = kind == "trst_n" ? PATH_WSP : PATH_TAP;
  host_cluster = (c + 1) % NC;
  note($sformatf("%s during a run and a %s write of cluster %0d, checked through the %s of cluster %0d", kind,
                 path_name(path), c, path_name(host), host_cluster));

  // Run on every memory, a store word known. The store is writable during a
  // built-in run, so a performed write shows.
  mem_clear_all_faults();
  lean_select(host, host_cluster);
  reg_write(host, host_cluster, REG_BUDGET, 32'h0A0, 1'b0, "BUDGET before the reset");
  reg_write(host, host_cluster, LEAN_MARK, 32'h0A0, 1'b0, "PROG5 before the reset");
  lean_start_all(host, host_cluster);
  wait_test_access(cluster_bits(), 20000);

  // Request in flight on the path under reset
  lean_select(path, c);
  wdr_scan(path, c, wdr_request(1'b1, LEAN_MARK, 32'h0B1), 1'b1, captured);
  if (!captured[WDR_CAPTURED_BIT]) fail("request scan before the reset not captured");
  if (test_active === '0) fail($sformatf("no memory under test when %s is asserted", kind));

  // Assert the reset alone, then access in the first cycle after it
  case (kind)
    "trst_n": begin
      @(negedge tck);
      trst_n = 1'b0;
      tck_wait(2);
      @(negedge tck);
      trst_n = 1'b1;
      tap_regacc_select(c);
    end
    "wrstn": begin
      @(negedge tck);
      wsp_wrstn[c] = 1'b0;
      tck_wait(2);
      @(negedge tck);
      wsp_wrstn[c] = 1'b1;
      wsp_regacc_select(c);
    end
    default: begin
      @(negedge clk);
      rst_n = 1'b0;
      clk_wait(3);
      if (test_active !== '0) fail("test_active high during rst_n");
      if (func_rst_n !== 1'b0) fail("func_rst_n high during rst_n");
      @(negedge clk);
      rst_n = 1'b1;
    end
  endcase

  if (kind == "rst_n") begin
    fork
      begin
        wdr_access(path, c, 1'b0, REG_ID, 32'd0, data, error);
        if (error) fail("first WDR access after rst_n answered with ERROR");
        check_eq("ID after rst_n", data, REG_ID_VALUE);
      end
      begin
        g = wm_cl_first(CL_MEMS, c);
        while (func_rst_n !== 1'b1) @(posedge clk);
        func_check(g, 3, "in the first cycle after rst_n");
      end
    join

    // Runs lost, registers at reset
    reg_read(host, host_cluster, REG_STATUS, data);
    check_eq("STATUS.BUSY after rst_n during a run", data[STATUS_BUSY_LSB+:4], 4'd0);
    check_eq("STATUS.REPAIR_READY after rst_n", data[STATUS_REPAIR_READY_BIT], 1'b1);
    reg_expect(host, host_cluster, REG_BUDGET, BUDGET_RESET, "BUDGET after rst_n");
    for (g = 0; g < NM; g = g + 1) begin
      if (g % 8 == 0) reg_read(host, host_cluster, REG_RESULT0 + g / 8, data);
      check_eq($sformatf("RESULT of memory %0d after rst_n", g), data[4*(g%8)+:4], RES_NOT_RUN);
    end
    check_eq("test_active after rst_n", test_active, '0);
  end else begin
    wdr_access(path, c, 1'b0, REG_ID, 32'd0, data, error);
    if (error) fail($sformatf("first %s access after %s answered with ERROR", path_name(path), kind));
    check_eq($sformatf("ID after %s", kind), data, REG_ID_VALUE);

    // The interrupted write was performed once or not at all
    lean_select(host, host_cluster);
    reg_read(host, host_cluster, LEAN_MARK, mark);
    if (mark != 32'h0A0 && mark != 32'h0B1) fail($sformatf("PROG5 0x%0h after %s", mark, kind));
    else note($sformatf("interrupted write %s", mark == 32'h0B1 ? "performed" : "dropped"));

    // The run goes on and passes
    polls = 0;
    idle = 1'b0;
    while (!idle && polls < 2000) begin
      clk_wait(256);
      reg_read(host, host_cluster, REG_STATUS, data);
      idle = data[STATUS_BUSY_LSB+:4] == 4'd0;
      polls = polls + 1;
    end
    if (!idle) fail($sformatf("run still busy after %s", kind));
    for (g = 0; g < NM; g = g + 1) begin
      if (g % 8 == 0) reg_read(host, host_cluster, REG_RESULT0 + g / 8, data);
      check_eq($sformatf("RESULT of memory %0d after %s", g, kind), data[4*(g%8)+:4], RES_PASS);
    end

    // No late or repeated access of the interrupted write
    lean_select(path, c);
    reg_write(path, c, LEAN_MARK, 32'h0C2, 1'b0, $sformatf("PROG5 after %s", kind));
    lean_select(host, host_cluster);
    tck_wait(40);
    reg_expect(host, host_cluster, LEAN_MARK, 32'h0C2, $sformatf("PROG5 after %s", kind));
  end

  // Leave the paths as a reset does
  tap_reset();
  wsp_reset(c);
  wsp_reset(host_cluster);
endtask

function automatic [3:0] cluster_bits();
  cluster_bits = (4'b1 << NC) - 4'b1;
endfunction

task automatic test_lean_reset();
  integer c;
  lean_reset_case("trst_n", 0);
  for (c = 0; c < NC; c = c + 1) lean_reset_case("wrstn", c);
  lean_reset_case("rst_n", NC - 1);
endtask

task automatic run_lean_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "lean_regs": test_lean_regs();
    "lean_reset": test_lean_reset();
    default: found = 1'b0;
  endcase
endtask
