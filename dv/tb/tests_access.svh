// Access tests

// Shared helpers

localparam integer RUN_POLL_LIMIT = 200_000;

function automatic [31:0] build_value();
  build_value = (LEAN ? 32'd0 : 32'd1 << BUILD_FULL_BIT) | (NM << BUILD_MEMS_LSB) | (NC << BUILD_CLUSTERS_LSB) |
                (32'(INFIELD) << BUILD_INFIELD_BIT);
  for (int c = 0; c < NC; c = c + 1)
    build_value = build_value | (32'(wm_cl_shape(CL_SHAPE, c)) << (BUILD_SHAPES_LSB + BUILD_SHAPE_W * c));
endfunction

// Bits of RUN_SELn and WEIGHTn that the build has
function automatic [31:0] sel_mask(input integer n);
  integer m;
  begin
    sel_mask = '0;
    for (m = 0; m < 32; m = m + 1) if (32 * n + m < NM) sel_mask[m] = 1'b1;
  end
endfunction

function automatic [31:0] weight_mask(input integer n);
  integer j;
  begin
    weight_mask = '0;
    for (j = 0; j < 8; j = j + 1) if (8 * n + j < NM) weight_mask[4*j+:4] = 4'hF;
  end
endfunction

function automatic [REG_ADDR_W-1:0] ctrl_word(input integer c, input [3:0] offset);
  ctrl_word = REG_CTRL0 + REG_CTRL_STRIDE * c + offset;
endfunction

task automatic reg_write(input integer path, input integer c, input [REG_ADDR_W-1:0] word, input [31:0] data,
                         input bit expect_error, input string what);
  logic [31:0] unused;
  bit error;
  reg_access(path, c, 1'b1, word, data, unused, error);
  if (error !== expect_error)
    fail($sformatf("%s write %s (word 0x%0h): error %0b, expected %0b", path_name(path), what, word, error, expect_error));
endtask

task automatic reg_read(input integer path, input integer c, input [REG_ADDR_W-1:0] word, output [31:0] data);
  bit error;
  reg_access(path, c, 1'b0, word, 32'd0, data, error);
  if (error) fail($sformatf("%s read of word 0x%0h answered with an error", path_name(path), word));
endtask

task automatic reg_expect(input integer path, input integer c, input [REG_ADDR_W-1:0] word, input [31:0] expected,
                          input string what);
  logic [31:0] data;
  reg_read(path, c, word, data);
  check_eq($sformatf("%s read %s", path_name(path), what), data, expected);
endtask

// Select memories, set ALGO of every controller and start
task automatic run_start(input [63:0] select, input [ALGO_W-1:0] algo, input bit expect_error);
  integer c;
  for (c = 0; c < NC; c = c + 1) reg_write(PATH_APB, 0, ctrl_word(c, CREG_CFG), algo, 1'b0, "CFG");
  reg_write(PATH_APB, 0, REG_RUN_SEL0, select[31:0], 1'b0, "RUN_SEL0");
  reg_write(PATH_APB, 0, REG_RUN_SEL1, select[63:32], 1'b0, "RUN_SEL1");
  reg_write(PATH_APB, 0, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, expect_error, "RUN_CTRL.START");
endtask

// The same with ROM read on the ROM controllers
task automatic run_start_shapes(input [63:0] select, input [ALGO_W-1:0] algo, input bit expect_error);
  integer c;
  for (c = 0; c < NC; c = c + 1) reg_write(PATH_APB, 0, ctrl_word(c, CREG_CFG), cluster_algorithm(c, algo), 1'b0, "CFG");
  reg_write(PATH_APB, 0, REG_RUN_SEL0, select[31:0], 1'b0, "RUN_SEL0");
  reg_write(PATH_APB, 0, REG_RUN_SEL1, select[63:32], 1'b0, "RUN_SEL1");
  reg_write(PATH_APB, 0, REG_RUN_CTRL, 32'd1 << RUN_CTRL_START_BIT, expect_error, "RUN_CTRL.START");
endtask

// Poll STATUS until no controller is busy
task automatic run_wait(input string what);
  logic [31:0] status;
  bit error;
  integer polls;
  polls = 0;
  status = '1;
  while (status[3:0] != 4'd0 && polls < RUN_POLL_LIMIT) begin
    clk_wait(50);
    apb_read({REG_STATUS, 2'b00}, status, error);
    polls = polls + 1;
  end
  if (status[3:0] != 4'd0) fail($sformatf("%s: run still busy after %0d polls", what, polls));
endtask

function automatic [3:0] result_field(input [255:0] results, input integer g);
  result_field = results[4*g+:4];
endfunction

task automatic read_results(output [255:0] results);
  integer n;
  logic [31:0] data;
  results = '0;
  for (n = 0; n < NUM_RESULT_REGS; n = n + 1)
    if (8 * n < NM) begin
      reg_read(PATH_APB, 0, REG_RESULT0 + n, data);
      results[32*n+:32] = data;
    end
endtask

// Enable and clock-gate enable of every WBR cell of a cluster, two bits a cell
function automatic [63:0] cluster_enables(input integer c);
  integer m;
  integer k;
  integer cell_index;
  begin
    cluster_enables = '0;
    cell_index = 0;
    for (m = 0; m < wm_cl_mems(CL_MEMS, c); m = m + 1) begin
      k = mem_local(wm_cl_first(CL_MEMS, c) + m);
      case (wm_cl_shape(CL_SHAPE, c))
        SHAPE_S72: cluster_enables[2*cell_index+:2] = {m72_cken[k], m72_me[k]};
        SHAPE_T128: begin
          cluster_enables[2*cell_index+:2] = {m128_rcken[k], m128_re[k]};
          cell_index = cell_index + 1;
          cluster_enables[2*cell_index+:2] = {m128_wcken[k], m128_we[k]};
        end
        SHAPE_R32: cluster_enables[2*cell_index+:2] = {mr32_cken[k], mr32_me[k]};
        default: cluster_enables[2*cell_index+:2] = {m32_cken[k], m32_me[k]};
      endcase
      cell_index = cell_index + 1;
    end
  end
endfunction

// Expected enables for the cells' update bits
function automatic [63:0] enables_for(input integer c, input [31:0] update_bits);
  integer i;
  begin
    enables_for = '0;
    for (i = 0; i < cluster_cells(c); i = i + 1) enables_for[2*i+:2] = {2{update_bits[i]}};
  end
endfunction

function automatic bit cluster_active(input integer c);
  integer m;
  begin
    cluster_active = 1'b1;
    for (m = 0; m < wm_cl_mems(CL_MEMS, c); m = m + 1)
      if (test_active[wm_cl_first(CL_MEMS, c)+m] !== 1'b1) cluster_active = 1'b0;
  end
endfunction

function automatic bit cluster_free(input integer c);
  integer m;
  begin
    cluster_free = 1'b1;
    for (m = 0; m < wm_cl_mems(CL_MEMS, c); m = m + 1)
      if (test_active[wm_cl_first(CL_MEMS, c)+m] !== 1'b0) cluster_free = 1'b0;
  end
endfunction

// Check that the enables reach a value in one step, on one of two rising clk edges after
// the last update edge. A hold change takes the mode synchronizers and the registered
// copy, from the 3rd edge on, and an update bit its synchronizer alone, from the 2nd.
localparam integer HOLD_FIRST_EDGE = 3;
localparam integer UPDATE_FIRST_EDGE = 2;

task automatic expect_enables_after(input integer c, input [63:0] expected, input integer first_edge,
                                    input string what);
  integer waited;
  integer edges;
  waited = 0;
  while (cluster_enables(c) !== expected && waited < 10) begin
    @(negedge clk);
    waited = waited + 1;
  end
  edges = (enable_change_time - CLK_HALF) / CLK_PERIOD - (update_time - CLK_HALF) / CLK_PERIOD;
  if (cluster_enables(c) !== expected)
    fail($sformatf("%s: cluster %0d enables 0x%0h, expected 0x%0h", what, c, cluster_enables(c), expected));
  else if (enable_change_count - update_change_count != 1)
    fail($sformatf("%s: cluster %0d enables changed %0d times after the update edge", what, c,
                   enable_change_count - update_change_count));
  else if (edges < first_edge || edges > first_edge + 1)
    fail($sformatf("%s: cluster %0d enables changed on clk edge %0d after the update edge, expected %0d to %0d", what,
                   c, edges, first_edge, first_edge + 1));
  else note($sformatf("%s: enables 0x%0h on clk edge %0d after the update edge", what, expected, edges));
endtask

task automatic expect_enables_stay(input integer c, input [63:0] expected, input integer cycles, input string what);
  repeat (cycles) begin
    @(negedge clk);
    if (cluster_enables(c) !== expected) begin
      fail($sformatf("%s: cluster %0d enables 0x%0h, expected 0x%0h", what, c, cluster_enables(c), expected));
      return;
    end
  end
endtask

// TAP

task automatic test_tap_idcode();
  logic [TAP_IR_W-1:0] captured;
  logic [JTAG_MAX-1:0] out;

  // Read IDCODE selected by trst_n
  note("IDCODE after trst_n");
  tap_reset();
  jtag_reset_tms();
  jtag_dr(32, '0, out);
  check_eq("IDCODE after trst_n", out[31:0], IDCODE);

  // Read it through the IDCODE instruction
  note("IDCODE instruction");
  jtag_ir(TAP_IR_IDCODE, captured);
  check_eq("IR capture", captured, TAP_IR_CAPTURE);
  jtag_dr(32, '0, out);
  check_eq("IDCODE instruction", out[31:0], IDCODE);

  // Leave IDCODE, then return to it through Test-Logic-Reset by TMS
  note("IDCODE after Test-Logic-Reset by TMS");
  jtag_ir(TAP_IR_BYPASS, captured);
  check_eq("IR capture", captured, TAP_IR_CAPTURE);
  jtag_reset_tms();
  jtag_dr(40, {8'h5A, 32'h0}, out);
  check_eq("IDCODE after TMS reset", out[31:0], IDCODE);
  check_eq("bits after IDCODE", out[39:32], 8'h00);

  // Check tdo_en in Shift-DR only
  note("tdo_en");
  if (tdo_en !== 1'b0) fail("tdo_en high in Run-Test/Idle");
endtask

task automatic test_tap_bypass();
  logic [TAP_IR_W-1:0] captured;
  logic [JTAG_MAX-1:0] pattern;
  logic [JTAG_MAX-1:0] out;
  logic [TAP_IR_W-1:0] opcodes[0:10];
  integer i;

  opcodes[0] = TAP_IR_BYPASS;
  opcodes[1] = 4'b0000;
  opcodes[2] = 4'b0010;
  opcodes[3] = 4'b0011;
  opcodes[4] = 4'b1000;
  opcodes[5] = 4'b1001;
  opcodes[6] = 4'b1010;
  opcodes[7] = 4'b1011;
  opcodes[8] = 4'b1100;
  opcodes[9] = 4'b1101;
  opcodes[10] = 4'b1110;
  pattern = '0;
  pattern[63:0] = 64'hC3A5_0F1E_9D27_6B48;

  // Shift a pattern through the 1-bit register of every bypass opcode
  for (i = 0; i <= 10; i = i + 1) begin
    note($sformatf("BYPASS with opcode %b", opcodes[i]));
    jtag_ir(opcodes[i], captured);
    check_eq("IR capture", captured, TAP_IR_CAPTURE);
    jtag_dr(65, pattern, out);
    check_eq($sformatf("opcode %b captured bypass bit", opcodes[i]), out[0], 1'b0);
    check_eq($sformatf("opcode %b shifted pattern", opcodes[i]), out[64:1], pattern[63:0]);
  end
endtask

task automatic test_tap_segsel();
  logic [MAX_CLUSTERS-1:0] captured;
  logic [MAX_CLUSTERS-1:0] all;
  logic [TAP_IR_W-1:0] ir;
  integer c;

  all = (1 << NC) - 1;

  // Reset value, one cluster at a time, all clusters
  note("SEGSEL reset value");
  tap_reset();
  jtag_reset_tms();
  tap_segsel(all, captured);
  check_eq("SEGSEL after trst_n", captured, 1);
  for (c = 0; c < NC; c = c + 1) begin
    note($sformatf("SEGSEL cluster %0d alone", c));
    tap_segsel(1 << c, captured);
    check_eq($sformatf("SEGSEL before selecting cluster %0d", c), captured, c == 0 ? all : 1 << (c - 1));
  end
  note("SEGSEL all clusters");
  tap_segsel(all, captured);
  check_eq("SEGSEL before all", captured, 1 << (NC - 1));
  tap_segsel(0, captured);
  check_eq("SEGSEL all", captured, all);

  // Return to the reset value through Test-Logic-Reset by TMS
  note("SEGSEL after Test-Logic-Reset by TMS");
  tap_segsel(all, captured);
  check_eq("SEGSEL none", captured, 0);
  jtag_reset_tms();
  tap_segsel(all, captured);
  check_eq("SEGSEL after TMS reset", captured, 1);

  // Read the WIR chain of the selected clusters
  test_tap_wir_chain();
endtask

// WIR chain lengths and order under WM_WIR for one and for all clusters
task automatic test_tap_wir_chain();
  logic [MAX_CLUSTERS-1:0] captured_segsel;
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  logic [MAX_CLUSTERS*WIR_W-1:0] captured;
  logic [MAX_CLUSTERS-1:0] all;
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] out;
  integer c;

  all = (1 << NC) - 1;
  for (c = 0; c < NC; c = c + 1) begin
    note($sformatf("WIR chain with cluster %0d alone", c));
    tap_segsel(1 << c, captured_segsel);
    wir = '0;
    wir[c*WIR_W+:WIR_W] = WIR_PRELOAD;
    tap_wir(1 << c, wir, captured);
    check_eq($sformatf("WIR of cluster %0d initial_enables", c), captured[c*WIR_W+:WIR_W], WIR_BYPASS);
    wir[c*WIR_W+:WIR_W] = WIR_BYPASS;
    tap_wir(1 << c, wir, captured);
    check_eq($sformatf("WIR of cluster %0d after", c), captured[c*WIR_W+:WIR_W], WIR_PRELOAD);
  end

  // Give every cluster its own instruction in one scan, lowest cluster out first
  note("WIR chain with all clusters");
  tap_segsel(all, captured_segsel);
  wir = '0;
  for (c = 0; c < NC; c = c + 1) wir[c*WIR_W+:WIR_W] = c[0] ? WIR_PRELOAD : WIR_REGACC;
  tap_wir(all, wir, captured);
  check_eq("WIR chain initial_enables", captured, 0);
  tap_wir(all, '0, captured);
  check_eq("WIR chain after", captured, wir);

  // Check the chain length with a marker behind it
  jtag_ir(TAP_IR_WIR, ir);
  jtag_dr(WIR_W * NC + 8, {{(JTAG_MAX - 8) {1'b0}}, 8'hA7}, out);
  check_eq("WIR chain marker", out[WIR_W*NC+:8], 8'hA7);

  // Stand a 1-bit bypass in the path with no cluster selected
  note("WIR chain with no cluster selected");
  tap_segsel(0, captured_segsel);
  jtag_ir(TAP_IR_WIR, ir);
  jtag_dr(17, {{(JTAG_MAX - 16) {1'b0}}, 16'hB00F}, out);
  check_eq("no cluster: one bit delay", out[16:1], 16'hB00F);
  tap_reset();
endtask

// Wrapper shifts through the TAP and through each WSP

task automatic wbr_pattern(input integer c, input integer seed, output [JTAG_MAX-1:0] pattern);
  integer i;
  pattern = '0;
  for (i = 0; i < wbr_length(c); i = i + 1) pattern[i] = ((i * 7 + seed) % 5) < 2;
endtask

task automatic test_wrapper_access();
  logic [WIR_W-1:0] captured_wir;
  logic [MAX_CLUSTERS-1:0] captured_segsel;
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  logic [MAX_CLUSTERS*WIR_W-1:0] captured;
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] a;
  logic [JTAG_MAX-1:0] b;
  logic [JTAG_MAX-1:0] out;
  logic [31:0] data;
  bit error;
  integer c;
  integer len;

  for (c = 0; c < NC; c = c + 1) begin
    len = wbr_length(c);

    // WIR through the WSP
    note($sformatf("cluster %0d: WIR through the WSP", c));
    wsp_wir(c, WIR_PRELOAD, captured_wir);
    check_eq($sformatf("cluster %0d WSP WIR after reset", c), captured_wir, WIR_BYPASS);
    wsp_wir(c, WIR_BYPASS, captured_wir);
    check_eq($sformatf("cluster %0d WSP WIR", c), captured_wir, WIR_PRELOAD);

    // WBY through the WSP
    note($sformatf("cluster %0d: WBY through the WSP", c));
    wsp_dr(c, 17, {{(WSP_MAX - 16) {1'b0}}, 16'h9C35}, out, 1'b1, 1'b1);
    check_eq($sformatf("cluster %0d WBY capture", c), out[0], 1'b0);
    check_eq($sformatf("cluster %0d WBY shift", c), out[16:1], 16'h9C35);

    // WBR segment through the WSP, its length checked with a marker
    note($sformatf("cluster %0d: WBR segment of %0d bits through the WSP", c, len));
    wsp_wir(c, WIR_PRELOAD, captured_wir);
    wbr_pattern(c, c + 1, a);
    wsp_dr(c, len, a, out, 1'b1, 1'b1);
    wsp_dr(c, len + 8, {{(WSP_MAX - 8) {1'b0}}, 8'h6D}, out, 1'b1, 1'b0);
    check_eq($sformatf("cluster %0d WBR through the WSP", c), out[JTAG_MAX-1:0] & ((JTAG_MAX'(1) << len) - 1), a);
    check_eq($sformatf("cluster %0d WBR length", c), out[len+:8], 8'h6D);

    // Hand the wrapper over to the TAP: the TAP sees the WSP's WIR and WBR
    note($sformatf("cluster %0d: handover from the WSP to the TAP", c));
    wsp_dr(c, len, a, out, 1'b1, 1'b0);
    tap_segsel(1 << c, captured_segsel);
    wir = '0;
    wir[c*WIR_W+:WIR_W] = WIR_PRELOAD;
    tap_wir(1 << c, wir, captured);
    check_eq($sformatf("cluster %0d WIR seen by the TAP", c), captured[c*WIR_W+:WIR_W], WIR_PRELOAD);
    jtag_ir(TAP_IR_WDR, ir);
    wbr_pattern(c, c + 3, b);
    jtag_dr(len, b, out);
    check_eq($sformatf("cluster %0d WBR seen by the TAP", c), out & ((JTAG_MAX'(1) << len) - 1), a);

    // Drive the external WSP while the TAP owns the wrapper; nothing may change
    note($sformatf("cluster %0d: WSP ignored while the TAP owns the wrapper", c));
    wsp_wir(c, WIR_SAFE, captured_wir);
    wsp_dr(c, len, a, out, 1'b1, 1'b1);
    jtag_dr(len, b, out);
    check_eq($sformatf("cluster %0d WBR after ignored WSP scans", c), out & ((JTAG_MAX'(1) << len) - 1), b);
    if (!cluster_free(c)) fail($sformatf("cluster %0d held after an ignored WSP WIR write", c));
    wir[c*WIR_W+:WIR_W] = WIR_REGACC;
    tap_wir(1 << c, wir, captured);
    check_eq($sformatf("cluster %0d WIR after ignored WSP scan", c), captured[c*WIR_W+:WIR_W], WIR_PRELOAD);

    // Register access through the TAP
    note($sformatf("cluster %0d: WDR_REG through the TAP", c));
    jtag_ir(TAP_IR_WDR, ir);
    wdr_access(PATH_TAP, c, 1'b0, REG_ID, 32'd0, data, error);
    check_eq($sformatf("cluster %0d ID through the TAP", c), data, REG_ID_VALUE);
    check_eq($sformatf("cluster %0d ERROR through the TAP", c), error, 1'b0);

    // Hand back to the WSP at Update-IR, which then sees the TAP's WIR
    note($sformatf("cluster %0d: handover from the TAP to the WSP", c));
    jtag_ir(TAP_IR_BYPASS, ir);
    wsp_wir(c, WIR_REGACC, captured_wir);
    check_eq($sformatf("cluster %0d WIR seen by the WSP", c), captured_wir, WIR_REGACC);
    wdr_access(PATH_WSP, c, 1'b0, REG_ID, 32'd0, data, error);
    check_eq($sformatf("cluster %0d ID through the WSP", c), data, REG_ID_VALUE);
    check_eq($sformatf("cluster %0d ERROR through the WSP", c), error, 1'b0);

    // A cluster left out of the segment select stays with its WSP under WM_WIR
    note($sformatf("cluster %0d: WSP keeps an unselected wrapper", c));
    wsp_wir(c, WIR_PRELOAD, captured_wir);
    tap_segsel(0, captured_segsel);
    jtag_ir(TAP_IR_WIR, ir);
    wsp_wir(c, WIR_BYPASS, captured_wir);
    check_eq($sformatf("cluster %0d WIR through the WSP beside WM_WIR", c), captured_wir, WIR_PRELOAD);
    wsp_wir(c, WIR_BYPASS, captured_wir);
    check_eq($sformatf("cluster %0d WIR written beside WM_WIR", c), captured_wir, WIR_BYPASS);
    jtag_ir(TAP_IR_BYPASS, ir);
  end
  test_wdr_refused(0);
endtask

// REFUSED of WDR_REG on scans without a capture, on a program word both variants have

localparam [REG_ADDR_W-1:0] REFUSED_WORD = REG_PROG0 + 5;

task automatic refused_scan(input integer c);
  logic [WDR_REG_W-1:0] captured;
  logic [WSP_MAX-1:0] out;

  // The second scan shifts while the first access is pending, and only updates
  wdr_scan(PATH_WSP, c, wdr_request(1'b1, REFUSED_WORD, 32'h0A5), 1'b1, captured);
  if (!captured[WDR_CAPTURED_BIT]) fail("write scan before the refused scan not captured");
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b1, REFUSED_WORD, 32'h05A)}, out, 1'b0,
         1'b1);
  wsp_idle(c, WDR_IDLE);
endtask

task automatic refused_capture(input integer c, input bit expected, input string what);
  logic [WDR_REG_W-1:0] captured;
  logic [WSP_MAX-1:0] out;
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b0, REG_ID, 32'd0)}, out, 1'b1, 1'b0);
  captured = out[WDR_REG_W-1:0];
  if (!captured[WDR_CAPTURED_BIT]) fail($sformatf("%s: capture refused", what));
  check_eq($sformatf("REFUSED %s", what), captured[WDR_REFUSED_BIT], expected);
endtask

task automatic test_wdr_refused(input integer c);
  logic [WIR_W-1:0] captured_wir;
  logic [31:0] data;

  note($sformatf("cluster %0d: REFUSED after an update-only scan", c));
  wsp_regacc_select(c);
  refused_capture(c, 1'b0, "before any refusal");
  refused_scan(c);
  refused_capture(c, 1'b1, "after a refused update");
  refused_capture(c, 1'b0, "at the capture after the one that showed it");
  reg_read(PATH_WSP, c, REFUSED_WORD, data);
  check_eq("PROG5 after a refused update", data, 32'h0A5);

  note($sformatf("cluster %0d: WRSTN and trst_n clear REFUSED", c));
  refused_scan(c);
  @(negedge tck);
  wsp_wrstn[c] = 1'b0;
  tck_wait(2);
  @(negedge tck);
  wsp_wrstn[c] = 1'b1;
  wsp_idle(c, WDR_IDLE);
  wsp_regacc_select(c);
  refused_capture(c, 1'b0, "after WRSTN");
  refused_scan(c);
  @(negedge tck);
  trst_n = 1'b0;
  tck_wait(2);
  @(negedge tck);
  trst_n = 1'b1;
  wsp_idle(c, WDR_IDLE);
  wsp_regacc_select(c);
  refused_capture(c, 1'b0, "after trst_n");
  wsp_wir(c, WIR_BYPASS, captured_wir);
endtask

// Wrapper holds at the macro enables

task automatic test_wrapper_hold();
  logic [WIR_W-1:0] captured_wir;
  logic [MAX_CLUSTERS-1:0] captured_segsel;
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] seg;
  logic [JTAG_MAX-1:0] out;
  logic [MAX_DW-1:0] data;
  bit sec;
  bit ded;
  integer c;
  integer i;
  integer cells;
  integer g;

  enable_monitor = 1'b1;
  for (c = 0; c < NC; c = c + 1) begin
    cells = cluster_cells(c);
    g = wm_cl_first(CL_MEMS, c);

    // Preload main bits 1 and preparation bits 0, with no effect at the ports
    note($sformatf("cluster %0d: PRELOAD", c));
    wsp_wir(c, WIR_PRELOAD, captured_wir);
    seg = '0;
    for (i = 0; i < cells; i = i + 1) seg[2*i] = 1'b1;
    wsp_dr(c, wbr_length(c), seg, out, 1'b1, 1'b1);
    expect_enables_stay(c, '0, 10, "PRELOAD");
    if (!cluster_free(c)) fail($sformatf("cluster %0d: test_active under PRELOAD", c));

    // Clamp to the update bits
    note($sformatf("cluster %0d: CLAMP", c));
    wsp_wir(c, WIR_CLAMP, captured_wir);
    expect_enables_after(c, enables_for(c, '1), HOLD_FIRST_EDGE, "CLAMP");
    if (!cluster_active(c)) fail($sformatf("cluster %0d: test_active low under CLAMP", c));
    if (wm_cl_shape(CL_SHAPE, c) == SHAPE_S72 && m72_we[mem_local(g)] !== 1'b0) fail("S72 write enable not 0 under CLAMP");
    if (wm_cl_shape(CL_SHAPE, c) == SHAPE_S32 && m32_we[mem_local(g)] !== 1'b0) fail("S32 write enable not 0 under CLAMP");

    // Update-Transfer-Update through the WSP: transfer swaps in 0, update drives it
    note($sformatf("cluster %0d: Transfer-Update through the WSP", c));
    wsp_transfer(c);
    expect_enables_stay(c, enables_for(c, '1), 6, "transfer alone");
    wsp_dr(c, 0, '0, out, 1'b0, 1'b1);
    expect_enables_after(c, '0, UPDATE_FIRST_EDGE, "WSP update after transfer");
    wsp_transfer(c);
    wsp_dr(c, 0, '0, out, 1'b0, 1'b1);
    expect_enables_after(c, enables_for(c, '1), UPDATE_FIRST_EDGE, "second WSP transfer and update");

    // Update-Transfer-Update through the TAP: Update under WM_WDR, then WM_XFR
    note($sformatf("cluster %0d: Update-Transfer-Update through the TAP", c));
    tap_segsel(1 << c, captured_segsel);
    jtag_ir(TAP_IR_WDR, ir);
    jtag_dr_noshift();
    expect_enables_stay(c, enables_for(c, '1), 6, "update under WM_WDR");
    jtag_ir(TAP_IR_XFR, ir);
    jtag_dr_noshift();
    expect_enables_after(c, '0, UPDATE_FIRST_EDGE, "WM_XFR transfer and update");
    jtag_dr_noshift();
    expect_enables_after(c, enables_for(c, '1), UPDATE_FIRST_EDGE, "second WM_XFR transfer and update");
    jtag_ir(TAP_IR_BYPASS, ir);
    if (!cluster_active(c)) fail($sformatf("cluster %0d: test_active low after the TAP handed back under CLAMP", c));

    // SAFE: enables 0, functional requests dropped; a ROM takes a read instead of the write
    note($sformatf("cluster %0d: SAFE", c));
    wsp_wir(c, WIR_SAFE, captured_wir);
    expect_enables_after(c, '0, HOLD_FIRST_EDGE, "SAFE");
    if (!cluster_active(c)) fail($sformatf("cluster %0d: test_active low under SAFE", c));
    fork
      if (rom_cluster(c)) func_read(g, 3, data, sec, ded);
      else func_write(g, 3, {4{32'h5A5A_A5A5}});
      expect_enables_stay(c, '0, 4, "functional request under SAFE");
    join
    func_read(g, 3, data, sec, ded);
    check_eq("functional read data under SAFE", data, 0);

    // Release the hold and use the memory functionally
    note($sformatf("cluster %0d: BYPASS ends the hold", c));
    wsp_wir(c, WIR_BYPASS, captured_wir);
    clk_wait(4);
    if (!cluster_free(c)) fail($sformatf("cluster %0d: test_active high after BYPASS", c));
    enable_monitor = 1'b0;
    if (!rom_cluster(c)) func_write(g, 5, {4{32'h0123_4567}});
    func_read(g, 5, data, sec, ded);
    case (wm_cl_shape(CL_SHAPE, c))
      SHAPE_S72: check_eq("functional read after hold", data, {2{32'h0123_4567}});
      SHAPE_T128: check_eq("functional read after hold", data, {4{32'h0123_4567}});
      SHAPE_R32: check_eq("functional read of the ROM image after hold", data, rom_image_word(5));
      default: check_eq("functional read after hold", data, 32'h0123_4567);
    endcase
    clk_wait(1);
    enable_monitor = 1'b1;
  end
  enable_monitor = 1'b0;
endtask

// Register map through one path

task automatic test_reg_map(input integer path, input integer c);
  logic [31:0] data;
  logic [REG_ADDR_W-1:0] unmapped[0:7];
  integer n;
  integer i;

  note($sformatf("register map through %s, cluster %0d: reset values", path_name(path), c));
  if (path == PATH_TAP) tap_regacc_select(c);
  if (path == PATH_WSP) wsp_regacc_select(c);
  check_reg_values(path, c);

  // Read-write registers
  note($sformatf("register map through %s: read-write registers", path_name(path)));
  check_rw(path, c, REG_IRQ_ENABLE, (INFIELD ? 32'hFF0 : 32'h3F0) | ((1 << NC) - 1), 32'h0, "IRQ_ENABLE");
  check_rw(path, c, REG_BUDGET, 32'h3FF, 32'h3FF, "BUDGET");
  check_rw(path, c, REG_RUN_SEL0, sel_mask(0), 32'h0, "RUN_SEL0");
  check_rw(path, c, REG_RUN_SEL1, sel_mask(1), 32'h0, "RUN_SEL1");
  for (n = 0; n < NUM_WEIGHT_REGS; n = n + 1)
    check_rw(path, c, REG_WEIGHT0 + n, weight_mask(n), WEIGHT_RESET & weight_mask(n), $sformatf("WEIGHT%0d", n));
  for (n = 0; n < PROG_WORDS; n = n + 1) check_rw(path, c, REG_PROG0 + n, 32'hF_FFFF, 32'h0, $sformatf("PROG%0d", n));
  if (INFIELD) begin
    check_rw(path, c, REG_IFT_PERIOD, 32'hFFFF, 32'h0, "IFT_PERIOD");
    check_rw(path, c, REG_IFT_WAIT, 32'hF_FFFF, 32'(IFT_WAIT_RESET), "IFT_WAIT");
    check_rw(path, c, REG_IFT_ELIG0, sel_mask(0), 32'h0, "IFT_ELIG0");
    check_rw(path, c, REG_IFT_ELIG1, sel_mask(1), 32'h0, "IFT_ELIG1");
  end
  for (n = 0; n < NC; n = n + 1) begin
    check_rw(path, c, ctrl_word(n, CREG_CFG), cfg_mask(n), cfg_reset(n), $sformatf("CFG%0d", n));
    check_rw(path, c, ctrl_word(n, CREG_PAUSE), 32'hFFFF, PAUSE_RESET, $sformatf("PAUSE%0d", n));
    check_rw(path, c, ctrl_word(n, CREG_DIAG_START), 32'hFFFF, 32'h0, $sformatf("DIAG_START%0d", n));
    check_rw(path, c, ctrl_word(n, CREG_STOP_AT), 32'h7_FFFF, 32'h0, $sformatf("STOP_AT%0d", n));
  end

  // Read-only registers refuse writes
  note($sformatf("register map through %s: read-only and protected registers", path_name(path)));
  reg_write(path, c, REG_ID, 32'hFFFF_FFFF, 1'b1, "ID");
  reg_write(path, c, REG_BUILD, 32'hFFFF_FFFF, 1'b1, "BUILD");
  reg_write(path, c, REG_STATUS, 32'hFFFF_FFFF, 1'b1, "STATUS");
  reg_write(path, c, REG_RUN_ERR, 32'hFFFF_FFFF, 1'b1, "RUN_ERR");
  reg_write(path, c, REG_FUSE_STATUS, 32'hFFFF_FFFF, 1'b1, "FUSE_STATUS");
  reg_write(path, c, REG_REPAIR_DATA0, 32'hFFFF_FFFF, 1'b1, "REPAIR_DATA0");
  reg_write(path, c, REG_REPAIR_DATA1, 32'hFFFF_FFFF, 1'b1, "REPAIR_DATA1");
  for (n = 0; n < NUM_RESULT_REGS; n = n + 1) reg_write(path, c, REG_RESULT0 + n, 32'hFFFF_FFFF, 1'b1, "RESULT");
  if (INFIELD) reg_write(path, c, REG_IFT_STATUS, 32'hFFFF_FFFF, 1'b1, "IFT_STATUS");
  for (n = 0; n < NC; n = n + 1) begin
    reg_write(path, c, ctrl_word(n, CREG_DIAG_HEAD), 32'hFFFF_FFFF, 1'b1, "DIAG_HEAD");
    reg_write(path, c, ctrl_word(n, CREG_DIAG_STATUS), 32'hFFFF_FFFF, 1'b1, "DIAG_STATUS");
    reg_write(path, c, ctrl_word(n, CREG_READOUT_DATA), 32'hFFFF_FFFF, 1'b1, "READOUT_DATA");
    reg_write(path, c, ctrl_word(n, CREG_CTRL_STATUS), 32'hFFFF_FFFF, 1'b1, "CTRL_STATUS");
    reg_write(path, c, ctrl_word(n, CREG_REPAIR_STATUS), 32'hFFFF_FFFF, 1'b1, "REPAIR_STATUS");
    reg_write(path, c, ctrl_word(n, CREG_READOUT_CTRL), 32'h1FF, 1'b1, "READOUT_CTRL while not stopped");
  end
  reg_write(path, c, REG_IRQ_STATUS, 32'hFFFF_FFFF, 1'b0, "IRQ_STATUS");

  // Unmapped addresses
  note($sformatf("register map through %s: unmapped addresses", path_name(path)));

  // Words 0x038 to 0x03F hold the in-field registers in a build with in-field test
  unmapped[0] = INFIELD ? 10'h0A0 : 10'h03A;
  unmapped[1] = 10'h00F;
  unmapped[2] = INFIELD ? REG_CTRL0 + REG_CTRL_STRIDE + 12 : 10'h038;
  unmapped[3] = INFIELD ? 10'h1FF : 10'h03F;
  unmapped[4] = REG_CTRL0 + 11;
  unmapped[5] = REG_CTRL0 + 15;
  unmapped[6] = 10'h080;
  unmapped[7] = 10'h3FF;
  for (i = 0; i < 8; i = i + 1) begin
    logic [31:0] unused;
    bit error;
    reg_access(path, c, 1'b0, unmapped[i], 32'd0, unused, error);
    if (!error) fail($sformatf("%s read of unmapped word 0x%0h without error", path_name(path), unmapped[i]));
    reg_write(path, c, unmapped[i], 32'hFFFF_FFFF, 1'b1, "unmapped");
  end

  // Everything as after reset
  note($sformatf("register map through %s: values after the writes", path_name(path)));
  check_reg_values(path, c);
endtask

// Write ones, a pattern, then the reset value; read each back
task automatic check_rw(input integer path, input integer c, input [REG_ADDR_W-1:0] word, input [31:0] mask,
                        input [31:0] reset_value, input string name);
  reg_write(path, c, word, 32'hFFFF_FFFF, 1'b0, name);
  reg_expect(path, c, word, mask, name);
  reg_write(path, c, word, 32'hA5C3_5A3C, 1'b0, name);
  reg_expect(path, c, word, 32'hA5C3_5A3C & mask, name);
  reg_write(path, c, word, reset_value, 1'b0, name);
endtask

task automatic check_reg_values(input integer path, input integer c);
  integer n;
  logic [31:0] data;
  reg_expect(path, c, REG_ID, REG_ID_VALUE, "ID");
  reg_expect(path, c, REG_BUILD, build_value(), "BUILD");
  reg_expect(path, c, REG_RUN_CTRL, 32'h0, "RUN_CTRL");
  reg_expect(path, c, REG_STATUS, 32'h100, "STATUS");
  reg_expect(path, c, REG_RUN_ERR, 32'h0, "RUN_ERR");
  reg_expect(path, c, REG_FUSE_CTRL, 32'h0, "FUSE_CTRL");
  reg_expect(path, c, REG_FUSE_STATUS, 32'h0, "FUSE_STATUS");
  reg_expect(path, c, REG_REPAIR_SEL, 32'h0, "REPAIR_SEL");
  reg_expect(path, c, REG_REPAIR_DATA0, 32'h0, "REPAIR_DATA0");
  reg_expect(path, c, REG_REPAIR_DATA1, 32'h0, "REPAIR_DATA1");
  reg_expect(path, c, REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  reg_expect(path, c, REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  reg_expect(path, c, REG_BUDGET, BUDGET_RESET, "BUDGET");
  reg_expect(path, c, REG_RUN_SEL0, 32'h0, "RUN_SEL0");
  reg_expect(path, c, REG_RUN_SEL1, 32'h0, "RUN_SEL1");
  if (INFIELD) begin
    reg_expect(path, c, REG_IFT_CTRL, 32'h0, "IFT_CTRL");
    reg_expect(path, c, REG_IFT_PERIOD, 32'h0, "IFT_PERIOD");
    reg_expect(path, c, REG_IFT_WAIT, 32'(IFT_WAIT_RESET), "IFT_WAIT");
    reg_expect(path, c, REG_IFT_ELIG0, 32'h0, "IFT_ELIG0");
    reg_expect(path, c, REG_IFT_ELIG1, 32'h0, "IFT_ELIG1");
    reg_expect(path, c, REG_IFT_FAIL0, 32'h0, "IFT_FAIL0");
    reg_expect(path, c, REG_IFT_FAIL1, 32'h0, "IFT_FAIL1");
    reg_expect(path, c, REG_IFT_STATUS, 32'h0, "IFT_STATUS");
  end
  for (n = 0; n < NUM_WEIGHT_REGS; n = n + 1)
    reg_expect(path, c, REG_WEIGHT0 + n, WEIGHT_RESET & weight_mask(n), $sformatf("WEIGHT%0d", n));
  for (n = 0; n < NUM_RESULT_REGS; n = n + 1) reg_expect(path, c, REG_RESULT0 + n, 32'h0, $sformatf("RESULT%0d", n));
  for (n = 0; n < PROG_WORDS; n = n + 1) reg_expect(path, c, REG_PROG0 + n, 32'h0, $sformatf("PROG%0d", n));
  for (n = 0; n < NC; n = n + 1) begin
    reg_expect(path, c, ctrl_word(n, CREG_CFG), cfg_reset(n), $sformatf("CFG%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_PAUSE), PAUSE_RESET, $sformatf("PAUSE%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_DIAG_START), 32'h0, $sformatf("DIAG_START%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_STOP_AT), 32'h0, $sformatf("STOP_AT%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_DIAG_HEAD), 32'h0, $sformatf("DIAG_HEAD%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_DIAG_MAP), 32'h0, $sformatf("DIAG_MAP%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_DIAG_STATUS), 32'h0, $sformatf("DIAG_STATUS%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_READOUT_CTRL), 32'h0, $sformatf("READOUT_CTRL%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_READOUT_DATA), 32'h0, $sformatf("READOUT_DATA%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_CTRL_STATUS), 32'h0, $sformatf("CTRL_STATUS%0d", n));
    reg_expect(path, c, ctrl_word(n, CREG_REPAIR_STATUS), 32'h0, $sformatf("REPAIR_STATUS%0d", n));
  end
endtask

// CFG.REPAIR exists on clusters of a shape with spares
function automatic [31:0] cfg_mask(input integer c);
  cfg_mask = wm_shape_repairable(wm_cl_shape(CL_SHAPE, c)) ? 32'h1_FFFF : 32'hFFFF;
endfunction

// CFG of an R32 controller resets to ROM read, ALGO 4 in the specification's table
function automatic [31:0] cfg_reset(input integer c);
  cfg_reset = rom_cluster(c) ? 32'h0000_0004 : 32'h0;
endfunction

task automatic test_reg_apb();
  logic [31:0] data;
  bit error;
  integer i;
  logic [3:0] strobes[0:4];

  test_reg_map(PATH_APB, 0);

  // Strobes other than all ones refuse a write
  note("APB write strobes");
  strobes[0] = 4'h0;
  strobes[1] = 4'h1;
  strobes[2] = 4'h7;
  strobes[3] = 4'hE;
  strobes[4] = 4'hB;
  for (i = 0; i < 5; i = i + 1) begin
    apb_access(1'b1, {REG_BUDGET, 2'b00}, 32'h0000_0155, strobes[i], data, error);
    if (!error) fail($sformatf("APB write with pstrb %h without PSLVERR", strobes[i]));
    reg_expect(PATH_APB, 0, REG_BUDGET, BUDGET_RESET, "BUDGET after a write with partial strobes");
  end

  // pprot is ignored
  note("APB pprot ignored");
  pprot = 3'b111;
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h0000_0123, 1'b0, "BUDGET with pprot 7");
  reg_expect(PATH_APB, 0, REG_BUDGET, 32'h0000_0123, "BUDGET with pprot 7");
  pprot = 3'b000;

  // One wait state on every transfer
  note("APB wait states");
  for (i = 0; i < 4; i = i + 1) begin
    apb_read({REG_ID, 2'b00}, data, error);
    check_eq("APB wait states of a read", apb_waits, 1);
    apb_write({REG_BUDGET, 2'b00}, i, error);
    check_eq("APB wait states of a write", apb_waits, 1);
  end
endtask

task automatic test_reg_wdr(input integer path);
  integer c;
  for (c = 0; c < NC; c = c + 1) begin
    test_reg_map(path, c);
    if (path == PATH_TAP) tap_reset();
    else begin
      logic [WIR_W-1:0] captured;
      wsp_wir(c, WIR_BYPASS, captured);
    end
  end
endtask

// Writes during a run, interrupt status

task automatic test_reg_run();
  logic [31:0] data;
  logic [255:0] results;
  bit error;
  integer c;
  integer g;

  // Start a run on the first memory, which takes longest
  note("run on memory 0");
  run_start(64'h1, ALGO_MATS_PLUS, 1'b0);
  reg_read(PATH_APB, 0, REG_RESULT0, data);
  if (data[3:0] != RES_QUEUED && data[3:0] != RES_TESTING)
    fail($sformatf("RESULT of memory 0 during its run %0d, expected QUEUED or TESTING", data[3:0]));

  // Protected writes through APB and through the TAP
  note("protected writes during the run");
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h5, 1'b1, "BUDGET during a run");
  reg_write(PATH_APB, 0, REG_RUN_SEL0, 32'h2, 1'b1, "RUN_SEL0 during a run");
  reg_write(PATH_APB, 0, REG_WEIGHT0, 32'h0, 1'b1, "WEIGHT0 during a run");
  reg_write(PATH_APB, 0, ctrl_word(0, CREG_CFG), 32'h1, 1'b1, "CFG of the busy controller");
  reg_write(PATH_APB, 0, ctrl_word(0, CREG_PAUSE), 32'h7, 1'b1, "PAUSE of the busy controller");
  reg_write(PATH_APB, 0, REG_RUN_CTRL, 32'h1, 1'b1, "START during a run");
  reg_expect(PATH_APB, 0, REG_RUN_ERR, RUN_ERR_ACTIVE, "RUN_ERR after a start during a run");
  reg_write(PATH_APB, 0, REG_PROG0, 32'h12345, 1'b0, "PROG0 while no run uses the store");
  reg_expect(PATH_APB, 0, REG_PROG0, 32'h12345, "PROG0");
  tap_regacc_select(0);
  reg_write(PATH_TAP, 0, REG_BUDGET, 32'h6, 1'b1, "BUDGET through the TAP during a run");
  reg_write(PATH_TAP, 0, ctrl_word(0, CREG_DIAG_START), 32'h3, 1'b1, "DIAG_START through the TAP during a run");
  reg_write(PATH_TAP, 0, REG_RUN_CTRL, 32'h1, 1'b1, "START through the TAP during a run");
  reg_expect(PATH_APB, 0, REG_BUDGET, BUDGET_RESET, "BUDGET after refused writes");
  reg_expect(PATH_APB, 0, REG_RUN_SEL0, 32'h1, "RUN_SEL0 after a refused write");
  reg_expect(PATH_APB, 0, REG_WEIGHT0, WEIGHT_RESET & weight_mask(0), "WEIGHT0 after a refused write");
  reg_expect(PATH_APB, 0, ctrl_word(0, CREG_CFG), ALGO_MATS_PLUS, "CFG0 after a refused write");
  reg_expect(PATH_APB, 0, ctrl_word(0, CREG_PAUSE), PAUSE_RESET, "PAUSE0 after a refused write");
  reg_expect(PATH_APB, 0, ctrl_word(0, CREG_DIAG_START), 32'h0, "DIAG_START0 after a refused write");
  if (NC > 1) begin
    reg_write(PATH_APB, 0, ctrl_word(1, CREG_PAUSE), 32'h9, 1'b0, "PAUSE of an idle controller");
    reg_expect(PATH_APB, 0, ctrl_word(1, CREG_PAUSE), 32'h9, "PAUSE1 written during a run");
  end
  tap_reset();

  // Wait for the end of the run
  note("wait for the run");
  run_wait("run on memory 0");
  read_results(results);
  check_eq("RESULT of memory 0", result_field(results, 0), RES_PASS);
  for (g = 1; g < NM; g = g + 1) check_eq($sformatf("RESULT of memory %0d", g), result_field(results, g), RES_NOT_RUN);
  reg_read(PATH_APB, 0, REG_STATUS, data);
  check_eq("STATUS.DONE[0]", data[STATUS_DONE_LSB], 1'b1);
  reg_read(PATH_APB, 0, REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.DONE[0]", data[IRQ_DONE_LSB], 1'b1);
  check_eq("IRQ_STATUS.FAIL", data[IRQ_FAIL_BIT], 1'b0);

  // irq follows IRQ_STATUS and IRQ_ENABLE, W1C clears only the written bits
  note("irq and W1C");
  clk_wait(2);
  check_eq("irq with IRQ_ENABLE 0", irq, 1'b0);
  reg_write(PATH_APB, 0, REG_IRQ_ENABLE, 32'h1, 1'b0, "IRQ_ENABLE");
  clk_wait(2);
  check_eq("irq with DONE[0] enabled", irq, 1'b1);
  reg_write(PATH_APB, 0, REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS with zeros");
  reg_read(PATH_APB, 0, REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.DONE[0] after writing 0", data[IRQ_DONE_LSB], 1'b1);
  reg_write(PATH_APB, 0, REG_IRQ_STATUS, 32'h3FE, 1'b0, "IRQ_STATUS without DONE[0]");
  reg_read(PATH_APB, 0, REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.DONE[0] after clearing other bits", data[IRQ_DONE_LSB], 1'b1);
  reg_write(PATH_APB, 0, REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS.DONE[0] W1C");
  reg_read(PATH_APB, 0, REG_IRQ_STATUS, data);
  check_eq("IRQ_STATUS.DONE[0] after W1C", data[IRQ_DONE_LSB], 1'b0);
  clk_wait(2);
  check_eq("irq after W1C", irq, 1'b0);

  // A later start is accepted and clears RUN_ERR
  note("start after the run");
  run_start(64'h0, ALGO_MATS_PLUS, 1'b0);
  run_wait("empty run");
  reg_expect(PATH_APB, 0, REG_RUN_ERR, 32'h0, "RUN_ERR after an accepted start");
endtask

// APB and WDR writing one register in one cycle

task automatic test_reg_collide();
  localparam integer SWEEP = 24;
  localparam integer WATCH = 80;
  logic [31:0] wdr_value;
  logic [31:0] apb_value;
  logic [31:0] data;
  logic [WDR_REG_W-1:0] captured;
  bit error;
  integer offset;
  integer rise;
  integer fall;
  integer baseline;
  integer delayed;
  integer last_wdr_final;
  integer first_apb_final;
  integer final_apb[0:SWEEP-1];
  integer rises[0:SWEEP-1];
  integer i;
  integer last;

  // Set IRQ_STATUS.DONE of the last SRAM controller with a short run
  note("run to set an IRQ_STATUS bit");
  last = last_sram_cluster();
  run_start(64'h1 << wm_cl_first(CL_MEMS, last), ALGO_MATS_PLUS, 1'b0);
  run_wait("setup run");
  reg_read(PATH_APB, 0, REG_IRQ_STATUS, data);
  if (!data[last]) fail("IRQ_STATUS.DONE of the last SRAM controller not set after its run");

  // The WDR write enables that bit (irq high), the APB write enables only ABORT (irq low)
  wdr_value = 32'h1 << last;
  apb_value = 32'h1 << IRQ_ABORT_BIT;
  wsp_regacc_select(0);

  for (offset = -1; offset < SWEEP; offset = offset + 1) begin
    reg_write(PATH_APB, 0, REG_IRQ_ENABLE, 32'h0, 1'b0, "IRQ_ENABLE clear");
    clk_wait(2);
    rise = -1;
    fall = -1;
    fork
      wdr_scan(PATH_WSP, 0, wdr_request(1'b1, REG_IRQ_ENABLE, wdr_value), 1'b1, captured);
      begin
        @(posedge tck iff wsp_updatewr[0] === 1'b1);
        fork
          if (offset >= 0) begin
            repeat (offset) @(negedge clk);
            apb_write({REG_IRQ_ENABLE, 2'b00}, apb_value, error);
            if (error) fail("APB write of IRQ_ENABLE refused");
          end
          begin : watch
            integer n;
            for (n = 0; n < WATCH; n = n + 1) begin
              @(posedge clk);
              #1;
              if (irq === 1'b1 && rise < 0) rise = n;
              if (irq === 1'b0 && rise >= 0 && fall < 0) fall = n;
            end
          end
        join
      end
    join
    wsp_idle(0, WDR_IDLE);
    wdr_scan(PATH_WSP, 0, wdr_request(1'b0, REG_ID, 0), 1'b0, captured);
    if (!captured[WDR_CAPTURED_BIT] || captured[WDR_ERROR_BIT])
      fail($sformatf("offset %0d: WDR write result captured %0b error %0b", offset, captured[WDR_CAPTURED_BIT],
                     captured[WDR_ERROR_BIT]));
    reg_read(PATH_APB, 0, REG_IRQ_ENABLE, data);
    note($sformatf("APB offset %0d: irq rise %0d fall %0d, IRQ_ENABLE 0x%0h", offset, rise, fall, data));

    if (rise < 0) fail($sformatf("offset %0d: the WDR write never took effect", offset));
    if (offset < 0) baseline = rise;
    else begin
      rises[offset] = rise;
      if (data == apb_value) final_apb[offset] = 1;
      else if (data == wdr_value) final_apb[offset] = 0;
      else begin
        final_apb[offset] = -1;
        fail($sformatf("offset %0d: IRQ_ENABLE 0x%0h is neither written value", offset, data));
      end
      if ((final_apb[offset] == 1) != (fall >= 0))
        fail($sformatf("offset %0d: irq fall %0d disagrees with the final value 0x%0h", offset, fall, data));
    end
  end

  // The final value turns from the WDR's to the APB's once, and the APB
  // delays the WDR by a cycle only when it goes first
  delayed = 0;
  first_apb_final = -1;
  for (i = 0; i < SWEEP; i = i + 1) begin
    if (final_apb[i] == 1 && first_apb_final < 0) first_apb_final = i;
    if (final_apb[i] == 0 && first_apb_final >= 0)
      fail($sformatf("offset %0d: WDR value remains after an earlier offset left the APB value", i));
    if (rises[i] != baseline) begin
      delayed = delayed + 1;
      if (final_apb[i] != 0)
        fail($sformatf("offset %0d: WDR write delayed by the APB write, yet the APB value remains", i));
      if (rises[i] != baseline + 1)
        fail($sformatf("offset %0d: WDR write took effect at %0d, baseline %0d", i, rises[i], baseline));
    end
  end
  if (first_apb_final < 0) fail("no offset left the APB value; sweep too short");
  if (first_apb_final == 0) fail("APB value remains at the first offset; sweep starts too late");
  if (delayed == 0) fail("no offset delayed the WDR write: APB and WDR never met in one cycle with the APB first");
  note($sformatf("baseline %0d, %0d delayed offsets, APB value from offset %0d", baseline, delayed, first_apb_final));
endtask

// Resets during accesses and runs

// Write BUDGET through a WDR path, assert one reset shortly after the update
task automatic reset_during_access(input string kind, input integer path, input integer c);
  logic [WDR_REG_W-1:0] captured;
  logic [31:0] data;
  bit error;

  note($sformatf("%s during a %s WDR write of cluster %0d", kind, path_name(path), c));
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h0A0, 1'b0, "BUDGET before the reset");
  if (path == PATH_TAP) tap_regacc_select(c);
  else wsp_regacc_select(c);
  wdr_scan(path, c, wdr_request(1'b1, REG_BUDGET, 32'h0B1), 1'b1, captured);
  if (!captured[WDR_CAPTURED_BIT]) fail("request scan before the reset not captured");

  // Assert the reset, then access in the first cycle after it
  case (kind)
    "trst_n": begin
      trst_n = 1'b0;
      tck_wait(2);
      @(negedge tck);
      trst_n = 1'b1;
    end
    "wrstn": begin
      wsp_wrstn[c] = 1'b0;
      tck_wait(2);
      @(negedge tck);
      wsp_wrstn[c] = 1'b1;
    end
    default: begin
      @(negedge clk);
      rst_n = 1'b0;
      clk_wait(6);
      @(negedge clk);
      rst_n = 1'b1;
      apb_access(1'b1, {REG_BUDGET, 2'b00}, 32'h0C2, 4'hF, data, error);
      if (error) fail("APB write in the first cycle after rst_n refused");
`ifndef WM_LEAN
      wait_repair_ready(5000);
`else
      wait_core_ready();
`endif
    end
  endcase

  // Access through a WSP right after a tck-side reset; meanwhile APB sees the
  // interrupted write performed once or not at all
  if (kind != "rst_n") begin
    fork
      begin
        wsp_regacc_select(c);
        wdr_access(PATH_WSP, c, 1'b1, REG_BUDGET, 32'h0C2, data, error);
        if (error) fail($sformatf("WSP write after %s answered with ERROR", kind));
      end
      begin
        logic [31:0] budget;
        string outcome;
        reg_read(PATH_APB, 0, REG_BUDGET, budget);
        outcome = budget == 32'h0B1 ? "performed" : "dropped";
        if (budget != 32'h0A0 && budget != 32'h0B1) fail($sformatf("BUDGET 0x%0h after %s", budget, kind));
        else note($sformatf("interrupted write %s", outcome));
      end
    join
  end else begin
    wdr_access(path, c, 1'b0, REG_ID, 32'd0, data, error);
    if (error) fail("first WDR access after rst_n answered with ERROR");
    check_eq("ID after rst_n", data, REG_ID_VALUE);
  end

  // No late or repeated access of the interrupted write
  tck_wait(40);
  reg_expect(PATH_APB, 0, REG_BUDGET, 32'h0C2, $sformatf("BUDGET after %s", kind));
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h0D3, 1'b0, "BUDGET");
  tck_wait(40);
  reg_expect(PATH_APB, 0, REG_BUDGET, 32'h0D3, $sformatf("BUDGET later after %s", kind));
  if (path == PATH_TAP) tap_reset();
  else wsp_reset(c);
endtask

// Assert one reset during a run on memory 0
task automatic reset_during_run(input string kind);
  logic [31:0] data;
  logic [255:0] results;
  logic [WIR_W-1:0] captured;
  integer g;

  note($sformatf("%s during a run", kind));
  run_start(64'h1, ALGO_MATS_PLUS, 1'b0);
  clk_wait(500);
  if (test_active[0] !== 1'b1) fail("memory 0 not under test during its run");

  // Hold cluster 1 with SAFE so that the reset ends the hold
  if (NC > 1) begin
    wsp_wir(1, WIR_SAFE, captured);
    clk_wait(5);
    if (!cluster_active(1)) fail("cluster 1 not held under SAFE");
  end

  case (kind)
    "trst_n": begin
      tap_reset();
    end
    "wrstn": begin
      if (NC > 1) wsp_reset(1);
      wsp_reset(0);
    end
    default: begin
      @(negedge clk);
      rst_n = 1'b0;
      clk_wait(3);
      if (test_active !== '0) fail("test_active high during rst_n");
      if (pready !== 1'b0) fail("pready high during rst_n");
      if (func_rst_n !== 1'b0) fail("func_rst_n high during rst_n");
      @(negedge clk);
      rst_n = 1'b1;
      wait_core_ready();
    end
  endcase

  if (kind == "rst_n") begin
    // Runs are lost
    reg_expect(PATH_APB, 0, REG_STATUS, 32'h100, "STATUS after rst_n during a run");
    read_results(results);
    for (g = 0; g < NM; g = g + 1) check_eq($sformatf("RESULT of memory %0d after rst_n", g), result_field(results, g), RES_NOT_RUN);
    clk_wait(100);
    if (test_active[0] !== 1'b0) fail("memory 0 under test after rst_n during its run");

    // The wrapper of cluster 1 still holds SAFE, which isolates its memories again
    if (NC > 1) begin
      if (!cluster_active(1)) fail("cluster 1 not isolated after rst_n although its wrapper holds SAFE");
      wsp_wir(1, WIR_BYPASS, captured);
      clk_wait(5);
      if (!cluster_free(1)) fail("cluster 1 isolated after BYPASS");
    end
  end else begin
    // The run goes on, the hold ends
    clk_wait(5);
    if (NC > 1 && !cluster_free(1)) fail($sformatf("cluster 1 still held after %s", kind));
    run_wait($sformatf("run across %s", kind));
    read_results(results);
    check_eq($sformatf("RESULT of memory 0 after %s", kind), result_field(results, 0), RES_PASS);
    reg_read(PATH_APB, 0, REG_STATUS, data);
    check_eq("STATUS.DONE[0]", data[STATUS_DONE_LSB], 1'b1);
  end
endtask

// APB transfer across rst_n: it waits and completes once the core is out of reset
task automatic apb_across_rst();
  logic [31:0] data;
  bit error;
  integer hold;

  note("APB write in its access phase across rst_n");
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h011, 1'b0, "BUDGET");
  fork
    apb_access(1'b1, {REG_BUDGET, 2'b00}, 32'h022, 4'hF, data, error);
    begin
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      clk_wait(8);
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  if (apb_waits < 8) fail($sformatf("APB transfer completed after %0d wait cycles across rst_n", apb_waits));
  if (error) fail("APB write across rst_n answered with PSLVERR");
  reg_expect(PATH_APB, 0, REG_BUDGET, 32'h022, "BUDGET written across rst_n");
endtask

task automatic test_reset_trst();
  integer c;
  for (c = 0; c < NC; c = c + 1) begin
    reset_during_access("trst_n", PATH_TAP, c);
    reset_during_access("trst_n", PATH_WSP, c);
  end
  reset_during_run("trst_n");
endtask

task automatic test_reset_wrstn();
  integer c;
  for (c = 0; c < NC; c = c + 1) reset_during_access("wrstn", PATH_WSP, c);
  reset_during_run("wrstn");
endtask

task automatic test_reset_core();
  integer c;
  apb_across_rst();
  for (c = 0; c < NC; c = c + 1) begin
    reset_during_access("rst_n", PATH_TAP, c);
    reset_during_access("rst_n", PATH_WSP, c);
  end
  reset_during_run("rst_n");
endtask

// Short rst_n pulse between tck edges, and rst_n while tck is stopped
task automatic rst_pulse_pending(input integer path, input bit stop_tck);
  logic [WDR_REG_W-1:0] captured;
  logic [31:0] data;
  bit error;
  integer tries;

  note($sformatf("rst_n %s while a %s WDR write is pending", stop_tck ? "with tck stopped" : "pulse between tck edges",
                 path_name(path)));
  reg_write(PATH_APB, 0, REG_BUDGET, 32'h0E4, 1'b0, "BUDGET");
  if (path == PATH_TAP) tap_regacc_select(0);
  else wsp_regacc_select(0);
  wdr_scan(path, 0, wdr_request(1'b1, REG_BUDGET, 32'h0F5), 1'b1, captured);

  // Pulse rst_n inside the next tck period, or while tck stands still
  if (stop_tck) tck_run = 1'b0;
  @(negedge clk);
  rst_n = 1'b0;
  clk_wait(stop_tck ? 40 : 2);
  @(negedge clk);
  rst_n = 1'b1;
  if (stop_tck) begin
    clk_wait(40);
    tck_run = 1'b1;
  end

  // The access ends with ERROR
  tries = 0;
  captured = '0;
  while (!captured[WDR_CAPTURED_BIT] && tries < WDR_TRIES) begin
    wdr_idle(path, 0, WDR_IDLE);
    wdr_scan(path, 0, wdr_request(1'b0, REG_ID, 0), path == PATH_TAP, captured);
    tries = tries + 1;
  end
  if (!captured[WDR_CAPTURED_BIT]) fail("pending access never ended after rst_n");
  else if (!captured[WDR_ERROR_BIT]) fail("pending access across rst_n ended without ERROR");
  if (path == PATH_TAP) jtag_idle(WDR_IDLE);

  // The core comes back without a late write
  wait_core_ready();
  wdr_access(path, 0, 1'b0, REG_BUDGET, 32'd0, data, error);
  if (error) fail("WDR access after the rst_n pulse answered with ERROR");
  check_eq("BUDGET after the pulse", data, BUDGET_RESET);
  tck_wait(20);
  reg_expect(PATH_APB, 0, REG_BUDGET, BUDGET_RESET, "BUDGET later after the pulse");
  if (path == PATH_TAP) tap_reset();
  else wsp_reset(0);
endtask

task automatic test_reset_pulse();
  rst_pulse_pending(PATH_TAP, 1'b0);
  rst_pulse_pending(PATH_WSP, 1'b0);
  rst_pulse_pending(PATH_TAP, 1'b1);
  rst_pulse_pending(PATH_WSP, 1'b1);
endtask

// tck stopped in mid-shift while a run goes on

task automatic test_tck_stop_run();
  logic [TAP_IR_W-1:0] ir;
  logic [JTAG_MAX-1:0] out;
  logic [JTAG_MAX-1:0] pattern;
  logic [255:0] results;
  logic [31:0] data;
  logic [MAX_CLUSTERS-1:0] captured_segsel;
  logic [MAX_CLUSTERS*WIR_W-1:0] wir;
  bit error;
  integer len;

  // IDCODE shift stopped for the whole run
  note("run on memory 0 with an IDCODE shift stopped halfway");
  jtag_ir(TAP_IR_IDCODE, ir);
  run_start(64'h1, ALGO_MATS_PLUS, 1'b0);
  fork
    jtag_dr(32, '0, out);
    begin
      tck_wait(12);
      tck_run = 1'b0;
      run_wait("run with tck stopped");
      read_results(results);
      check_eq("RESULT of memory 0 with tck stopped", result_field(results, 0), RES_PASS);
      tck_run = 1'b1;
    end
  join
  check_eq("IDCODE across the stop", out[31:0], IDCODE);

  // WBR shift of cluster 0 through the TAP stopped during a second run
  len = wbr_length(0);
  note($sformatf("run with a %0d-bit WBR shift stopped halfway", len));
  tap_segsel(1, captured_segsel);
  wir = '0;
  wir[WIR_W-1:0] = WIR_PRELOAD;
  tap_wir(1, wir, wir);
  jtag_ir(TAP_IR_WDR, ir);
  wbr_pattern(0, 5, pattern);
  jtag_dr(len, pattern, out);
  run_start(64'h1, ALGO_MATS_PLUS, 1'b0);
  fork
    jtag_dr(len, '0, out);
    begin
      tck_wait(len / 2 + 3);
      tck_run = 1'b0;
      run_wait("second run with tck stopped");
      read_results(results);
      check_eq("RESULT of memory 0 in the second run", result_field(results, 0), RES_PASS);
      tck_run = 1'b1;
    end
  join
  check_eq("WBR across the stop", out & ((JTAG_MAX'(1) << len) - 1), pattern);
  tap_reset();
endtask

// Scheduler with random weights and budgets

task automatic test_sched_random();
  localparam integer ROUNDS = 6;
  logic [4*64-1:0] weights;
  logic [63:0] select;
  logic [255:0] results;
  logic [31:0] word;
  integer budget;
  integer round;
  integer g;
  integer n;
  integer j;
  integer expected;

  for (round = 0; round < ROUNDS; round = round + 1) begin
    // Draw weights, a budget and a selection
    weights = '0;
    select = '0;
    for (g = 0; g < NM; g = g + 1) begin
      weights[4*g+:4] = $urandom_range(15, 0);
      select[g] = $urandom_range(99, 0) < 60;
    end
    budget = $urandom_range(40, 4);
    note($sformatf("round %0d: budget %0d, %0d memories selected", round, budget, $countones(select)));
    for (n = 0; n < NUM_WEIGHT_REGS; n = n + 1)
      if (8 * n < NM) reg_write(PATH_APB, 0, REG_WEIGHT0 + n, weights[32*n+:32], 1'b0, "WEIGHT");
    reg_write(PATH_APB, 0, REG_BUDGET, budget, 1'b0, "BUDGET");

    // Run with the budget checker on
    u_checks.budget_check_start(budget, weights);
    run_start_shapes(select, ALGO_MATS_PLUS, 1'b0);
    run_wait($sformatf("round %0d", round));
    u_checks.budget_check_stop();
    note($sformatf("round %0d: peak weight under test %0d", round, u_checks.peak_weight));

    // Heavier than the budget: NOT_RUN; other selected: PASS
    read_results(results);
    for (g = 0; g < NM; g = g + 1) begin
      expected = !select[g] || weights[4*g+:4] > budget ? RES_NOT_RUN : RES_PASS;
      check_eq($sformatf("round %0d RESULT of memory %0d (weight %0d, selected %0b)", round, g, weights[4*g+:4], select[g]),
               result_field(results, g), expected);
    end
  end
endtask

// OpenOCD over remote_bitbang

import "DPI-C" function int rbb_listen(input int port);
import "DPI-C" function int rbb_accept();
import "DPI-C" function int rbb_command(input int tdo_value, output int pins);
import "DPI-C" function void rbb_close();

// Serve OpenOCD until it quits; its script checks the scans. Each pin write
// takes half a tck period so that clk runs at its ratio to tck.
task automatic test_openocd();
  integer port;
  integer kind;
  integer pins;
  integer commands;
  integer reads;

  if (!$value$plusargs("RBB_PORT=%d", port)) port = 0;
  port = rbb_listen(port);
  if (port < 0) begin
    fail("cannot listen for OpenOCD");
    return;
  end
  $display("RBB_PORT %0d", port);
  $fflush();
  if (rbb_accept() != 0) begin
    fail("OpenOCD did not connect");
    rbb_close();
    return;
  end
  note("OpenOCD connected");

  openocd_tck = 1'b0;
  openocd_mode = 1'b1;
  commands = 0;
  reads = 0;
  kind = 0;
  while (kind != 4 && kind >= 0) begin
    kind = rbb_command(tdo, pins);
    commands = commands + 1;
    case (kind)
      0: begin
        tms = pins[1];
        tdi = pins[0];
        openocd_tck = pins[2];
        #(TCK_HALF);
      end
      1: reads = reads + 1;
      2: begin
        trst_n = !pins[1];
        #(TCK_HALF);
      end
      default: ;
    endcase
  end
  rbb_close();
  openocd_mode = 1'b0;
  if (kind < 0) fail("OpenOCD connection timed out or failed");
  note($sformatf("OpenOCD session ended after %0d commands, %0d TDO reads", commands, reads));
  if (reads == 0) fail("OpenOCD read no TDO bit");
endtask

// Macro models against the model's memory vectors

function automatic longint unsigned vec_now(input integer shape);
  case (shape)
    SHAPE_S72: vec_now = u_vec72.now;
    SHAPE_T128: vec_now = u_vec128.u_array.now;
    default: vec_now = u_vec32.now;
  endcase
endfunction

function automatic [MAX_DW-1:0] vec_dout(input integer shape);
  case (shape)
    SHAPE_S72: vec_dout = {{(MAX_DW - S72_DW) {1'b0}}, vec_dout72};
    SHAPE_T128: vec_dout = vec_dout128;
    default: vec_dout = {{(MAX_DW - S32_DW) {1'b0}}, vec_dout32};
  endcase
endfunction

task automatic test_sram_vectors();
  integer fd;
  integer n;
  integer shape;
  integer groups;
  integer ops;
  integer index;
  integer address;
  integer bit_index;
  integer value;
  integer trigger;
  integer other_address;
  integer other_bit;
  integer cycles;
  longint unsigned start;
  logic [MAX_DW-1:0] data;
  bit added;
  string line;
  string record;
  string kind;

  fd = $fopen("dv/tests/cases/memory_vectors.txt", "r");
  if (fd == 0) begin
    fail("cannot open dv/tests/cases/memory_vectors.txt");
    return;
  end
  groups = 0;
  ops = 0;
  shape = 0;
  start = 0;
  while ($fgets(line, fd) > 0) begin
    record = "";
    n = $sscanf(line, "%s", record);
    case (record)
      "mem": begin
        n = $sscanf(line, "mem %d", shape);
        @(negedge clk);
        case (shape)
          SHAPE_S72: begin
            u_vec72.fault_count = 0;
            u_vec72.clear_storage();
          end
          SHAPE_T128: begin
            u_vec128.u_array.fault_count = 0;
            u_vec128.clear_storage();
          end
          default: begin
            u_vec32.fault_count = 0;
            u_vec32.clear_storage();
          end
        endcase
        start = vec_now(shape);
        groups = groups + 1;
        if (groups % 10 == 0) note($sformatf("%0d groups, %0d operations", groups, ops));
      end
      "fault": begin
        n = $sscanf(line, "fault %d %s %h %d %d %d %h %d %d", index, kind, address, bit_index, value, trigger,
                    other_address, other_bit, cycles);
        case (shape)
          SHAPE_S72: begin
            added = u_vec72.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
            u_vec72.apply_stuck();
          end
          SHAPE_T128: begin
            added = u_vec128.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
            u_vec128.apply_stuck();
          end
          default: begin
            added = u_vec32.add_fault(kind, address, bit_index, value, trigger, other_address, other_bit, cycles);
            u_vec32.apply_stuck();
          end
        endcase
        if (n != 9 || !added) fail($sformatf("fault line not taken: %s", line));
      end
      "W", "R": begin
        n = $sscanf(line, "%s %h %h %d", record, address, data, cycles);

        // Drive the access so that the model sees it at its cycle
        if (vec_now(shape) > start + cycles) fail($sformatf("vector behind its cycle: %s", line));
        while (vec_now(shape) < start + cycles) @(negedge clk);
        vec_me[shape] = 1'b1;
        vec_we[shape] = record == "W";
        vec_addr = address;
        vec_din = data;
        @(negedge clk);
        vec_me[shape] = 1'b0;
        vec_we[shape] = 1'b0;
        if (record == "R" && vec_dout(shape) !== data)
          fail($sformatf("shape %0d group %0d: read of 0x%0h at cycle %0d: expected 0x%0h, seen 0x%0h", shape, groups,
                         address, cycles, data, vec_dout(shape)));
        ops = ops + 1;
      end
      default: ;
    endcase
  end
  $fclose(fd);
  note($sformatf("%0d groups, %0d operations checked", groups, ops));
  if (ops == 0) fail("no memory vectors found");
endtask

// Dispatcher. Each test runs in a process of its own, which keeps the
// generated code of one test apart from the others. The processes wait on
// access_start itself rather than on a comparison, so they share one trigger.

integer access_start = -1;
bit access_done = 1'b0;

initial begin
  while (access_start != 0) @(access_start);
  test_tap_idcode();
  access_done = 1'b1;
end

initial begin
  while (access_start != 1) @(access_start);
  test_tap_bypass();
  access_done = 1'b1;
end

initial begin
  while (access_start != 2) @(access_start);
  test_tap_segsel();
  access_done = 1'b1;
end

initial begin
  while (access_start != 3) @(access_start);
  test_wrapper_access();
  access_done = 1'b1;
end

initial begin
  while (access_start != 4) @(access_start);
  test_wrapper_hold();
  access_done = 1'b1;
end

initial begin
  while (access_start != 5) @(access_start);
  test_reg_apb();
  access_done = 1'b1;
end

initial begin
  while (access_start != 6) @(access_start);
  test_reg_wdr(PATH_TAP);
  access_done = 1'b1;
end

initial begin
  while (access_start != 7) @(access_start);
  test_reg_wdr(PATH_WSP);
  access_done = 1'b1;
end

initial begin
  while (access_start != 8) @(access_start);
  test_reg_run();
  access_done = 1'b1;
end

initial begin
  while (access_start != 9) @(access_start);
  test_reg_collide();
  access_done = 1'b1;
end

initial begin
  while (access_start != 10) @(access_start);
  test_reset_trst();
  access_done = 1'b1;
end

initial begin
  while (access_start != 11) @(access_start);
  test_reset_wrstn();
  access_done = 1'b1;
end

initial begin
  while (access_start != 12) @(access_start);
  test_reset_core();
  access_done = 1'b1;
end

initial begin
  while (access_start != 13) @(access_start);
  test_reset_pulse();
  access_done = 1'b1;
end

initial begin
  while (access_start != 14) @(access_start);
  test_tck_stop_run();
  access_done = 1'b1;
end

initial begin
  while (access_start != 15) @(access_start);
  test_sched_random();
  access_done = 1'b1;
end

initial begin
  while (access_start != 16) @(access_start);
  test_openocd();
  access_done = 1'b1;
end

initial begin
  while (access_start != 17) @(access_start);
  test_sram_vectors();
  access_done = 1'b1;
end

// A shift-and-update scan of an external WSP that meets a pending access is
// refused, and the next two captures show REFUSED set, then clear
task automatic test_wdr_refused_update();
  logic [WSP_MAX-1:0] out;
  logic [31:0] data;
  bit error;
  integer c;
  c = NC - 1;
  wsp_regacc_select(c);
  wdr_access(PATH_WSP, c, 1'b0, REG_ID, 32'd0, data, error);
  check_eq("ID through the WSP", data, REG_ID_VALUE);
  wsp_idle(c, WDR_IDLE);

  // Issue a write, then shift and update a second write at once
  note("BUDGET write issued, then a shift-and-update scan while it is pending");
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b1, REG_BUDGET, 32'h155)}, out, 1'b1, 1'b1);
  check_eq("CAPTURED of the issuing scan", out[WDR_CAPTURED_BIT], 1'b1);
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b1, REG_BUDGET, 32'h2AA)}, out, 1'b0, 1'b1);
  wsp_idle(c, 4 * WDR_IDLE);

  // The first capture shows the refusal and issues a read of BUDGET
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b0, REG_BUDGET, 32'd0)}, out, 1'b1, 1'b1);
  note($sformatf("first capture after the refused scan 0x%011h", out[WDR_REG_W-1:0]));
  check_eq("CAPTURED after the refused scan", out[WDR_CAPTURED_BIT], 1'b1);
  check_eq("REFUSED after the refused scan", out[WDR_REFUSED_POS], 1'b1);
  check_eq("ERROR of the issued write", out[WDR_ERROR_BIT], 1'b0);
  check_eq("read data after a write", out[WDR_DATA_LSB+:32], 32'd0);
  wsp_idle(c, 4 * WDR_IDLE);

  // The next capture has REFUSED clear and the value of the issued write only
  wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, wdr_request(1'b0, REG_ID, 32'd0)}, out, 1'b1, 1'b0);
  note($sformatf("second capture 0x%011h", out[WDR_REG_W-1:0]));
  check_eq("CAPTURED of the second capture", out[WDR_CAPTURED_BIT], 1'b1);
  check_eq("REFUSED of the second capture", out[WDR_REFUSED_POS], 1'b0);
  check_eq("BUDGET read back through the WSP", out[WDR_DATA_LSB+:32], 32'h155);
  apb_read({REG_BUDGET, 2'b00}, data, error);
  check_eq("BUDGET through APB", data, 32'h155);
endtask

initial begin
  while (access_start != 18) @(access_start);
  test_wdr_refused_update();
  access_done = 1'b1;
end

task automatic run_access_test(input string name, output bit found);
  integer index;
  bist_defaults();
  case (name)
    "tap_idcode": index = 0;
    "tap_bypass": index = 1;
    "tap_segsel": index = 2;
    "wrapper_access": index = 3;
    "wrapper_hold": index = 4;
    "reg_apb": index = 5;
    "reg_wdr_tap": index = 6;
    "reg_wdr_wsp": index = 7;
    "reg_run": index = 8;
    "reg_collide": index = 9;
    "reset_trst": index = 10;
    "reset_wrstn": index = 11;
    "reset_core": index = 12;
    "reset_pulse": index = 13;
    "tck_stop_run": index = 14;
    "sched_random": index = 15;
    "openocd": index = 16;
    "sram_vectors": index = 17;
    "wdr_refused": index = 18;
    default: index = -1;
  endcase
  found = index >= 0;
  if (found) begin
    access_start = index;
    wait (access_done);
  end
endtask
