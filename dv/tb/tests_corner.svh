// Corner-case tests

// Every RESULT word of the build
task automatic corner_results(output logic [31:0] words[0:NUM_RESULT_REGS-1]);
  for (int n = 0; n < NUM_RESULT_REGS; n = n + 1) begin
    words[n] = '0;
    if (8 * n < NM) bist_read(REG_RESULT0 + n, words[n]);
  end
endtask

// Start that must be refused with a reason and change nothing else
task automatic corner_start_refused(input [RUN_ERR_W-1:0] reason, input string what);
  logic [31:0] status_before;
  logic [31:0] results_before[0:NUM_RESULT_REGS-1];
  logic [31:0] results_after[0:NUM_RESULT_REGS-1];
  logic [31:0] data;
  integer accesses;
  bit error;

  bist_read(REG_STATUS, status_before);
  corner_results(results_before);
  accesses = 0;
  bist_access(1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  check_eq($sformatf("error response of a start %s", what), error, 1'b1);
  bist_read(REG_RUN_ERR, data);
  check_eq($sformatf("RUN_ERR after a start %s", what), data, reason);

  // Watch the macro ports for a while
  repeat (200) begin
    @(posedge clk);
    if (|test_active || |macro_access) accesses = accesses + 1;
  end
  check_eq($sformatf("cycles with test_active or a macro access after a start %s", what), accesses, 0);
  bist_read(REG_STATUS, data);
  check_eq($sformatf("STATUS after a start %s", what), data, status_before);
  corner_results(results_after);
  for (int n = 0; n < NUM_RESULT_REGS; n = n + 1)
    check_eq($sformatf("RESULT%0d after a start %s", n, what), results_after[n], results_before[n]);
endtask

// Invalid CFG.ALGO refuses a start only where a memory is selected

task automatic test_run_algo_refused();
  logic [ALGO_W-1:0] invalid[0:5];
  logic [31:0] data;
  integer target;
  integer first;
  integer last;

  bist_use_path();
  invalid = '{6'd4, 6'd5, 6'd31, 6'd56, 6'd57, 6'd63};
  target = 1 % NC;
  first = wm_cl_first(CL_MEMS, 0);
  last = wm_cl_first(CL_MEMS, last_sram_cluster());

  // Run a valid algorithm first so that RESULT and DONE hold values
  note($sformatf("MATS+ on memory %0d to give RESULT and STATUS.DONE a value", last));
  for (int c = 0; c < NC; c = c + 1) bist_set_controller(c, ALGO_MATS_PLUS, ORDER_FAST_ROW, BG_SOLID);
  bist_select(64'd1 << last);
  bist_start();
  bist_wait_idle(100000);
  check_result(last, RES_PASS);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.DONE after the first run", data[STATUS_DONE_LSB+:4], (4'd1 << NC) - 4'd1);

  // Each invalid value on a controller with a selected memory
  foreach (invalid[n]) begin
    note($sformatf("CFG.ALGO %0d on controller %0d with memory %0d selected", invalid[n], target,
                   wm_cl_first(CL_MEMS, target)));
    bist_set_controller(target, invalid[n], ORDER_FAST_ROW, BG_SOLID);
    bist_read(controller_register(target, CREG_CFG), data);
    check_eq($sformatf("CFG.ALGO of controller %0d read back", target), data[CFG_ALGO_LSB+:ALGO_W], invalid[n]);
    bist_select(64'd1 << wm_cl_first(CL_MEMS, target));
    corner_start_refused(RUN_ERR_ALGO, $sformatf("with ALGO %0d", invalid[n]));
  end

  // The same controller without a selected memory does not refuse the start
  note($sformatf("CFG.ALGO 63 on controller %0d, memory %0d of controller 0 selected", target, first));
  bist_select(64'd1 << first);
  bist_start();
  bist_read(REG_RUN_ERR, data);
  check_eq("RUN_ERR after an accepted start", data, RUN_ERR_NONE);
  bist_wait_idle(200000);
  for (int g = 0; g < NM; g = g + 1) check_result(g, g == first ? RES_PASS : RES_NOT_RUN);
  bist_read(REG_STATUS, data);
  check_eq("STATUS.DONE with an invalid ALGO on an unselected controller", data[STATUS_DONE_LSB+:4],
           (4'd1 << NC) - 4'd1);

  // The first and the last program store element are valid starts. The store
  // holds zeros, so each element reads the background, which the memory holds.
  for (int start = 32; start < 32 + PROG_WORDS; start = start + PROG_WORDS - 1) begin
    note($sformatf("CFG.ALGO %0d on controller %0d", start, target));
    bist_set_controller(target, start, ORDER_FAST_ROW, BG_SOLID);
    bist_select(64'd1 << wm_cl_first(CL_MEMS, target));
    bist_start();
    bist_wait_idle(400000);
    check_result(wm_cl_first(CL_MEMS, target), RES_PASS);
  end
  note($sformatf("invalid ALGO checks done, %0d errors", errors));
endtask

// Several WSP controls at one tck edge

// Shift a vector through a cluster's WSP with no capture and no update
task automatic corner_shift(input integer c, input integer length, input [WSP_MAX-1:0] data_in,
                            output [WSP_MAX-1:0] data_out);
  wsp_dr(c, length, data_in, data_out, 1'b0, 1'b0);
endtask

task automatic test_wsp_control_priority();
  logic [WSP_MAX-1:0] out;
  logic [WSP_MAX-1:0] pattern;
  logic [WSP_MAX-1:0] expected;
  logic [WIR_W-1:0] captured_wir;
  logic [31:0] data;
  integer c;
  integer length;
  bit unused;

  c = 1 % NC;
  for (int k = 0; k < NC; k = k + 1) if (wm_cl_shape(CL_SHAPE, k) == SHAPE_T128) c = k;

  // WDR_REG: UpdateWR, CaptureWR and ShiftWR together issue the shifted request
  note($sformatf("WDR_REG of cluster %0d with UpdateWR, CaptureWR and ShiftWR at one edge", c));
  bist_write(REG_BUDGET, 32'h2A5);
  wsp_regacc_select(c);
  reg_read(PATH_WSP, c, REG_ID, data);
  corner_shift(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b0, REG_BUDGET, 32'd0)}, out);
  wsp_step(c, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, unused);
  wsp_release(c);
  wsp_idle(c, WDR_IDLE);
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b0, REG_ID, 32'd0)}, out, 1'b1, 1'b0);
  check_eq("CAPTURED after the combined edge", out[WDR_CAPTURED_BIT], 1'b1);
  check_eq("ERROR after the combined edge", out[WDR_ERROR_BIT], 1'b0);
  check_eq("read data of the request issued by the combined edge", out[WDR_DATA_LSB+:32], 32'h2A5);

  // CaptureWR and ShiftWR together capture
  note($sformatf("WDR_REG of cluster %0d with CaptureWR and ShiftWR at one edge", c));
  wsp_step(c, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, unused);
  wsp_release(c);
  corner_shift(c, WDR_REG_W, '0, out);
  check_eq("CAPTURED shifted out after the combined edge", out[WDR_CAPTURED_BIT], 1'b1);
  check_eq("read data shifted out after the combined edge", out[WDR_DATA_LSB+:32], 32'h2A5);
  reg_read(PATH_WSP, c, REG_BUDGET, data);
  check_eq("BUDGET through the WSP afterwards", data, 32'h2A5);
  bist_write(REG_BUDGET, BUDGET_RESET);

  // WBR: ShiftWR and TransferDR together shift
  length = wbr_length(c);
  wsp_wir(c, WIR_PRELOAD, captured_wir);
  for (int trial = 0; trial < 2; trial = trial + 1) begin
    note($sformatf("WBR of cluster %0d (%0d bits) with ShiftWR and TransferDR at one edge, pattern %0d", c, length,
                   trial));
    pattern = '0;
    for (int i = 0; i < length; i = i + 1) pattern[i] = trial == 0 ? i % 3 == 1 : (i + 1) % 3 != 0;
    corner_shift(c, length, pattern, out);
    wsp_step(c, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, unused);
    wsp_release(c);
    corner_shift(c, length, '0, out);
    expected = '0;
    for (int i = 0; i < length - 1; i = i + 1) expected[i] = pattern[i+1];
    expected[length-1] = 1'b1;
    check_eq($sformatf("WBR shifted out after the combined edge, pattern %0d", trial), out[127:0], expected[127:0]);
  end
  wsp_wir(c, WIR_BYPASS, captured_wir);
  note($sformatf("WSP control checks done, %0d errors", errors));
endtask

// Register block of a controller that the build lacks

function automatic string controller_register_name(input integer offset);
  case (offset)
    CREG_CFG: controller_register_name = "CFG";
    CREG_PAUSE: controller_register_name = "PAUSE";
    CREG_DIAG_START: controller_register_name = "DIAG_START";
    CREG_STOP_AT: controller_register_name = "STOP_AT";
    CREG_DIAG_HEAD: controller_register_name = "DIAG_HEAD";
    CREG_DIAG_MAP: controller_register_name = "DIAG_MAP";
    CREG_DIAG_STATUS: controller_register_name = "DIAG_STATUS";
    CREG_READOUT_CTRL: controller_register_name = "READOUT_CTRL";
    CREG_READOUT_DATA: controller_register_name = "READOUT_DATA";
    CREG_CTRL_STATUS: controller_register_name = "CTRL_STATUS";
    CREG_REPAIR_STATUS: controller_register_name = "REPAIR_STATUS";
    default: controller_register_name = $sformatf("offset 0x%02h", 4 * offset);
  endcase
endfunction

// Read one controller register and compare the answer
task automatic corner_expect_read(input integer c, input integer offset, input bit expect_error, input [31:0] expected);
  logic [31:0] data;
  bit error;
  bist_access(1'b0, controller_register(c, offset), 32'd0, data, error);
  check_eq($sformatf("error of a read of controller %0d %s", c, controller_register_name(offset)), error, expect_error);
  if (!expect_error)
    check_eq($sformatf("read of controller %0d %s", c, controller_register_name(offset)), data, expected);
endtask

task automatic corner_expect_write(input integer c, input integer offset, input [31:0] value, input bit expect_error);
  logic [31:0] data;
  bit error;
  bist_access(1'b1, controller_register(c, offset), value, data, error);
  check_eq($sformatf("error of a write of 0x%08h to controller %0d %s", value, c, controller_register_name(offset)),
           error, expect_error);
endtask

task automatic test_absent_controller();
  logic [31:0] built[0:MAX_CLUSTERS-1][0:3];
  logic [31:0] data;
  logic [31:0] word;
  logic [3:0] built_mask;
  bit error;
  integer n;

  bist_use_path();
  if (NC >= MAX_CLUSTERS) begin
    fail($sformatf("the build has all %0d controllers, so no register block is absent", MAX_CLUSTERS));
    return;
  end
  built_mask = (4'd1 << NC) - 4'd1;

  // Give every built controller values that an alias would disturb
  note("distinct settings in every built controller");
  for (int c = 0; c < NC; c = c + 1) begin
    built[c][0] = {26'd0, 6'(c + 1)} | 32'd1 << CFG_ORDER_LSB;
    built[c][1] = 32'h0100 + c;
    built[c][2] = 32'h0020 + c;
    built[c][3] = 32'h1000 + c;
    for (int r = 0; r < 4; r = r + 1) bist_write(controller_register(c, r), built[c][r]);
  end

  // CFG.REPAIR of a built controller whose shape has no spares
  for (int c = 0; c < NC; c = c + 1)
    if (LEAN || !wm_shape_repairable(wm_cl_shape(CL_SHAPE, c))) begin
      note($sformatf("CFG.REPAIR of controller %0d, whose cluster has no repair", c));
      word = built[c][0];
      word[CFG_REPAIR_BIT] = 1'b1;
      bist_write(controller_register(c, CREG_CFG), word);
      bist_read(controller_register(c, CREG_CFG), data);
      check_eq($sformatf("CFG of controller %0d written with REPAIR", c), data, built[c][0]);
    end

  for (int c = NC; c < MAX_CLUSTERS; c = c + 1) begin
    note($sformatf("controller %0d, absent from this build: reads", c));
    for (int offset = 0; offset < 16; offset = offset + 1)
      corner_expect_read(c, offset, offset > CREG_REPAIR_STATUS || (LEAN && offset == CREG_REPAIR_STATUS), 32'd0);

    note($sformatf("controller %0d: writes to its configuration are accepted and ignored", c));
    for (int offset = CREG_CFG; offset <= CREG_STOP_AT; offset = offset + 1) begin
      corner_expect_write(c, offset, 32'hFFFF_FFFF, 1'b0);
      corner_expect_read(c, offset, 1'b0, 32'd0);
      corner_expect_write(c, offset, 32'h0000_0021, 1'b0);
      corner_expect_read(c, offset, 1'b0, 32'd0);
    end

    note($sformatf("controller %0d: READOUT_CTRL, read-only and unmapped words refuse writes", c));
    corner_expect_write(c, CREG_READOUT_CTRL, 32'h0000_0100, 1'b1);
    corner_expect_write(c, CREG_READOUT_CTRL, 32'h0000_0031, 1'b1);
    for (int offset = CREG_DIAG_HEAD; offset < 16; offset = offset + 1)
      if (offset != CREG_READOUT_CTRL) corner_expect_write(c, offset, 32'hFFFF_FFFF, 1'b1);

    note($sformatf("controller %0d: every register reads 0 again, DIAG_MAP pops nothing", c));
    for (int offset = 0; offset < 16; offset = offset + 1)
      corner_expect_read(c, offset, offset > CREG_REPAIR_STATUS || (LEAN && offset == CREG_REPAIR_STATUS), 32'd0);
    corner_expect_read(c, CREG_DIAG_MAP, 1'b0, 32'd0);
  end

  // No write above reached a built controller
  note("built controllers keep their settings");
  for (int c = 0; c < NC; c = c + 1)
    for (int r = 0; r < 4; r = r + 1) begin
      bist_read(controller_register(c, r), data);
      check_eq($sformatf("controller %0d %s after the writes to the absent block", c, controller_register_name(r)), data,
               built[c][r]);
    end

  // Global fields of the absent controllers
  note("IRQ_ENABLE, RUN_CTRL and STATUS bits of the absent controllers");
  bist_write(REG_IRQ_ENABLE, 32'h0000_000F);
  bist_read(REG_IRQ_ENABLE, data);
  check_eq("IRQ_ENABLE DONE bits after writing ones", data[IRQ_DONE_LSB+:4], built_mask);
  bist_write(REG_IRQ_ENABLE, 32'd0);
  for (int c = NC; c < MAX_CLUSTERS; c = c + 1) begin
    bist_access(1'b1, REG_RUN_CTRL, 32'd1 << (RUN_CTRL_ABORT_LSB + c), data, error);
    check_eq($sformatf("error of RUN_CTRL.ABORT of absent controller %0d", c), error, 1'b0);
  end
  bist_read(REG_STATUS, data);
  check_eq("STATUS after aborts of absent controllers", data, 32'd1 << STATUS_REPAIR_READY_BIT);

  // A start with nothing selected, the absent blocks holding the ones written above
  note("start with no memory selected");
  for (int c = 0; c < NC; c = c + 1) bist_write(controller_register(c, CREG_CFG), built[c][0] & ~32'h3F);
  bist_select(64'd0);
  bist_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  bist_access(1'b1, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, data, error);
  check_eq("error of a start with nothing selected", error, 1'b0);
  n = 0;
  data = '0;
  while (data[STATUS_DONE_LSB+:4] != built_mask && n < 50) begin
    bist_read(REG_STATUS, data);
    n = n + 1;
  end
  check_eq("STATUS after the start", data, (32'd1 << STATUS_REPAIR_READY_BIT) | {24'd0, built_mask, 4'd0});
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS after the start", data, {28'd0, built_mask});
  bist_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  bist_read(REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS after writing ones", data, 32'd0);
  note($sformatf("absent controller checks done, %0d errors", errors));
endtask

// Read data that comes with an error response

localparam integer ERROR_SAMPLE_STRIDE = 61;

// Read ID, so that the read data register holds a value other than 0
task automatic corner_prime(input string what);
  logic [31:0] data;
  bist_read(REG_ID, data);
  check_eq($sformatf("ID read before %s", what), data, REG_ID_VALUE);
endtask

task automatic corner_error_read(input integer w, input string what);
  logic [31:0] data;
  bit error;
  corner_prime(what);
  bist_access(1'b0, w[REG_ADDR_W-1:0], 32'd0, data, error);
  check_eq($sformatf("error of %s", what), error, 1'b1);
  check_eq($sformatf("read data of %s", what), data, 32'd0);
endtask

// First capture of WDR_REG, with the request it issues
task automatic corner_raw_capture(input string what);
  logic [WDR_REG_W-1:0] captured;
  wdr_scan(bist_path, bist_path_cluster, wdr_request(1'b0, REG_ID, 32'd0), 1'b1, captured);
  wdr_idle(bist_path, bist_path_cluster, WDR_IDLE);
  note($sformatf("WDR_REG capture %s: 0x%011h", what, captured));
  check_eq($sformatf("CAPTURED %s", what), captured[WDR_CAPTURED_BIT], 1'b1);
  check_eq($sformatf("ERROR %s", what), captured[WDR_ERROR_BIT], 1'b1);
  check_eq($sformatf("read data with ERROR %s", what), captured[WDR_DATA_LSB+:32], 32'd0);
endtask

task automatic test_error_read_data();
  string file;
  logic [31:0] data;
  bit loaded;
  bit error;
  integer count;

  if (!$value$plusargs("REGMAP=%s", file)) begin
    fail("no +REGMAP=file given");
    return;
  end
  walk_load(file, loaded);
  if (!loaded) return;
  bist_use_path();

  // Before any access the capture shows the power-up ERROR
  if (bist_path != PATH_APB) corner_raw_capture("after power-up");

  // Unmapped reads: every word through APB, a sample through WDR_REG
  count = 0;
  for (int w = 0; w < WALK_WORDS; w = w + (bist_path == PATH_APB ? 1 : ERROR_SAMPLE_STRIDE)) begin
    if (walk_mapped[w]) continue;
    corner_error_read(w, $sformatf("a read of unmapped word 0x%03h", 4 * w));
    count = count + 1;
    if (count % 200 == 0) note($sformatf("%0d unmapped reads, %0d errors so far", count, errors));
  end
  note($sformatf("%s: %0d unmapped reads answered with an error and data 0", path_name(bist_path), count));

  // Mapped reads never answer with an error, write-only registers included
  note("reads of mapped registers");
  for (int w = 0; w < WALK_WORDS; w = w + 1)
    if (walk_mapped[w] && (walk_kind[w] == "WO" || w < 8)) begin
      bist_access(1'b0, w[REG_ADDR_W-1:0], 32'd0, data, error);
      check_eq($sformatf("error of a read of %s", walk_label(w)), error, 1'b0);
    end
  if (bist_path == PATH_APB) return;

  // Refused write
  note("refused write through WDR_REG");
  corner_prime("a refused write");
  bist_access(1'b1, REG_ID, 32'hFFFF_FFFF, data, error);
  check_eq("error of a write to ID", error, 1'b1);
  check_eq("read data of a refused write", data, 32'd0);

  // Access while the core is in reset, then the first capture after a core reset
  note("read of ID while rst_n is asserted");
  corner_prime("a read in reset");
  @(negedge clk);
  rst_n = 1'b0;
  bist_access(1'b0, REG_ID, 32'd0, data, error);
  check_eq("error of a read while rst_n is asserted", error, 1'b1);
  check_eq("read data of a read while rst_n is asserted", data, 32'd0);
  @(negedge clk);
  rst_n = 1'b1;
  wait_core_ready();
  wdr_idle(bist_path, bist_path_cluster, WDR_IDLE);
  corner_prime("a core reset pulse");
  core_reset(4);
  wait_core_ready();
  corner_raw_capture("after a core reset");
  corner_prime("the end of the test");
  note($sformatf("error read data checks done, %0d errors", errors));
endtask

// Dispatcher

task automatic run_corner_test(input string name, output bit found);
  bist_defaults();
  found = 1'b1;
  case (name)
    "run_algo_refused": test_run_algo_refused();
    "wsp_control_priority": test_wsp_control_priority();
    "absent_controller": test_absent_controller();
    "error_read_data": test_error_read_data();
    default: found = 1'b0;
  endcase
endtask
