// In-field controller unit lane

module tb_march_ift_lane #(
    parameter int SHAPE = 0,
    parameter int NMEM  = 1,
    parameter int MAXS  = 1,
    parameter int LANE  = 0,
    parameter int SEED  = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        go,
    output logic        fetch_req,
    output logic [ 5:0] fetch_addr,
    input  logic        fetch_gnt,
    input  logic        fetch_valid,
    input  logic [19:0] fetch_data,
    output logic        finished,
    output int          errors,
    output int          passed,
    output int          failed
);

  // Take the expected values from the specification's TMC- table, ROM read and address
  // orders, not from the RTL
  localparam bit IS_ROM = SHAPE == 3;
  localparam int LAT = MAXS + 3;
  localparam int AW = SHAPE == 1 ? 9 : SHAPE == 2 ? 8 : 11;
  localparam int RB = SHAPE == 0 ? 9 : SHAPE == 1 ? 8 : SHAPE == 2 ? 6 : 8;
  localparam int WORDS = 1 << AW;
  localparam int ELEMENTS = IS_ROM ? 2 : 10;
  localparam int OPS = IS_ROM ? 2 * WORDS : 14 * WORDS;
  localparam int BOUND = IS_ROM ? 2 * WORDS + 8 * 3 : 14 * WORDS + 8 * 11;
  localparam int REPAIR = (SHAPE == 0 || SHAPE == 1) ? 1 : 0;
  localparam bit TMC_DOWN[10] = '{0, 0, 1, 1, 0, 0, 0, 1, 1, 0};
  localparam bit TMC_WRITE[10] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 0};
  localparam bit TMC_INVERT[10] = '{0, 1, 0, 1, 0, 0, 0, 0, 0, 0};
  localparam int FIRST_TEST = 5;
  localparam logic [31:0] SIG_POLY = 32'h0040_0007;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] CMD_ENABLE = 3'd1;
  localparam logic [2:0] CMD_RELEASE_ALL = 3'd2;
  localparam logic [2:0] CMD_SIGCHECK = 3'd3;
  localparam logic [2:0] CMD_TRANSPARENT = 3'd4;
  localparam logic [2:0] ST_SETUP = 3'd2;
  localparam logic [2:0] ST_DRAIN = 3'd5;
  localparam int KIND_R = 0;
  localparam int KIND_W = 1;
  localparam int MAX_PRINT = 8;

  // Controller under test
  logic [  5:0] cfg_algo;
  logic [  1:0] cfg_order;
  logic [  1:0] cfg_bg;
  logic         cfg_stop_on_fail;
  logic         cfg_stop_at_en;
  logic [  3:0] cfg_pause_shift;
  logic [ 15:0] cfg_pause;
  logic [ 15:0] cfg_diag_start;
  logic [ 18:0] cfg_stop_at;
  logic         hold;
  logic         batch_done;
  logic         batch_checked;
  logic [ 15:0] batch_fail;
  logic         batch_early;
  logic         list_stop;
  logic         busy;
  logic [  2:0] state;
  logic [  4:0] element;
  logic         wrapper_abort;
  logic [  1:0] sp_op;
  logic [ 10:0] sp_addr;
  logic         sp_x;
  logic         sp_y;
  logic [127:0] iosel;
  logic [ 15:0] ret_fail;
  logic [ 15:0] ret_bit0;
  logic         diag_head_valid;
  logic [  2:0] diag_count;
  logic         overflow_evt;
  logic         fail_evt;
  logic         repair_report;
  logic         ift_launch;
  logic [  3:0] ift_mem;
  logic         ift_stop;
  logic         ift_ret_valid;
  logic [  4:0] ift_ret_elem;
  logic         ift_ret_parity;
  logic         ift_ret_bit0;
  logic         ift_dirty;
  logic         ift_end;
  logic         ift_early;
  logic         ift_held;
  logic         ift_rom_fail;

  wm_ctrl #(
      .SHAPE  (SHAPE),
      .NMEM   (NMEM),
      .MAXS   (MAXS),
      .REPAIR (REPAIR),
      .INFIELD(1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_algo        (cfg_algo),
      .cfg_order       (cfg_order),
      .cfg_bg          (cfg_bg),
      .cfg_stop_on_fail(cfg_stop_on_fail),
      .cfg_stop_at_en  (cfg_stop_at_en),
      .cfg_pause_shift (cfg_pause_shift),
      .cfg_pause       (cfg_pause),
      .cfg_diag_start  (cfg_diag_start),
      .cfg_stop_at     (cfg_stop_at),
      .cfg_repair      (REPAIR != 0),
      .run_start       (1'b0),
      .batch_start     (1'b0),
      .batch_mask      (16'h0),
      .abort           (1'b0),
      .hold            (hold),
      .batch_done      (batch_done),
      .batch_checked   (batch_checked),
      .batch_fail      (batch_fail),
      .batch_early     (batch_early),
      .list_stop       (list_stop),
      .busy            (busy),
      .state           (state),
      .element         (element),
      .wrapper_abort   (wrapper_abort),
      .fetch_req       (fetch_req),
      .fetch_addr      (fetch_addr),
      .fetch_gnt       (fetch_gnt),
      .fetch_valid     (fetch_valid),
      .fetch_data      (fetch_data),
      .sp_op           (sp_op),
      .sp_addr         (sp_addr),
      .sp_x            (sp_x),
      .sp_y            (sp_y),
      .iosel           (iosel),
      .ret_fail        (ret_fail),
      .ret_bit0        (ret_bit0),
      .fifo_pop        (1'b0),
      .diag_head       (),
      .diag_head_valid (diag_head_valid),
      .diag_map        (),
      .diag_count      (diag_count),
      .diag_overflow   (),
      .diag_stopped    (),
      .diag_filled     (),
      .diag_dropped    (),
      .overflow_evt    (overflow_evt),
      .fail_evt        (fail_evt),
      .readout_go      (1'b0),
      .readout_collar  (4'd0),
      .readout_window  (2'd0),
      .readout_busy    (),
      .readout_data    (),
      .an_clear        (),
      .an_seg          (),
      .an_reload       (),
      .an_second       (),
      .an_tmap_groups  ('0),
      .an_second_ok    (1'b0),
      .an_wr_kind      (),
      .an_wdata        ('0),
      .an_has_unused   (1'b0),
      .an_spare_pass   (),
      .an_cell_valid   (),
      .an_cell_row     (),
      .an_cell_io      (),
      .an_overflow     (1'b0),
      .an_empty        (1'b1),
      .an_bira_start   (),
      .an_bira_busy    (1'b0),
      .an_bira_done    (1'b0),
      .an_bira_ok      (1'b0),
      .an_new_mask     ('0),
      .an_bad_mask     ('0),
      .an_super_mask   ('0),
      .ch_req          (),
      .ch_write        (),
      .ch_mem          (),
      .ch_wdata        (),
      .ch_ack          (1'b0),
      .ch_rdata        ('0),
      .repair_report   (repair_report),
      .repair_status   (),
      .ift_launch      (ift_launch),
      .ift_mem         (ift_mem),
      .ift_stop        (ift_stop),
      .ift_ret_valid   (ift_ret_valid),
      .ift_ret_elem    (ift_ret_elem),
      .ift_ret_parity  (ift_ret_parity),
      .ift_ret_bit0    (ift_ret_bit0),
      .ift_dirty       (ift_dirty),
      .ift_end         (ift_end),
      .ift_early       (ift_early),
      .ift_held        (ift_held),
      .ift_rom_fail    (ift_rom_fail)
  );

  // Random numbers from a fixed seed
  int unsigned rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state >> 8;
  endfunction

  // Logical address of count n in fast-row order
  function automatic int fast_row(input int n);
    int row;
    int column;
    row    = n % (1 << RB);
    column = n >> RB;
    case (SHAPE)
      0:       return (row << 2) | ((column & 1) << 1) | (column >> 1);
      1:       return (column << RB) | row;
      default: return (row << (AW - RB)) | column;
    endcase
  endfunction

  // One serial step of the signature
  function automatic logic [31:0] sig_step(input logic [31:0] sig, input logic din);
    return {sig[30:0], 1'b0} ^ (sig[31] ? SIG_POLY : 32'h0) ^ {31'h0, din};
  endfunction

  // Expected op stream
  int ex_kind[$];
  int ex_elem[$];
  int ex_addr[$];

  task automatic build_stream();
    int count;
    for (int elem = 0; elem < ELEMENTS; elem++) begin
      for (int step = 0; step < WORDS; step++) begin
        if (IS_ROM) count = elem == 0 ? step : WORDS - 1 - step;
        else count = TMC_DOWN[elem] ? WORDS - 1 - step : step;
        ex_kind.push_back(KIND_R);
        ex_elem.push_back(elem);
        ex_addr.push_back(fast_row(count));
        if (!IS_ROM && TMC_WRITE[elem]) begin
          ex_kind.push_back(KIND_W);
          ex_elem.push_back(elem);
          ex_addr.push_back(fast_row(count));
        end
      end
    end
  endtask

  // Number of ops of elements 0 to elem
  function automatic int ops_through(input int elem);
    int count = 0;
    for (int idx = 0; idx < ex_kind.size(); idx++) if (ex_elem[idx] <= elem) count++;
    return count;
  endfunction

  // Words of the memory under test, kept as their parity and bit 0
  logic [WORDS-1:0] mem_parity;
  logic [WORDS-1:0] mem_bit0;
  logic [WORDS-1:0] orig_parity;
  logic [WORDS-1:0] orig_bit0;
  int               fault_addr;
  logic [     15:0] check_fail;

  // Monitor state
  int               case_errors;
  string            case_name;
  bit               mon_on;
  int               mon_ops;
  int               mon_cmds;
  int               mon_release;
  int               mon_checks;
  int               mon_end;
  longint           mon_first;
  longint           mon_last;
  longint           mon_release_cyc;
  longint           mon_check_cyc;
  longint           mon_end_cyc;
  longint           mon_launch_cyc;
  longint           mon_first_write;
  longint           mon_last_write;
  bit               mon_end_early;
  bit               mon_end_held;
  bit               mon_end_rom_fail;
  int               mon_returns;
  logic             prev_read;
  int               prev_addr;
  logic             read_parity;
  logic             read_bit0;
  logic   [   31:0] sig_predict;
  logic   [   31:0] sig_actual;
  logic   [   15:0] fail_sched       [32];
  logic   [   15:0] bit0_sched       [32];
  int               rq_elem          [ $];
  logic             rq_parity        [ $];
  logic             rq_bit0          [ $];
  longint           rq_cyc           [ $];
  bit               dirty_log        [ $];
  longint           cyc;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  task automatic fail_check(input string text);
    if (case_errors < MAX_PRINT) $display("[ift lane %0d] ERROR %s: %s", LANE, case_name, text);
    case_errors++;
  endtask

  // Read a word of the memory under test, with bit 0 of the faulty word stuck at 1
  task automatic read_word(input int addr, output logic parity, output logic bit0);
    bit0   = addr == fault_addr ? 1'b1 : mem_bit0[addr];
    parity = mem_parity[addr] ^ mem_bit0[addr] ^ bit0;
  endtask

  // Model the collars and follow the batch
  always @(negedge clk) begin
    int   collar;
    logic parity;
    logic bit0;

    ret_fail           = fail_sched[cyc%32];
    ret_bit0           = bit0_sched[cyc%32];
    fail_sched[cyc%32] = 16'h0;
    bit0_sched[cyc%32] = 16'h0;

    if (mon_on && rst_n) begin
      dirty_log.push_back(ift_dirty);

      // Outputs that belong to other batches, the levels while this one runs
      if (batch_done || batch_checked || fail_evt || overflow_evt || repair_report
          || (mon_end == 0 && (batch_fail != 16'h0 || batch_early || list_stop)))
        fail_check($sformatf(
                   "batch output raised at cycle %0d: done %0d checked %0d fail %04h early %0d list %0d fail event %0d overflow %0d repair %0d",
                   cyc,
                   batch_done,
                   batch_checked,
                   batch_fail,
                   batch_early,
                   list_stop,
                   fail_evt,
                   overflow_evt,
                   repair_report
                   ));
      if (diag_count != 3'd0 || diag_head_valid) fail_check("diagnosis FIFO entry written");
      if (!IS_ROM && fetch_req) fail_check("fetch from the program store");
      if (cyc > mon_launch_cyc && mon_end == 0 && !ift_end && !busy)
        fail_check("busy low during the batch");

      // Commands and ops
      case (sp_op)
        OP_CMD: begin
          collar = int'(sp_addr[3:0]);
          case (sp_addr[6:4])
            CMD_ENABLE, CMD_TRANSPARENT: begin
              if (sp_addr[6:4] != (IS_ROM ? CMD_ENABLE : CMD_TRANSPARENT))
                fail_check($sformatf("command %0d joins the collar", sp_addr[6:4]));
              if (collar != int'(ift_mem)) fail_check($sformatf("collar %0d joins", collar));
              if (mon_ops != 0) fail_check("collar joins after the first op");
              mon_cmds++;
            end
            CMD_RELEASE_ALL: begin
              mon_release++;
              mon_release_cyc = cyc;
            end
            CMD_SIGCHECK: begin
              if (!IS_ROM) fail_check("SIGCHECK on an SRAM");
              if (mon_ops != OPS || cyc != mon_last + 1) fail_check("SIGCHECK out of place");
              mon_checks++;
              mon_check_cyc = cyc;
              fail_sched[(cyc+LAT)%32] = check_fail;
            end
            default: fail_check($sformatf("unexpected command %03h", sp_addr));
          endcase
        end
        OP_READ, OP_WRITE: begin
          if (mon_release != 0 || mon_checks != 0) fail_check("op after the check or release");
          if (mon_cmds == 0) fail_check("op before the collar joined");
          if (mon_ops >= ex_kind.size()) begin
            fail_check($sformatf("op beyond the expected stream at cycle %0d", cyc));
          end else begin
            if ((sp_op == OP_READ) != (ex_kind[mon_ops] == KIND_R)
                || int'(sp_addr) != ex_addr[mon_ops])
              fail_check($sformatf(
                         "op %0d: seen %s %03h, expected %s %0d %03h",
                         mon_ops,
                         sp_op == OP_READ ? "R" : "W",
                         sp_addr,
                         ex_kind[mon_ops] == KIND_R ? "R" : "W",
                         ex_elem[mon_ops],
                         ex_addr[mon_ops]
                         ));
            if (mon_ops > 0) begin
              if ((!IS_ROM && ex_elem[mon_ops] < FIRST_TEST)
                  || ex_elem[mon_ops] == ex_elem[mon_ops-1]) begin
                if (cyc != mon_last + 1)
                  fail_check($sformatf("%0d idle cycles before op %0d", cyc - mon_last - 1, mon_ops));
              end else if (cyc > mon_last + 3) begin
                fail_check($sformatf(
                           "%0d idle cycles before element %0d", cyc - mon_last - 1, ex_elem[mon_ops]
                           ));
              end
            end
            if (sp_op == OP_READ && !IS_ROM) begin
              read_word(int'(sp_addr), parity, bit0);
              fail_sched[(cyc+LAT)%32][ift_mem] = parity;
              bit0_sched[(cyc+LAT)%32][ift_mem] = bit0;
              rq_elem.push_back(ex_elem[mon_ops]);
              rq_parity.push_back(parity);
              rq_bit0.push_back(bit0);
              rq_cyc.push_back(cyc);
              read_parity = parity;
              read_bit0   = bit0;
            end
            if (sp_op == OP_WRITE) begin
              if (!prev_read || prev_addr != int'(sp_addr) || mon_last != cyc - 1)
                fail_check($sformatf("write of %03h does not follow its read", sp_addr));
              mem_parity[sp_addr] = read_parity;
              mem_bit0[sp_addr]   = ~read_bit0;
              if (mon_first_write < 0) mon_first_write = cyc;
              mon_last_write = cyc;
            end
          end
          if (mon_first < 0) mon_first = cyc;
          prev_read = sp_op == OP_READ;
          prev_addr = int'(sp_addr);
          mon_last  = cyc;
          mon_ops++;
        end
        default: ;
      endcase

      // Returned reads
      if (ift_ret_valid) begin
        mon_returns++;
        if (IS_ROM || rq_elem.size() == 0) begin
          fail_check($sformatf("return slot at cycle %0d without a read", cyc));
        end else begin
          if (ift_ret_elem != 5'(rq_elem[0]) || ift_ret_parity !== rq_parity[0]
              || ift_ret_bit0 !== rq_bit0[0] || cyc != rq_cyc[0] + LAT + 1)
            fail_check($sformatf(
                       "return at cycle %0d: element %0d parity %0d bit 0 %0d, expected %0d %0d %0d at cycle %0d",
                       cyc,
                       ift_ret_elem,
                       ift_ret_parity,
                       ift_ret_bit0,
                       rq_elem[0],
                       rq_parity[0],
                       rq_bit0[0],
                       rq_cyc[0] + LAT + 1
                       ));
          if (ift_ret_elem < 5'(FIRST_TEST))
            sig_predict = sig_step(
                sig_step(sig_predict, ift_ret_parity), ift_ret_bit0 ^ TMC_INVERT[ift_ret_elem]
            );
          else sig_actual = sig_step(sig_step(sig_actual, ift_ret_parity), ift_ret_bit0);
          void'(rq_elem.pop_front());
          void'(rq_parity.pop_front());
          void'(rq_bit0.pop_front());
          void'(rq_cyc.pop_front());
        end
      end else if (ift_ret_elem != 5'd0 || ift_ret_parity || ift_ret_bit0) begin
        fail_check("return fields without a slot");
      end

      // End of the batch
      if (ift_end) begin
        mon_end++;
        mon_end_cyc      = cyc;
        mon_end_early    = ift_early;
        mon_end_held     = ift_held;
        mon_end_rom_fail = ift_rom_fail;
        if (rq_elem.size() != 0) fail_check($sformatf("%0d reads not returned", rq_elem.size()));
        if (busy) fail_check("busy at the end");
      end else if (ift_early || ift_held || ift_rom_fail) begin
        fail_check("end flags without the end");
      end
    end
  end

  // Wait for the end of the batch
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  // Run one in-field batch, with a stop or a hold aimed at an op, or none
  // An aim of op n raises the stop in the cycle in which the engine decides op n. The value
  // -1 aims at the setup, OPS at the cycle of the last op.
  task automatic run_ift(input string name, input bit faulty, input bit check_bad,
                         input int stop_op, input int hold_op);
    int     expect_ops;
    bit     expect_early;
    bit     expect_held;
    bit     restored;
    longint limit;
    longint test_time;
    longint hold_cyc;
    longint check_until;
    longint first_write;
    longint last_write;
    int     elem;
    bit     wrapper_before;

    case_errors = 0;
    case_name   = name;
    ift_mem     = 4'(rnd() % NMEM);
    for (int addr = 0; addr < WORDS; addr++) begin
      mem_parity[addr] = rnd() % 2 == 1;
      mem_bit0[addr]   = rnd() % 2 == 1;
    end
    orig_parity = mem_parity;
    orig_bit0   = mem_bit0;
    fault_addr  = faulty ? int'(rnd() % WORDS) : -1;
    if (faulty) mem_bit0[fault_addr] = 1'b0;
    check_fail = check_bad ? 16'h1 << ift_mem : 16'h0;
    wrapper_before = wrapper_abort;

    // Settings that an in-field batch must ignore
    cfg_algo         = IS_ROM ? 6'd4 : 6'(1 + rnd() % 3);
    cfg_order        = IS_ROM ? 2'd0 : 2'(1 + rnd() % 2);
    cfg_bg           = IS_ROM ? 2'd0 : 2'(1 + rnd() % 3);
    cfg_pause_shift  = 4'd1;
    cfg_pause        = 16'd3;
    cfg_stop_on_fail = 1'b1;
    cfg_diag_start   = 16'd1;
    cfg_stop_at_en   = 1'b1;
    cfg_stop_at      = {3'd0, 5'd0, 11'(fast_row(3))};

    mon_ops          = 0;
    mon_cmds         = 0;
    mon_release      = 0;
    mon_checks       = 0;
    mon_end          = 0;
    mon_first        = -1;
    mon_last         = -1;
    mon_release_cyc  = -1;
    mon_check_cyc    = -1;
    mon_first_write  = -1;
    mon_last_write   = -1;
    mon_returns      = 0;
    prev_read        = 1'b0;
    sig_predict      = 32'h0;
    sig_actual       = 32'h0;
    dirty_log.delete();
    hold_cyc = -1;
    $display("[ift lane %0d] case %s: memory %0d", LANE, name, ift_mem);

    // Launch the batch
    step();
    ift_launch     = 1'b1;
    mon_launch_cyc = cyc;
    mon_on         = 1'b1;
    step();
    ift_launch = 1'b0;
    limit      = 2 * BOUND + 256;

    // Aim the stop and the hold
    if (stop_op == -1) begin
      if (state != ST_SETUP) fail_check($sformatf("stop aimed at the setup found state %0d", state));
      ift_stop = 1'b1;
    end
    while ((stop_op >= 0 && !ift_stop) || (hold_op >= 0 && !hold)) begin
      if (mon_end != 0 || cyc - mon_launch_cyc > limit) begin
        fail_check("batch ended before the aimed op");
        break;
      end
      if (stop_op >= 0 && !ift_stop && mon_ops == stop_op) begin
        if (stop_op == OPS) begin
          if (state != ST_DRAIN || mon_last != cyc)
            fail_check($sformatf("stop after the last op found state %0d", state));
          $display("[ift lane %0d] %s: stop after the last op", LANE, name);
        end else begin
          if (mon_last != cyc && mon_ops != 0) fail_check("stop not aimed at an op boundary");
          if (int'(element) != ex_elem[stop_op])
            fail_check($sformatf("stop aimed at element %0d landed in %0d", ex_elem[stop_op], element));
          $display("[ift lane %0d] %s: stop seen at op %0d, element %0d", LANE, name, stop_op,
                   element);
        end
        ift_stop = 1'b1;
      end
      if (hold_op >= 0 && !hold && mon_ops == hold_op) begin
        if (mon_last != cyc || int'(element) != ex_elem[hold_op])
          fail_check($sformatf("hold aimed at element %0d landed in %0d", ex_elem[hold_op], element));
        $display("[ift lane %0d] %s: hold seen at op %0d, element %0d, dirty %0d", LANE, name,
                 hold_op, element, ift_dirty);
        hold     = 1'b1;
        hold_cyc = cyc;
      end
      if ((stop_op >= 0 && !ift_stop) || (hold_op >= 0 && !hold)) step();
    end
    while (mon_end == 0 && cyc - mon_launch_cyc < limit) step();
    if (mon_end == 0) fail_check($sformatf("no end within %0d cycles", limit));
    ift_stop = 1'b0;
    hold     = 1'b0;
    repeat (LAT + 2) step();
    mon_on = 1'b0;

    // Work out the expected end
    if (hold_op >= 0 && (stop_op < 0 || hold_op <= stop_op)) begin
      expect_ops   = hold_op;
      expect_early = 1'b1;
      expect_held  = 1'b1;
    end else if (stop_op == -1 || (stop_op >= 0 && stop_op < OPS)) begin
      elem = stop_op < 0 ? 0 : ex_elem[stop_op];
      if (!IS_ROM && elem >= FIRST_TEST && elem <= FIRST_TEST + 1) expect_ops = ops_through(6);
      else if (!IS_ROM && elem >= FIRST_TEST + 2 && elem <= FIRST_TEST + 3)
        expect_ops = ops_through(8);
      else expect_ops = stop_op < 0 ? 0 : stop_op;
      if (hold_op >= 0 && hold_op < expect_ops) expect_ops = hold_op;
      expect_early = 1'b1;
      expect_held  = 1'b0;
    end else begin
      expect_ops   = OPS;
      expect_early = 1'b0;
      expect_held  = 1'b0;
    end

    // Check the batch
    if (mon_end != 1) fail_check($sformatf("%0d end pulses", mon_end));
    if (mon_cmds != (stop_op == -1 ? 0 : 1))
      fail_check($sformatf("%0d commands joined the collar", mon_cmds));
    if (mon_ops != expect_ops) fail_check($sformatf("%0d ops, expected %0d", mon_ops, expect_ops));
    if (mon_release != 1) fail_check($sformatf("%0d RELEASE_ALL commands", mon_release));
    else if (mon_release_cyc <= mon_last || mon_end_cyc <= mon_release_cyc + MAXS)
      fail_check("RELEASE_ALL out of place");
    if (mon_end_early != expect_early || mon_end_held != expect_held)
      fail_check($sformatf(
                 "early %0d held %0d, expected %0d %0d",
                 mon_end_early,
                 mon_end_held,
                 expect_early,
                 expect_held
                 ));
    if (wrapper_abort != (wrapper_before || hold_op >= 0))
      fail_check("WRAPPER_ABORT does not follow the hold");
    if (IS_ROM) begin
      if (mon_returns != 0) fail_check("return slots on a ROM");
      if (mon_checks != (expect_early ? 0 : 1)) fail_check($sformatf("%0d checks", mon_checks));
      if (mon_end_rom_fail != (check_bad && !expect_early))
        fail_check($sformatf("ROM fail %0d", mon_end_rom_fail));
    end else begin
      if (mon_returns != count_reads(expect_ops))
        fail_check($sformatf("%0d return slots, expected %0d", mon_returns, count_reads(expect_ops)));
      if (mon_end_rom_fail) fail_check("ROM fail on an SRAM");
    end

    // Check the dirty window, up to the hold where there is one
    first_write = mon_first_write;
    last_write  = mon_last_write;
    check_until = hold_cyc >= 0 ? hold_cyc : mon_end_cyc;
    for (int idx = 0; idx < dirty_log.size(); idx++) begin
      longint at = mon_launch_cyc + 1 + idx;
      bit expect_dirty;
      if (at > check_until) break;
      expect_dirty = first_write >= 0 && at >= first_write
          && (hold_cyc >= 0 || at <= last_write + MAXS - 1);
      if (dirty_log[idx] != expect_dirty) begin
        fail_check($sformatf("dirty %0d at cycle %0d, expected %0d", dirty_log[idx], at, expect_dirty));
        break;
      end
    end

    // Check the words and signatures of a batch that ran to its end
    if (!IS_ROM) begin
      restored = mem_bit0 == orig_bit0 && mem_parity == orig_parity;
      if (!faulty && hold_op < 0 && !restored) fail_check("words not restored");
      if (!expect_early && (sig_predict == sig_actual) == faulty)
        fail_check($sformatf("signatures %08h and %08h", sig_predict, sig_actual));
      if (!expect_early)
        $display("[ift lane %0d] %s: signatures %08h %08h", LANE, name, sig_predict, sig_actual);
    end
    if (!expect_early) begin
      test_time = mon_end_cyc - mon_first + 1;
      if (test_time > BOUND)
        fail_check($sformatf("test time %0d cycles, bound %0d", test_time, BOUND));
      $display("[ift lane %0d] %s: test time %0d cycles, bound %0d", LANE, name, test_time, BOUND);
    end
    if (case_errors == 0) begin
      passed++;
      $display("[ift lane %0d] PASS %s", LANE, name);
    end else begin
      failed++;
      errors += case_errors;
      $display("[ift lane %0d] FAIL %s (%0d errors)", LANE, name, case_errors);
    end
  endtask

  // Count the reads among the first ops
  function automatic int count_reads(input int upto);
    int count = 0;
    for (int idx = 0; idx < upto && idx < ex_kind.size(); idx++) if (ex_kind[idx] == KIND_R) count++;
    return count;
  endfunction

  // Pick an op of an element, away from its ends
  function automatic int op_in(input int elem);
    int first = ops_through(elem - 1);
    int last = ops_through(elem) - 1;
    return first + 1 + int'(rnd() % (last - first - 1));
  endfunction

  initial begin
    finished   = 0;
    errors     = 0;
    passed     = 0;
    failed     = 0;
    mon_on     = 0;
    ift_launch = 1'b0;
    ift_mem    = 4'd0;
    ift_stop   = 1'b0;
    hold       = 1'b0;
    ret_fail   = 16'h0;
    ret_bit0   = 16'h0;
    for (int slot = 0; slot < 32; slot++) begin
      fail_sched[slot] = 16'h0;
      bit0_sched[slot] = 16'h0;
    end
    build_stream();
    wait (go === 1'b1);
    $display("[ift lane %0d] shape %0d, %0d memories, L = %0d, %0d ops", LANE, SHAPE, NMEM, MAXS, OPS);
    if (IS_ROM) begin
      run_ift("rom pass", 0, 0, -2, -2);
      run_ift("rom check fail", 0, 1, -2, -2);
      run_ift("rom stop in setup", 0, 1, -1, -2);
      run_ift("rom stop in a read", 0, 1, op_in(int'(rnd() % 2)), -2);
      run_ift("rom stop after the last read", 0, 1, OPS, -2);
      run_ift("rom hold", 0, 0, -2, op_in(1));
    end else begin
      run_ift("tmc pass", 0, 0, -2, -2);
      run_ift("tmc fault", 1, 0, -2, -2);
      run_ift("tmc stop in setup", 0, 0, -1, -2);
      run_ift("tmc stop in prediction", 0, 0, op_in(int'(rnd() % 5)), -2);
      run_ift("tmc stop at element 5", 0, 0, ops_through(4), -2);
      run_ift("tmc stop in element 5 or 6", 0, 0, op_in(5 + int'(rnd() % 2)), -2);
      run_ift("tmc stop in element 7 or 8", 0, 0, op_in(7 + int'(rnd() % 2)), -2);
      run_ift("tmc stop in element 9", 0, 0, op_in(9), -2);
      run_ift("tmc stop after the last op", 0, 0, OPS, -2);
      run_ift("tmc hold in prediction", 0, 0, -2, op_in(2));
      run_ift("tmc hold in element 6", 0, 0, -2, op_in(6));
      run_ift("tmc stop then hold", 0, 0, op_in(5), op_in(6));
      run_ift("tmc pass again", 0, 0, -2, -2);
    end
    $display("[ift lane %0d] done: %0d cases passed, %0d failed", LANE, passed, failed);
    finished = 1;
  end

endmodule
