// Transparent collar unit testbench

// One spine of one SRAM shape with two collars built for the in-field test. Memory 0 sits
// two stages down the spine and memory 1 one stage, so both return lines are checked at the
// cluster's fixed return latency from both depths.
module tb_infield_lane #(
    parameter int    SHAPE = 0,
    parameter string NAME  = "S72"
) (
    input  logic clk,
    output logic done
);

  localparam int AW = SHAPE == 0 ? 11 : SHAPE == 1 ? 9 : 8;
  localparam int DW = SHAPE == 0 ? 72 : SHAPE == 1 ? 128 : 32;
  localparam int FDW = SHAPE == 0 ? 64 : DW;
  localparam int WORDS = 1 << AW;
  localparam int NMEM = 2;
  localparam int WORD_W = 4 + AW;
  localparam logic [31:0] STAGES = 32'h1;
  localparam int RETURN_LATENCY = 2 + 3;
  localparam int CODEWORD_ADDRESSES = 16;
  localparam int RANDOM_ITEMS = 3000;

  localparam logic [1:0] OP_IDLE = 2'd0;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] CMD_RELEASE_ALL = 3'd2;
  localparam logic [2:0] CMD_TRANSPARENT = 3'd4;

  localparam int HOLD_NONE = 0;
  localparam int HOLD_SAFE = 1;
  localparam int HOLD_CLAMP = 2;
  localparam int HOLD_INTEST = 3;

  typedef struct packed {
    logic [1:0]    op;
    logic [2:0]    cmd;
    logic [3:0]    index;
    logic [AW-1:0] addr;
  } op_t;

  typedef struct packed {
    logic parity;
    logic bit0;
  } ret_t;

  // Spine and collars
  logic                   rst_n = 1'b1;
  logic [            1:0] sp_op;
  logic [         AW-1:0] sp_addr;
  logic                   sp_x;
  logic                   sp_y;
  logic [NMEM*WORD_W-1:0] tap_word;
  logic [NMEM*(AW+2)-1:0] held_word;
  logic [       NMEM-1:0] col_fail;
  logic [       NMEM-1:0] col_bit0;
  logic [       NMEM-1:0] ret_fail;
  logic [       NMEM-1:0] ret_bit0;
  logic [         DW-1:0] iosel = '1;
  logic [         DW-1:0] iosel_n = '0;
  logic                   hold_safe;
  logic                   hold_clamp;
  logic                   hold_intest;
  logic [       NMEM-1:0] keep_iso;
  logic [       NMEM-1:0] test_active;

  // Functional and macro ports per memory
  logic [       NMEM-1:0] f_rd;
  logic [       NMEM-1:0] f_wr;
  logic [         AW-1:0] f_addr           [NMEM];
  logic [        FDW-1:0] f_wdata          [NMEM];
  logic [        FDW-1:0] f_rdata          [NMEM];
  logic [            1:0] f_flags          [NMEM];
  logic [       NMEM-1:0] m_rd;
  logic [       NMEM-1:0] m_wr;
  logic [       NMEM-1:0] m_cken_ok;
  logic [         AW-1:0] m_raddr          [NMEM];
  logic [         AW-1:0] m_waddr          [NMEM];
  logic [         DW-1:0] m_din            [NMEM];
  logic [         DW-1:0] m_dout           [NMEM];

  // Macro contents and the testbench's own model
  logic [         DW-1:0] mem              [NMEM]         [WORDS];
  logic [         DW-1:0] shadow           [NMEM]         [WORDS];
  logic [         DW-1:0] original         [NMEM]         [WORDS];
  logic [         DW-1:0] model_dout       [NMEM];
  logic [            7:0] hsiao_column     [         64];
  op_t                    issue_log        [       int];
  ret_t                   ret_expect       [NMEM]         [int];
  logic [       NMEM-1:0] en_model;
  logic [       NMEM-1:0] transparent_model;
  logic [       NMEM-1:0] prev_active;
  int                     cycle;
  int                     hold_next;
  int                     hold_left;
  logic                   random_holds;
  logic [       NMEM-1:0] keep_next;
  int                     functional_read_percent;

  // Counters
  int                     errors = 0;
  int                     checks = 0;
  int                     reads_checked    [NMEM];
  int                     writes_checked   [NMEM];
  int                     dropped_reads    [NMEM];
  int                     dropped_writes   [NMEM];
  int                     split_pairs      [NMEM];
  int                     keep_only_cycles [NMEM];
  int                     keep_hold_cycles [NMEM];
  int                     functional_checks[NMEM];
  logic                   last_read_dropped[NMEM];

  wm_spine #(
      .NMEM   (NMEM),
      .AW     (AW),
      .STAGES (STAGES),
      .INFIELD(1)
  ) u_spine (
      .clk      (clk),
      .rst_n    (rst_n),
      .sp_op    (sp_op),
      .sp_addr  (sp_addr),
      .sp_x     (sp_x),
      .sp_y     (sp_y),
      .tap_word (tap_word),
      .held_word(held_word),
      .col_fail (col_fail),
      .ret_fail (ret_fail),
      .col_bit0 (col_bit0),
      .ret_bit0 (ret_bit0)
  );

  for (genvar m = 0; m < NMEM; m++) begin : g_mem
    if (SHAPE == 0) begin : g_s72
      logic [   2:0] m_ctrl;
      logic [AW-1:0] m_addr;

      wm_collar_s72 #(
          .INFIELD(1)
      ) u_collar (
          .clk          (clk),
          .rst_n        (rst_n),
          .sp_word      (tap_word[m*WORD_W+:WORD_W]),
          .sp_held      (held_word[m*(AW+2)+:AW+2]),
          .col_index    (4'(m)),
          .iosel        (iosel),
          .iosel_n      (iosel_n),
          .hold_safe    (hold_safe),
          .hold_clamp   (hold_clamp),
          .hold_intest  (hold_intest),
          .clamp_en     (1'b0),
          .seg_iso      (1'b0),
          .keep_iso     (keep_iso[m]),
          .col_fail     (col_fail[m]),
          .col_bit0     (col_bit0[m]),
          .test_active  (test_active[m]),
          .f_me         (f_rd[m] || f_wr[m]),
          .f_we         (f_wr[m]),
          .f_addr       (f_addr[m]),
          .f_wdata      (f_wdata[m]),
          .f_rdata      (f_rdata[m]),
          .f_flags      (f_flags[m]),
          .m_ctrl       (m_ctrl),
          .m_addr       (m_addr),
          .m_din        (m_din[m]),
          .m_dout       (m_dout[m]),
          .intest_pick  (1'b0),
          .intest_data  (72'd0),
          .intest_sel   (1'b0),
          .intest_select(1'b0),
          .intest_resp  ()
      );

      assign m_rd[m]      = m_ctrl[0] && !m_ctrl[2];
      assign m_wr[m]      = m_ctrl[0] && m_ctrl[2];
      assign m_cken_ok[m] = m_ctrl[1] == m_ctrl[0] && (m_ctrl[0] || !m_ctrl[2]);
      assign m_raddr[m]   = m_addr;
      assign m_waddr[m]   = m_addr;
    end else if (SHAPE == 1) begin : g_t128
      logic [1:0] m_ren;
      logic [1:0] m_wen;

      wm_collar_t128 #(
          .INFIELD(1)
      ) u_collar (
          .clk        (clk),
          .rst_n      (rst_n),
          .sp_word    (tap_word[m*WORD_W+:WORD_W]),
          .sp_held    (held_word[m*(AW+2)+:AW+2]),
          .col_index  (4'(m)),
          .iosel      (iosel),
          .iosel_n    (iosel_n),
          .hold_safe  (hold_safe),
          .hold_clamp (hold_clamp),
          .hold_intest(hold_intest),
          .clamp_en   (2'b00),
          .seg_iso    (1'b0),
          .keep_iso   (keep_iso[m]),
          .col_fail   (col_fail[m]),
          .col_bit0   (col_bit0[m]),
          .test_active(test_active[m]),
          .f_re       (f_rd[m]),
          .f_raddr    (f_addr[m]),
          .f_rdata    (f_rdata[m]),
          .f_we       (f_wr[m]),
          .f_waddr    (f_addr[m]),
          .f_wdata    (f_wdata[m]),
          .m_ren      (m_ren),
          .m_raddr    (m_raddr[m]),
          .m_dout     (m_dout[m]),
          .m_wen      (m_wen),
          .m_waddr    (m_waddr[m]),
          .m_din      (m_din[m])
      );

      assign m_rd[m]      = m_ren[0];
      assign m_wr[m]      = m_wen[0];
      assign m_cken_ok[m] = m_ren[1] == m_ren[0] && m_wen[1] == m_wen[0];
      assign f_flags[m]   = 2'b00;
    end else begin : g_s32
      logic [   2:0] m_ctrl;
      logic [AW-1:0] m_addr;

      wm_collar_s32 #(
          .INFIELD(1)
      ) u_collar (
          .clk        (clk),
          .rst_n      (rst_n),
          .sp_word    (tap_word[m*WORD_W+:WORD_W]),
          .sp_held    (held_word[m*(AW+2)+:AW+2]),
          .col_index  (4'(m)),
          .iosel      (iosel),
          .iosel_n    (iosel_n),
          .hold_safe  (hold_safe),
          .hold_clamp (hold_clamp),
          .hold_intest(hold_intest),
          .clamp_en   (1'b0),
          .keep_iso   (keep_iso[m]),
          .col_fail   (col_fail[m]),
          .col_bit0   (col_bit0[m]),
          .test_active(test_active[m]),
          .f_me       (f_rd[m] || f_wr[m]),
          .f_we       (f_wr[m]),
          .f_addr     (f_addr[m]),
          .f_wdata    (f_wdata[m]),
          .f_rdata    (f_rdata[m]),
          .m_ctrl     (m_ctrl),
          .m_addr     (m_addr),
          .m_din      (m_din[m]),
          .m_dout     (m_dout[m])
      );

      assign m_rd[m]      = m_ctrl[0] && !m_ctrl[2];
      assign m_wr[m]      = m_ctrl[0] && m_ctrl[2];
      assign m_cken_ok[m] = m_ctrl[1] == m_ctrl[0] && (m_ctrl[0] || !m_ctrl[2]);
      assign m_raddr[m]   = m_addr;
      assign m_waddr[m]   = m_addr;
      assign f_flags[m]   = 2'b00;
    end
  end

  // Macros: read data valid the cycle after a read and held otherwise
  always @(posedge clk) begin
    for (int m = 0; m < NMEM; m++) begin
      if (m_rd[m]) m_dout[m] <= mem[m][m_raddr[m]];
      if (m_wr[m]) mem[m][m_waddr[m]] = m_din[m];
    end
  end

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("[%0t] collar_infield unit %s: ERROR: %s", $time, NAME, text);
  endtask

  task automatic check(input string what, input logic [DW-1:0] seen, input logic [DW-1:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, want));
  endtask

  // Check bits of the Hsiao code as the specification defines its columns
  function automatic logic [7:0] hsiao_check(input logic [63:0] data);
    logic [7:0] result = '0;
    for (int j = 0; j < 64; j++) if (data[j]) result ^= hsiao_column[j];
    return result;
  endfunction

  function automatic logic is_codeword(input logic [DW-1:0] word);
    logic [127:0] wide = 128'(word);
    if (SHAPE != 0) return 1'b1;
    return hsiao_check(wide[63:0]) == wide[71:64];
  endfunction

  function automatic logic [DW-1:0] codeword(input logic [DW-1:0] word);
    logic [127:0] wide = 128'(word);
    if (SHAPE != 0) return word;
    return DW'({hsiao_check(wide[63:0]), wide[63:0]});
  endfunction

  function automatic logic [DW-1:0] random_word();
    logic [127:0] wide = {$urandom, $urandom, $urandom, $urandom};
    return wide[DW-1:0];
  endfunction

  function automatic op_t make_op(input logic [1:0] op, input logic [AW-1:0] addr);
    op_t value;
    value.op    = op;
    value.cmd   = '0;
    value.index = '0;
    value.addr  = addr;
    return value;
  endfunction

  function automatic op_t make_cmd(input logic [2:0] cmd, input int index);
    op_t value;
    value.op    = OP_CMD;
    value.cmd   = cmd;
    value.index = 4'(index);
    value.addr  = '0;
    return value;
  endfunction

  function automatic int stage_count(input int m);
    return m == 0 ? 2 : 1;
  endfunction

  // Load a word into a macro and the model
  task automatic preload(input int m, input int addr, input logic [DW-1:0] word);
    mem[m][addr]      = word;
    shadow[m][addr]   = word;
    original[m][addr] = word;
  endtask

  // Apply the op that sits in a collar's input register in this cycle to the model
  task automatic apply_op(input int m, input op_t op, input int issued, input logic held,
                          output logic want_rd, output logic want_wr, output logic [DW-1:0] want_din);
    logic [DW-1:0] word;
    ret_t          ret;
    want_rd  = 1'b0;
    want_wr  = 1'b0;
    want_din = '0;
    case (op.op)
      OP_CMD: begin
        if (op.cmd == CMD_TRANSPARENT && op.index == 4'(m)) begin
          en_model[m]          = 1'b1;
          transparent_model[m] = 1'b1;
        end else if (op.cmd == CMD_RELEASE_ALL) begin
          en_model[m]          = 1'b0;
          transparent_model[m] = 1'b0;
        end
      end
      OP_READ: begin
        if (en_model[m] && held) begin
          dropped_reads[m]++;
          last_read_dropped[m] = 1'b1;
        end else if (en_model[m]) begin
          word                 = shadow[m][op.addr];
          model_dout[m]        = word;
          want_rd              = 1'b1;
          ret.parity           = ^word;
          ret.bit0             = word[0];
          ret_expect[m][issued] = ret;
          last_read_dropped[m] = 1'b0;
        end
      end
      OP_WRITE: begin
        if (en_model[m] && held) begin
          dropped_writes[m]++;
          if (!last_read_dropped[m]) split_pairs[m]++;
        end else if (en_model[m]) begin
          if (last_read_dropped[m]) split_pairs[m]++;
          want_wr                = 1'b1;
          want_din               = ~model_dout[m];
          shadow[m][op.addr]     = want_din;
        end
      end
      default: ;
    endcase
  endtask

  // Run one cycle: follow the ops at both collars, drive the functional requests and the
  // next issue, then check the ports, the functional outputs and both return lines
  task automatic tick(input op_t op);
    logic          held;
    logic [NMEM-1:0] want_active;
    logic          want_rd  [NMEM];
    logic          want_wr  [NMEM];
    logic [DW-1:0] want_din [NMEM];
    logic [AW-1:0] want_addr[NMEM];
    logic          out_hold;
    int            issued;
    string         label;

    @(negedge clk);
    held = hold_safe || hold_clamp || hold_intest;

    // Follow each collar's op in its input register
    for (int m = 0; m < NMEM; m++) begin
      issued = cycle - stage_count(m);
      want_addr[m] = '0;
      if (issue_log.exists(issued)) begin
        apply_op(m, issue_log[issued], issued, held, want_rd[m], want_wr[m], want_din[m]);
        want_addr[m] = issue_log[issued].addr;
      end else begin
        want_rd[m] = 1'b0;
        want_wr[m] = 1'b0;
        want_din[m] = '0;
      end
      want_active[m] = en_model[m] || held || keep_iso[m];
      if (want_active[m] && !en_model[m] && !held) keep_only_cycles[m]++;
      if (keep_iso[m] && held) keep_hold_cycles[m]++;
    end

    // Drive functional requests, writes only where the memory is isolated
    for (int m = 0; m < NMEM; m++) begin
      f_rd[m]    = ($urandom % 100) < functional_read_percent;
      f_wr[m]    = want_active[m] && !f_rd[m] && ($urandom % 2) != 0;
      f_addr[m]  = SHAPE == 0 ? AW'($urandom % CODEWORD_ADDRESSES) : AW'($urandom % WORDS);
      f_wdata[m] = FDW'(random_word());
      if (!want_active[m] && f_rd[m]) model_dout[m] = shadow[m][f_addr[m]];
    end

    // Issue the next op
    sp_op   = op.op;
    sp_addr = op.op == OP_CMD ? AW'({op.cmd, op.index}) : op.addr;
    sp_x    = 1'($urandom);
    sp_y    = 1'($urandom);
    issue_log[cycle] = op;
    #1;

    for (int m = 0; m < NMEM; m++) begin
      label = $sformatf("memory %0d cycle %0d", m, cycle);
      check($sformatf("%s: test_active", label), DW'(test_active[m]), DW'(want_active[m]));
      check($sformatf("%s: clock-gate enables", label), DW'(m_cken_ok[m]), 1);

      // Macro port
      if (want_active[m]) begin
        check($sformatf("%s: read enable", label), DW'(m_rd[m]), DW'(want_rd[m]));
        check($sformatf("%s: write enable", label), DW'(m_wr[m]), DW'(want_wr[m]));
        if (want_rd[m]) check($sformatf("%s: read address", label), DW'(m_raddr[m]), DW'(want_addr[m]));
        if (want_wr[m]) begin
          check($sformatf("%s: write address", label), DW'(m_waddr[m]), DW'(want_addr[m]));
          check($sformatf("%s: transparent write data", label), m_din[m], want_din[m]);
          writes_checked[m]++;
        end
      end else begin
        check($sformatf("%s: functional read enable", label), DW'(m_rd[m]), DW'(f_rd[m]));
        check($sformatf("%s: functional write enable", label), DW'(m_wr[m]), 0);
        if (f_rd[m]) check($sformatf("%s: functional address", label), DW'(m_raddr[m]), DW'(f_addr[m]));
      end

      // Functional outputs, held from the second isolated cycle
      out_hold = want_active[m] && prev_active[m];
      if (out_hold) begin
        check($sformatf("%s: held read data", label), DW'(f_rdata[m]), 0);
        check($sformatf("%s: held flags", label), DW'(f_flags[m]), 0);
        functional_checks[m]++;
      end else if (is_codeword(m_dout[m])) begin
        check($sformatf("%s: open read data", label), DW'(f_rdata[m]), DW'(m_dout[m][FDW-1:0]));
        check($sformatf("%s: open flags", label), DW'(f_flags[m]), 0);
        functional_checks[m]++;
      end
      prev_active[m] = want_active[m];

      // Both return lines in the read's slot
      if (ret_expect[m].exists(cycle - RETURN_LATENCY)) begin
        check($sformatf("%s: parity line", label), DW'(ret_fail[m]),
              DW'(ret_expect[m][cycle-RETURN_LATENCY].parity));
        check($sformatf("%s: bit 0 line", label), DW'(ret_bit0[m]),
              DW'(ret_expect[m][cycle-RETURN_LATENCY].bit0));
        ret_expect[m].delete(cycle - RETURN_LATENCY);
        reads_checked[m]++;
      end
    end

    // Start a hold of random kind and length now and then, at any cycle
    if (random_holds) begin
      if (hold_left > 0) begin
        hold_left--;
      end else if (hold_next != HOLD_NONE) begin
        hold_next = HOLD_NONE;
      end else if (($urandom % 80) == 0) begin
        hold_next = 1 + $urandom % 3;
        hold_left = $urandom % 8;
      end
    end

    // Change the hold and the keep as the cluster's registered copies do
    @(posedge clk);
    hold_safe   <= hold_next == HOLD_SAFE;
    hold_clamp  <= hold_next == HOLD_CLAMP;
    hold_intest <= hold_next == HOLD_INTEST;
    keep_iso    <= keep_next;
    cycle++;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick(make_op(OP_IDLE, '0));
  endtask

  // Count words of a macro that differ from the given contents
  function automatic int differences(input int m, input logic invert, input logic use_shadow);
    int count = 0;
    for (int a = 0; a < WORDS; a++) begin
      if (mem[m][a] !== (use_shadow ? shadow[m][a] : (invert ? ~original[m][a] : original[m][a]))) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic expect_contents(input string what, input int m, input logic invert,
                                 input logic use_shadow);
    int count = differences(m, invert, use_shadow);
    checks++;
    if (count != 0) fail($sformatf("%s: memory %0d has %0d words off", what, m, count));
  endtask

  // One transparent element over the whole memory
  task automatic element(input logic down, input logic with_write, input int m);
    for (int n = 0; n < WORDS; n++) begin
      automatic logic [AW-1:0] addr = AW'(down ? WORDS - 1 - n : n);
      tick(make_op(OP_READ, addr));
      if (with_write) tick(make_op(OP_WRITE, addr));
    end
    idle(4);
  endtask

  task automatic require(input string what, input int count);
    checks++;
    if (count == 0) fail($sformatf("%s never happened", what));
  endtask

  initial begin : main
    logic [DW-1:0] word;

    done = 1'b0;
    for (int j = 0, found = 0; j < 256; j++) begin
      if ($countones(j) == 3 && found < 56) begin
        hsiao_column[found] = 8'(j);
        found++;
      end
    end
    for (int n = 0; n < 8; n++) hsiao_column[56+n] = 8'((16'h1F1F << n) >> 8);

    // Contents: single-bit words and their complements, then random raw words on memory 0
    // and codewords on memory 1
    for (int a = 0; a < WORDS; a++) begin
      word = random_word();
      if (a < DW) word = DW'(1) << a;
      else if (a < 2 * DW) word = ~(DW'(1) << (a - DW));
      preload(0, a, word);
      preload(1, a, codeword(random_word()));
    end

    rst_n                   = 1'b0;
    sp_op                   = OP_IDLE;
    sp_addr                 = '0;
    sp_x                    = 1'b0;
    sp_y                    = 1'b0;
    hold_safe               = 1'b0;
    hold_clamp              = 1'b0;
    hold_intest             = 1'b0;
    keep_iso                = '0;
    hold_next               = HOLD_NONE;
    hold_left               = 0;
    random_holds            = 1'b0;
    keep_next               = '0;
    en_model                = '0;
    transparent_model       = '0;
    prev_active             = '0;
    functional_read_percent = 50;
    cycle                   = 0;
    for (int m = 0; m < NMEM; m++) begin
      f_rd[m]              = 1'b0;
      f_wr[m]              = 1'b0;
      f_addr[m]            = '0;
      f_wdata[m]           = '0;
      model_dout[m]        = '0;
      last_read_dropped[m] = 1'b0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    // Prediction and test pass over memory 0 while memory 1 stays in functional use
    $display("collar_infield unit %s: prediction and test pass on memory 0 (%0d words)", NAME,
             WORDS);
    tick(make_cmd(CMD_TRANSPARENT, 0));
    idle(2);
    element(1'b0, 1'b0, 0);
    element(1'b0, 1'b0, 0);
    element(1'b1, 1'b0, 0);
    element(1'b1, 1'b0, 0);
    element(1'b0, 1'b0, 0);
    expect_contents("after the prediction pass", 0, 1'b0, 1'b0);
    element(1'b0, 1'b1, 0);
    expect_contents("after element 1", 0, 1'b1, 1'b0);
    element(1'b0, 1'b1, 0);
    expect_contents("after element 2", 0, 1'b0, 1'b0);
    element(1'b1, 1'b1, 0);
    expect_contents("after element 3", 0, 1'b1, 1'b0);
    element(1'b1, 1'b1, 0);
    expect_contents("after element 4", 0, 1'b0, 1'b0);
    element(1'b0, 1'b0, 0);
    idle(4);
    tick(make_cmd(CMD_RELEASE_ALL, 0));
    idle(3);
    expect_contents("after the test pass", 0, 1'b0, 1'b0);
    expect_contents("memory 1 beside the test pass", 1, 1'b0, 1'b0);
    require("open functional checks on memory 1", functional_checks[1]);

    // Both memories transparent under random wrapper holds
    $display("collar_infield unit %s: %0d random ops on both memories under wrapper holds", NAME,
             RANDOM_ITEMS);
    tick(make_cmd(CMD_TRANSPARENT, 0));
    tick(make_cmd(CMD_TRANSPARENT, 1));
    idle(2);
    random_holds = 1'b1;
    for (int n = 0; n < RANDOM_ITEMS; n++) begin
      automatic int pick = $urandom % 100;
      automatic logic [AW-1:0] addr = AW'($urandom % WORDS);
      if (pick < 60) begin
        tick(make_op(OP_READ, addr));
        tick(make_op(OP_WRITE, addr));
      end else if (pick < 85) begin
        tick(make_op(OP_READ, addr));
      end else begin
        tick(make_op(OP_IDLE, '0));
      end
    end
    random_holds = 1'b0;
    hold_next    = HOLD_NONE;
    idle(6);
    tick(make_cmd(CMD_RELEASE_ALL, 0));
    idle(3);
    for (int m = 0; m < NMEM; m++) begin
      expect_contents("after the random ops", m, 1'b0, 1'b1);
      require($sformatf("a read dropped by a hold on memory %0d", m), dropped_reads[m]);
      require($sformatf("a write dropped by a hold on memory %0d", m), dropped_writes[m]);
      require($sformatf("a pair split by a hold edge on memory %0d", m), split_pairs[m]);
    end

    // Keep-isolated entry and exit on an idle memory in functional use
    $display("collar_infield unit %s: keep-isolated pulses on memory 1", NAME);
    for (int a = 0; a < CODEWORD_ADDRESSES; a++) begin
      preload(1, a, codeword(random_word()));
    end
    functional_read_percent = 80;
    for (int n = 0; n < 40; n++) begin
      keep_next[1] = 1'b1;
      idle(1 + $urandom % 5);
      keep_next[1] = 1'b0;
      idle(1 + $urandom % 4);
    end
    require("a cycle isolated by the keep alone", keep_only_cycles[1]);
    expect_contents("after the keep pulses", 1, 1'b0, 1'b1);

    // Keep raised in a transparent batch holds the memory through RELEASE_ALL
    $display("collar_infield unit %s: keep-isolated across RELEASE_ALL on memory 1", NAME);
    keep_only_cycles[1] = 0;
    tick(make_cmd(CMD_TRANSPARENT, 1));
    idle(2);
    for (int n = 0; n < 40; n++) begin
      automatic logic [AW-1:0] addr = AW'($urandom % WORDS);
      if (n == 20) keep_next[1] = 1'b1;
      if (n == 24) hold_next = HOLD_SAFE;
      if (n == 28) hold_next = HOLD_NONE;
      tick(make_op(OP_READ, addr));
      tick(make_op(OP_WRITE, addr));
    end
    idle(6);
    tick(make_cmd(CMD_RELEASE_ALL, 0));
    idle(10);
    require("a cycle isolated by the keep alone after RELEASE_ALL", keep_only_cycles[1]);
    require("a wrapper hold over the keep", keep_hold_cycles[1]);
    keep_next[1] = 1'b0;
    idle(6);
    expect_contents("after the keep across RELEASE_ALL", 1, 1'b0, 1'b1);
    expect_contents("memory 0 at the end", 0, 1'b0, 1'b1);

    for (int m = 0; m < NMEM; m++) begin
      require($sformatf("a transparent read on memory %0d", m), reads_checked[m]);
      require($sformatf("a transparent write on memory %0d", m), writes_checked[m]);
      $display("collar_infield unit %s: memory %0d: %0d reads and %0d writes checked", NAME, m,
               reads_checked[m], writes_checked[m]);
      $display("collar_infield unit %s: memory %0d: %0d reads and %0d writes dropped, %0d split pairs",
               NAME, m, dropped_reads[m], dropped_writes[m], split_pairs[m]);
      $display("collar_infield unit %s: memory %0d: %0d functional output checks", NAME, m,
               functional_checks[m]);
    end
    done = 1'b1;
  end

endmodule

module tb_collar_infield;

  logic clk = 1'b0;
  logic [2:0] done;

  always #2 clk = !clk;

  tb_infield_lane #(
      .SHAPE(0),
      .NAME ("S72")
  ) u_s72 (
      .clk (clk),
      .done(done[0])
  );

  tb_infield_lane #(
      .SHAPE(1),
      .NAME ("T128")
  ) u_t128 (
      .clk (clk),
      .done(done[1])
  );

  tb_infield_lane #(
      .SHAPE(2),
      .NAME ("S32")
  ) u_s32 (
      .clk (clk),
      .done(done[2])
  );

  initial begin
    int errors;
    int checks;
    $display("collar_infield unit: S72, T128 and S32 spines with two transparent collars each");
    wait (done === 3'b111);
    errors = u_s72.errors + u_t128.errors + u_s32.errors;
    checks = u_s72.checks + u_t128.checks + u_s32.checks;
    if (errors != 0) begin
      $display("TEST FAILED: collar_infield unit with %0d errors in %0d checks", errors, checks);
    end else begin
      $display("TEST PASSED: collar_infield unit, %0d checks", checks);
    end
    $finish;
  end

endmodule
