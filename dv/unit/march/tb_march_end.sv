// End-of-run unit lanes

package tb_march_end_pkg;

  // Element words
  localparam logic [19:0] UP_W0 = 20'h04002;
  localparam logic [19:0] DOWN_R0 = 20'h24000;
  localparam logic [19:0] DOWN_R0_W0 = 20'h28008;
  localparam logic [19:0] LAST_BIT = 20'h40000;
  localparam logic [19:0] PAUSE_BIT = 20'h80000;

  // Pause lengths in cycles, with PAUSE_SHIFT 0
  localparam int PAUSE_A = 14;
  localparam int PAUSE_B = 11;
  localparam int PAUSE_C = 9;

  // Programs, the first two in the end store and the rest in the tail store
  localparam int PROG_READ_END = 0;
  localparam int PROG_WRITE_END = 1;
  localparam int PROG_ONE_PAUSE = 2;
  localparam int PROG_TWO_PAUSES = 3;
  localparam int PROG_THREE_PAUSES = 4;
  localparam int PROG_INNER_PAUSES = 5;
  localparam int NUM_PROGS = 6;
  localparam int MAX_ELEMS = 5;

  function automatic int prog_base(input int prog);
    case (prog)
      PROG_READ_END:     return 0;
      PROG_WRITE_END:    return 2;
      PROG_ONE_PAUSE:    return 0;
      PROG_TWO_PAUSES:   return 3;
      PROG_THREE_PAUSES: return 7;
      default:           return 12;
    endcase
  endfunction

  function automatic int prog_length(input int prog);
    case (prog)
      PROG_READ_END, PROG_WRITE_END: return 2;
      PROG_ONE_PAUSE:                return 3;
      PROG_TWO_PAUSES:               return 4;
      default:                       return 5;
    endcase
  endfunction

  function automatic string prog_name(input int prog);
    case (prog)
      PROG_READ_END:     return "up(w0) down(r0)";
      PROG_WRITE_END:    return "up(w0) down(r0,w0)";
      PROG_ONE_PAUSE:    return "up(w0) down(r0) P";
      PROG_TWO_PAUSES:   return "up(w0) down(r0) P P";
      PROG_THREE_PAUSES: return "up(w0) down(r0) P P P";
      default:           return "up(w0) P P down(r0) P";
    endcase
  endfunction

  // Element word, LAST set on the final element
  function automatic logic [19:0] prog_word(input int prog, input int element);
    logic [19:0] word;
    case (prog)
      PROG_READ_END:  word = element == 0 ? UP_W0 : DOWN_R0;
      PROG_WRITE_END: word = element == 0 ? UP_W0 : DOWN_R0_W0;
      PROG_INNER_PAUSES: begin
        case (element)
          0:       word = UP_W0;
          1:       word = PAUSE_BIT | 20'(PAUSE_A);
          2:       word = PAUSE_BIT | 20'(PAUSE_B);
          3:       word = DOWN_R0;
          default: word = PAUSE_BIT | 20'(PAUSE_C);
        endcase
      end
      default: begin
        case (element)
          0:       word = UP_W0;
          1:       word = DOWN_R0;
          2:       word = PAUSE_BIT | 20'(PAUSE_A);
          3:       word = PAUSE_BIT | 20'(PAUSE_B);
          default: word = PAUSE_BIT | 20'(PAUSE_C);
        endcase
      end
    endcase
    if (element == prog_length(prog) - 1) word |= LAST_BIT;
    return word;
  endfunction

  // Word of a store image, 0 where no program lies
  function automatic logic [19:0] store_word(input bit tail, input int addr);
    for (int prog = tail ? PROG_ONE_PAUSE : PROG_READ_END;
         prog < (tail ? NUM_PROGS : PROG_ONE_PAUSE); prog++)
      if (addr >= prog_base(prog) && addr < prog_base(prog) + prog_length(prog))
        return prog_word(prog, addr - prog_base(prog));
    return 20'h0;
  endfunction

endpackage

module tb_march_end_lane
  import tb_march_end_pkg::*;
#(
    parameter int SHAPE = 2,
    parameter int MAXS  = 1,
    parameter bit TAIL  = 0,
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

  localparam int NMEM = 2;
  localparam int LAT = MAXS + 3;
  localparam int WORDS = SHAPE == 0 ? 2048 : SHAPE == 1 ? 512 : 256;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] CMD_RELEASE_ALL = 3'd2;
  localparam logic [2:0] ST_PAUSE = 3'd4;
  localparam logic [15:0] BATCH = 16'h0003;
  localparam logic [15:0] FAULTY_MAP = 16'h0001;
  localparam int MAX_PRINT = 8;
  localparam string NAME = TAIL ? "pause" : "end";

  // Stop kinds and anchors
  localparam int STOP_NONE = 0;
  localparam int STOP_ABORT = 1;
  localparam int STOP_HOLD = 2;
  localparam int AT_LAST_OP = -1;

  // Controller under test
  logic         run_start;
  logic         batch_start;
  logic         abort;
  logic         hold;
  logic         batch_done;
  logic [ 15:0] batch_fail;
  logic         batch_early;
  logic         list_stop;
  logic         busy;
  logic [  2:0] state;
  logic [  4:0] element;
  logic         wrapper_abort;
  logic [  1:0] sp_op;
  logic [ 10:0] sp_addr;
  logic [ 15:0] ret_fail;
  logic [  5:0] cfg_algo;

  wm_ctrl #(
      .SHAPE (SHAPE),
      .NMEM  (NMEM),
      .MAXS  (MAXS),
      .REPAIR(0)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_algo        (cfg_algo),
      .cfg_order       (2'd0),
      .cfg_bg          (2'd0),
      .cfg_stop_on_fail(1'b0),
      .cfg_stop_at_en  (1'b0),
      .cfg_pause_shift (4'd0),
      .cfg_pause       (16'h0100),
      .cfg_diag_start  (16'd0),
      .cfg_stop_at     (19'd0),
      .cfg_repair      (1'b0),
      .run_start       (run_start),
      .batch_start     (batch_start),
      .batch_mask      (BATCH),
      .abort           (abort),
      .hold            (hold),
      .batch_done      (batch_done),
      .batch_checked   (),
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
      .sp_x            (),
      .sp_y            (),
      .iosel           (),
      .ret_fail        (ret_fail),
      .ret_bit0        ('0),
      .fifo_pop        (1'b0),
      .diag_head       (),
      .diag_head_valid (),
      .diag_map        (),
      .diag_count      (),
      .diag_overflow   (),
      .diag_stopped    (),
      .diag_filled     (),
      .diag_dropped    (),
      .overflow_evt    (),
      .fail_evt        (),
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
      .an_empty        (1'b0),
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
      .repair_report   (),
      .repair_status   (),
      .ift_launch      (1'b0),
      .ift_mem         (4'd0),
      .ift_stop        (1'b0),
      .ift_ret_valid   (),
      .ift_ret_elem    (),
      .ift_ret_parity  (),
      .ift_ret_bit0    (),
      .ift_dirty       (),
      .ift_end         (),
      .ift_early       (),
      .ift_held        (),
      .ift_rom_fail    ()
  );

  // Random numbers from a fixed seed
  int unsigned rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state >> 8;
  endfunction

  // Ops of each element and of the program
  function automatic int elem_ops(input int prog, input int elem);
    logic [19:0] word = prog_word(prog, elem) & ~LAST_BIT;
    if (word[19]) return 0;
    return WORDS * (word == DOWN_R0_W0 ? 2 : 1);
  endfunction

  function automatic int prog_ops(input int prog);
    int total = 0;
    for (int elem = 0; elem < prog_length(prog); elem++) total += elem_ops(prog, elem);
    return total;
  endfunction

  function automatic int prog_pause(input int prog);
    int total = 0;
    logic [19:0] word;
    for (int elem = 0; elem < prog_length(prog); elem++) begin
      word = prog_word(prog, elem);
      if (word[19]) total += int'(word[15:0]);
    end
    return total;
  endfunction

  // Kind of op `index` and the position of the program's last read, the faulty one
  function automatic bit op_is_read(input int prog, input int index);
    int first = 0;
    for (int elem = 0; elem < prog_length(prog); elem++) begin
      if (index < first + elem_ops(prog, elem)) begin
        if ((prog_word(prog, elem) & ~LAST_BIT) == UP_W0) return 1'b0;
        if ((prog_word(prog, elem) & ~LAST_BIT) == DOWN_R0_W0) return (index - first) % 2 == 0;
        return 1'b1;
      end
      first += elem_ops(prog, elem);
    end
    return 1'b0;
  endfunction

  function automatic int first_tail(input int prog);
    return prog == PROG_INNER_PAUSES ? 4 : 2;
  endfunction

  function automatic int last_read(input int prog);
    for (int index = prog_ops(prog) - 1; index >= 0; index--) if (op_is_read(prog, index)) return index;
    return -1;
  endfunction

  int    case_errors;
  string case_name;

  task automatic fail_check(input string text);
    if (case_errors < MAX_PRINT) $display("[%s lane %0d] ERROR %s: %s", NAME, LANE, case_name, text);
    case_errors++;
  endtask

  // Monitor and collar stub state
  longint         cyc;
  bit             mon_on;
  int             mon_prog;
  bit             faulty;
  int             mon_ops;
  longint         mon_last;
  longint         mon_fault_issue;
  longint         hold_cyc;
  int             mon_pause;
  int             mon_release;
  longint         mon_release_cyc;
  int             mon_done;
  logic   [ 15:0] mon_done_fail;
  logic           mon_done_early;
  logic           mon_done_list;
  bit             slot_read       [32];
  logic   [ 15:0] slot_fail       [32];

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // A hold seen in cycle h reaches the collars in h + 1, and an op issued in cycle i enters
  // the farthest collar in i + MAXS
  function automatic bit dropped(input longint issue);
    return hold_cyc >= 0 && issue + MAXS >= hold_cyc + 1;
  endfunction

  always @(negedge clk) begin
    // Return the read fails in their slots and noise everywhere else
    ret_fail = slot_read[cyc%32] ? slot_fail[cyc%32] : 16'(rnd()) & 16'((1 << NMEM) - 1);
    slot_read[cyc%32] = 1'b0;
    slot_fail[cyc%32] = 16'h0;

    if (mon_on && rst_n) begin
      if (state == ST_PAUSE) mon_pause++;
      case (sp_op)
        OP_READ, OP_WRITE: begin
          if (mon_release > 0) fail_check("read or write after RELEASE_ALL");
          if ((sp_op == OP_READ) != op_is_read(mon_prog, mon_ops))
            fail_check($sformatf("op %0d is a %s", mon_ops, sp_op == OP_READ ? "read" : "write"));

          // A dropped read repeats the compare of the read before it, which passed
          if (sp_op == OP_READ) begin
            slot_read[(cyc+LAT)%32] = 1'b1;
            slot_fail[(cyc+LAT)%32] = 16'h0;
            if (faulty && mon_ops == last_read(mon_prog)) begin
              mon_fault_issue = cyc;
              if (!dropped(cyc)) slot_fail[(cyc+LAT)%32] = FAULTY_MAP;
            end
          end
          mon_ops++;
          mon_last = cyc;
        end
        OP_CMD: begin
          if (sp_addr[6:4] == CMD_RELEASE_ALL) begin
            mon_release++;
            mon_release_cyc = cyc;
          end
        end
        default: ;
      endcase
      if (batch_done) begin
        mon_done++;
        mon_done_fail  = batch_fail;
        mon_done_early = batch_early;
        mon_done_list  = list_stop;
      end
    end
  end

  task automatic step();
    @(negedge clk);
    #1;
  endtask

  function automatic string result_name(input logic [15:0] fail, input logic early);
    if (fail != 16'h0) return "FAIL";
    return early ? "ABORTED" : "PASS";
  endfunction

  // Run program `prog` with a stop `offset` cycles after the last op's issue, or after the
  // first cycle of pause element `elem`
  task automatic run_case(input int prog, input bit bad, input int kind, input int elem, input int offset);
    logic   [15:0] expect_fail;
    bit            expect_early;
    bit            compared;
    int            expect_ops;
    int            ops_at_stop;
    longint        stop_cyc;
    longint        limit;
    longint        pause_start;
    string         stop;

    // Name the case
    stop = kind == STOP_ABORT ? "abort" : kind == STOP_HOLD ? "hold" : "no stop";
    if (kind != STOP_NONE && elem == AT_LAST_OP) stop = $sformatf("%s at t+%0d", stop, offset);
    else if (kind != STOP_NONE) stop = $sformatf("%s %0d cycles into element %0d", stop, offset, elem);
    case_errors     = 0;
    case_name       = $sformatf("%s, %s memory, %s", prog_name(prog), bad ? "faulty" : "good", stop);
    cfg_algo        = 6'(32 + prog_base(prog));
    mon_prog        = prog;
    faulty          = bad;
    mon_ops         = 0;
    mon_last        = -1;
    mon_fault_issue = -1;
    hold_cyc        = -1;
    mon_pause       = 0;
    mon_release     = 0;
    mon_release_cyc = -1;
    mon_done        = 0;
    stop_cyc        = -1;
    ops_at_stop     = 0;

    // Start the run and the batch
    step();
    run_start = 1'b1;
    step();
    run_start = 1'b0;
    if (wrapper_abort) fail_check("WRAPPER_ABORT not cleared by a start");
    mon_on      = 1'b1;
    batch_start = 1'b1;
    step();
    batch_start = 1'b0;
    limit       = cyc + 4 * prog_ops(prog) + 200;

    // Place the stop and check where it landed
    if (kind != STOP_NONE) begin
      if (elem == AT_LAST_OP) begin
        while ((mon_ops < prog_ops(prog) || cyc - mon_last < offset) && mon_done == 0 && cyc < limit) step();
        if (mon_ops != prog_ops(prog) || cyc - mon_last != offset)
          fail_check($sformatf("stop placed %0d cycles after op %0d", cyc - mon_last, mon_ops - 1));
        if (TAIL && (state != ST_PAUSE || element != 5'(first_tail(prog))))
          fail_check($sformatf("stop placed in state %0d, element %0d", state, element));
      end else begin
        while (!(state == ST_PAUSE && element == 5'(elem)) && mon_done == 0 && cyc < limit) step();
        pause_start = cyc;
        while (cyc - pause_start < offset && mon_done == 0 && cyc < limit) step();
        if (state != ST_PAUSE || element != 5'(elem))
          fail_check($sformatf("stop placed in state %0d, element %0d", state, element));
      end
      stop_cyc    = cyc;
      ops_at_stop = mon_ops;
      if (kind == STOP_HOLD) begin
        hold     = 1'b1;
        hold_cyc = cyc;
        if (mon_fault_issue >= 0 && dropped(mon_fault_issue)) slot_fail[(mon_fault_issue+LAT)%32] = 16'h0;
      end else begin
        abort = 1'b1;
      end
      $display("[%s lane %0d] %s: stop in cycle %0d after op %0d, state %0d, element %0d", NAME, LANE,
               case_name, cyc - mon_last, mon_ops - 1, state, element);
      step();
      abort = 1'b0;
    end
    while (mon_done == 0 && cyc < limit) step();
    hold = 1'b0;
    repeat (LAT + 2) step();
    mon_on = 1'b0;

    // Apply the end-of-run rule: early while an op is to come or one issued in the last L cycles
    if (kind == STOP_NONE) begin
      expect_early = 1'b0;
      expect_ops   = prog_ops(prog);
    end else begin
      expect_early = ops_at_stop < prog_ops(prog) || stop_cyc - mon_last < MAXS;
      expect_ops   = ops_at_stop;
    end
    compared    = mon_fault_issue >= 0 && !(kind == STOP_HOLD && dropped(mon_fault_issue));
    expect_fail = (bad && compared) ? FAULTY_MAP : 16'h0;

    if (mon_done != 1) fail_check($sformatf("%0d batch_done pulses", mon_done));
    if (busy) fail_check("busy after batch_done");
    if (mon_ops != expect_ops) fail_check($sformatf("%0d ops issued, expected %0d", mon_ops, expect_ops));
    if (mon_release != 1) fail_check($sformatf("%0d RELEASE_ALL commands", mon_release));
    else if (mon_release_cyc - mon_last - 1 < LAT)
      fail_check($sformatf("RELEASE_ALL %0d cycles after the last op", mon_release_cyc - mon_last));
    if (mon_done_fail !== expect_fail || mon_done_early != expect_early || mon_done_list)
      fail_check($sformatf(
                 "ended %s (fail map %04h, early %0d, list stop %0d), expected %s (fail map %04h, early %0d)",
                 result_name(mon_done_fail, mon_done_early),
                 mon_done_fail,
                 mon_done_early,
                 mon_done_list,
                 result_name(expect_fail, expect_early),
                 expect_fail,
                 expect_early
                 ));
    if (wrapper_abort != (kind == STOP_HOLD)) fail_check("WRAPPER_ABORT wrong");
    if (kind == STOP_NONE && mon_pause != prog_pause(prog))
      fail_check($sformatf("pauses of %0d cycles, expected %0d", mon_pause, prog_pause(prog)));

    errors += case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("[%s lane %0d] case %s passed, %s", NAME, LANE, case_name,
               result_name(mon_done_fail, mon_done_early));
    end else begin
      failed++;
      $display("[%s lane %0d] case %s FAILED with %0d errors", NAME, LANE, case_name, case_errors);
    end
  endtask

  // Run a stop with both kinds on a faulty and a good memory
  task automatic run_stops(input int prog, input int elem, input int offset);
    for (int kind = STOP_ABORT; kind <= STOP_HOLD; kind++) begin
      run_case(prog, 1'b1, kind, elem, offset);
      run_case(prog, 1'b0, kind, elem, offset);
    end
  endtask

  initial begin
    finished    = 0;
    errors      = 0;
    passed      = 0;
    failed      = 0;
    mon_on      = 0;
    faulty      = 0;
    hold_cyc    = -1;
    cfg_algo    = 6'd32;
    run_start   = 1'b0;
    batch_start = 1'b0;
    abort       = 1'b0;
    hold        = 1'b0;
    ret_fail    = 16'h0;
    for (int slot = 0; slot < 32; slot++) begin
      slot_read[slot] = 1'b0;
      slot_fail[slot] = 16'h0;
    end
    wait (go);
    $display("[%s lane %0d] shape %0d, %0d words, L = %0d", NAME, LANE, SHAPE, WORDS, MAXS);
    if (!TAIL) begin
      // Stops at both sides of t + L, after a last read and after a last write
      for (int prog = PROG_READ_END; prog <= PROG_WRITE_END; prog++) begin
        run_case(prog, 1'b1, STOP_NONE, AT_LAST_OP, 0);
        run_case(prog, 1'b0, STOP_NONE, AT_LAST_OP, 0);
        run_stops(prog, AT_LAST_OP, MAXS - 1);
        run_stops(prog, AT_LAST_OP, MAXS);
      end
    end else begin
      // Stops around t + L in the first trailing pause and in every later one
      for (int prog = PROG_ONE_PAUSE; prog <= PROG_THREE_PAUSES; prog++) begin
        run_case(prog, 1'b1, STOP_NONE, AT_LAST_OP, 0);
        run_case(prog, 1'b0, STOP_NONE, AT_LAST_OP, 0);
        run_stops(prog, AT_LAST_OP, MAXS - 1);
        run_stops(prog, AT_LAST_OP, MAXS);
        for (int elem = 2; elem < prog_length(prog); elem++) run_stops(prog, elem, 5);
      end

      // Stops in pauses that a normal element follows, and in the closing one
      run_case(PROG_INNER_PAUSES, 1'b1, STOP_NONE, AT_LAST_OP, 0);
      run_case(PROG_INNER_PAUSES, 1'b0, STOP_NONE, AT_LAST_OP, 0);
      run_stops(PROG_INNER_PAUSES, 1, 5);
      run_stops(PROG_INNER_PAUSES, 2, 5);
      run_stops(PROG_INNER_PAUSES, AT_LAST_OP, MAXS - 1);
      run_stops(PROG_INNER_PAUSES, AT_LAST_OP, MAXS);
      run_stops(PROG_INNER_PAUSES, 4, 5);
    end
    $display("[%s lane %0d] done: %0d cases passed, %0d failed", NAME, LANE, passed, failed);
    finished = 1;
  end

endmodule
