// ROM controller unit lane

module tb_march_rom_lane #(
    parameter int NMEM = 1,
    parameter int MAXS = 1,
    parameter int LANE = 0,
    parameter int SEED = 1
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

  // Take the expected values from the ROM test specification, not from the RTL
  localparam int SHAPE = 3;
  localparam int LAT = MAXS + 3;
  localparam int WORDS = 2048;
  localparam int ROW_BITS = 8;
  localparam int COLUMN_BITS = 3;
  localparam int READS = 2 * WORDS;
  localparam int BOUND = 2 * WORDS + 8 * 3;
  localparam int CHECK_ELEMENT = 2;
  localparam logic [5:0] ALGO_ROM = 6'd4;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] CMD_ENABLE = 3'd1;
  localparam logic [2:0] CMD_RELEASE_ALL = 3'd2;
  localparam logic [2:0] CMD_SIGCHECK = 3'd3;
  localparam logic [2:0] ST_STOPPED = 3'd6;
  localparam logic [15:0] LANE_MASK = 16'((1 << NMEM) - 1);
  localparam int SLOT_NONE = 0;
  localparam int SLOT_READ = 1;
  localparam int SLOT_CHECK = 2;
  localparam int MAX_PRINT = 8;

  // Controller under test
  logic [  5:0] cfg_algo;
  logic         cfg_stop_on_fail;
  logic         cfg_stop_at_en;
  logic [ 15:0] cfg_diag_start;
  logic [ 18:0] cfg_stop_at;
  logic         run_start;
  logic         batch_start;
  logic [ 15:0] batch_mask;
  logic         abort;
  logic         batch_done;
  logic [ 15:0] batch_fail;
  logic         batch_early;
  logic         list_stop;
  logic         busy;
  logic [  2:0] state;
  logic [  1:0] sp_op;
  logic [ 10:0] sp_addr;
  logic         sp_x;
  logic         sp_y;
  logic [127:0] iosel;
  logic [ 15:0] ret_fail;
  logic         fifo_pop;
  logic [ 18:0] diag_head;
  logic         diag_head_valid;
  logic [ 15:0] diag_map;
  logic [  2:0] diag_count;
  logic         diag_overflow;
  logic         diag_stopped;
  logic         diag_filled;
  logic [ 15:0] diag_dropped;
  logic         fail_evt;
  logic         readout_go;
  logic [  3:0] readout_collar;
  logic [  1:0] readout_window;
  logic         readout_busy;
  logic [ 31:0] readout_data;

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
      .cfg_stop_on_fail(cfg_stop_on_fail),
      .cfg_stop_at_en  (cfg_stop_at_en),
      .cfg_pause_shift (4'd0),
      .cfg_pause       (16'h0100),
      .cfg_diag_start  (cfg_diag_start),
      .cfg_stop_at     (cfg_stop_at),
      .cfg_repair      (1'b0),
      .run_start       (run_start),
      .batch_start     (batch_start),
      .batch_mask      (batch_mask),
      .abort           (abort),
      .hold            (1'b0),
      .batch_done      (batch_done),
      .batch_checked   (),
      .batch_fail      (batch_fail),
      .batch_early     (batch_early),
      .list_stop       (list_stop),
      .busy            (busy),
      .state           (state),
      .element         (),
      .wrapper_abort   (),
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
      .ret_bit0        ('0),
      .fifo_pop        (fifo_pop),
      .diag_head       (diag_head),
      .diag_head_valid (diag_head_valid),
      .diag_map        (diag_map),
      .diag_count      (diag_count),
      .diag_overflow   (diag_overflow),
      .diag_stopped    (diag_stopped),
      .diag_filled     (diag_filled),
      .diag_dropped    (diag_dropped),
      .overflow_evt    (),
      .fail_evt        (fail_evt),
      .readout_go      (readout_go),
      .readout_collar  (readout_collar),
      .readout_window  (readout_window),
      .readout_busy    (readout_busy),
      .readout_data    (readout_data),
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

  // Logical address of count n in fast-row order, a = {r, s} with r = n[7:0], s = n[10:8]
  function automatic int fast_row_address(input int n);
    int row;
    int column;
    row    = n % (1 << ROW_BITS);
    column = n >> ROW_BITS;
    return (row << COLUMN_BITS) | column;
  endfunction

  // Expected address of read i of ROM read, ascending then descending
  function automatic int expected_address(input int index);
    return index < WORDS ? fast_row_address(index) : fast_row_address(READS - 1 - index);
  endfunction

  int    case_errors;
  string case_name;

  task automatic fail_check(input string text);
    if (case_errors < MAX_PRINT) $display("[rom lane %0d] ERROR %s: %s", LANE, case_name, text);
    case_errors++;
  endtask

  // Monitor and collar stub state
  longint         cyc;
  bit             mon_on;
  int             mon_reads;
  longint         mon_first;
  longint         mon_last;
  int             mon_checks;
  longint         mon_check_cyc;
  int             mon_release;
  longint         mon_release_cyc;
  logic   [ 15:0] mon_enabled;
  int             mon_done;
  longint         mon_done_cyc;
  logic   [ 15:0] mon_done_fail;
  logic           mon_done_early;
  logic           mon_done_list;
  int             mon_fail_evts;
  longint         mon_stopped_cyc;
  logic   [ 15:0] mask_q;
  logic   [ 15:0] check_fail;
  int             slot_kind       [32];
  logic   [ 15:0] slot_fail       [32];
  bit             misr_on;
  logic   [ 31:0] misr            [16];
  logic   [127:0] iosel_hist      [16];
  bit             abort_at_check;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  always @(negedge clk) begin
    logic [15:0] fail_now;
    int          gap;

    // Return fails as the ROM collars would: the scheduled value in a read or check
    // slot, and in every other slot whatever the MISR shows through iosel
    iosel_hist[cyc%16] = iosel;
    if (slot_kind[cyc%32] != SLOT_NONE) begin
      fail_now = slot_fail[cyc%32];
    end else if (misr_on) begin
      fail_now = 16'h0;
      for (int collar = 0; collar < NMEM; collar++)
      fail_now[collar] = |(misr[collar] & iosel_hist[(cyc-(LAT-1))%16][31:0]);
    end else begin
      fail_now = 16'(rnd()) & LANE_MASK;
    end
    slot_kind[cyc%32] = SLOT_NONE;
    slot_fail[cyc%32] = 16'h0;
    ret_fail          = fail_now;

    if (mon_on && rst_n) begin
      if (state == ST_STOPPED && mon_stopped_cyc < 0) mon_stopped_cyc = cyc;
      if (fail_evt) mon_fail_evts++;
      case (sp_op)
        OP_CMD: begin
          case (sp_addr[6:4])
            CMD_ENABLE: begin
              if (mon_first >= 0) fail_check("ENABLE after the first read");
              if (sp_addr[3:0] >= NMEM || !mask_q[sp_addr[3:0]])
                fail_check($sformatf("ENABLE of collar %0d outside the batch", sp_addr[3:0]));
              if (mon_enabled[sp_addr[3:0]]) fail_check("collar enabled twice");
              mon_enabled[sp_addr[3:0]] = 1'b1;
            end
            CMD_RELEASE_ALL: begin
              mon_release++;
              mon_release_cyc = cyc;
            end
            CMD_SIGCHECK: begin
              mon_checks++;
              mon_check_cyc = cyc;
              if (mon_reads != READS)
                fail_check($sformatf("SIGCHECK after %0d of %0d reads", mon_reads, READS));
              if (mon_last < 0 || cyc <= mon_last) fail_check("SIGCHECK not after the last read");
              if (mon_release > 0) fail_check("SIGCHECK after RELEASE_ALL");
              slot_kind[(cyc+LAT)%32] = SLOT_CHECK;
              slot_fail[(cyc+LAT)%32] = check_fail;
            end
            default: fail_check($sformatf("unexpected command %03h", sp_addr));
          endcase
        end
        OP_READ: begin
          if (mon_release > 0) fail_check("read after RELEASE_ALL");
          if (mon_checks > 0) fail_check("read after SIGCHECK");
          if (mon_reads >= READS) begin
            fail_check($sformatf("read %0d beyond the %0d of ROM read", mon_reads, READS));
          end else begin
            if (sp_addr != 11'(expected_address(mon_reads)))
              fail_check(
                  $sformatf(
                  "read %0d at %03h, expected %03h", mon_reads, sp_addr, expected_address(mon_reads)
                  ));
            if (sp_x || sp_y)
              fail_check($sformatf("read %0d with class values x%0d y%0d", mon_reads, sp_x, sp_y));
            if (mon_last >= 0) begin
              gap = int'(cyc - mon_last - 1);
              if (mon_reads == WORDS && gap > 2)
                fail_check($sformatf("%0d idle cycles between the elements, limit 2", gap));
              else if (mon_reads != WORDS && gap != 0)
                fail_check($sformatf("%0d idle cycles before read %0d", gap, mon_reads));
            end
          end
          if (mon_first < 0) mon_first = cyc;
          mon_last = cyc;
          mon_reads++;
          slot_kind[(cyc+LAT)%32] = SLOT_READ;
          slot_fail[(cyc+LAT)%32] = 16'h0;
        end
        OP_WRITE: fail_check($sformatf("write to %03h on a ROM controller", sp_addr));
        default:  ;
      endcase
      // Abort in the cycle after the last read, where the check would be formed
      if (abort_at_check) abort = sp_op == OP_READ && mon_reads == READS;
      if (batch_done) begin
        mon_done++;
        mon_done_cyc   = cyc;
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

  task automatic wait_until_done(input longint limit);
    longint start;
    start = cyc;
    while (mon_done == 0 && cyc - start < limit) step();
    if (mon_done == 0) fail_check($sformatf("no batch_done within %0d cycles", limit));
  endtask

  // Sweep one readout window and compare it with the collar's MISR
  task automatic check_readout(input int collar, input int window);
    logic [31:0] expected;
    readout_collar = 4'(collar);
    readout_window = 2'(window);
    readout_go     = 1'b1;
    step();
    readout_go = 1'b0;
    if (!readout_busy) fail_check("readout did not start");
    for (int wait_cyc = 0; wait_cyc < 40 * LAT && readout_busy; wait_cyc++) step();
    expected = window == 0 ? misr[collar] : 32'h0;
    if (readout_busy) fail_check("readout did not finish");
    else if (readout_data !== expected)
      fail_check($sformatf(
                 "readout collar %0d window %0d: %08h, expected %08h",
                 collar,
                 window,
                 readout_data,
                 expected
                 ));
  endtask

  // Run one batch. failing makes the check fail on some collars of the batch, stop_read is
  // the index of the read named by STOP_AT, abort_read the number of reads before an abort
  // and check_offset the cycles from the check's issue to an abort, each -1 for none.
  task automatic run_case(input string name, input bit failing, input int diag_start,
                          input bit stop_on_fail, input int stop_read, input int abort_read,
                          input bit abort_check, input int check_offset = -1);
    bit            complete;
    bit            counted;
    bit            logged;
    logic   [15:0] expect_fail;
    longint        test_time;
    int            collar;
    longint        mon_start;

    case_errors = 0;
    case_name   = name;
    batch_mask  = 16'(rnd()) & LANE_MASK;
    if (batch_mask == 16'h0) batch_mask = 16'h1 << (rnd() % NMEM);
    mask_q     = batch_mask;
    check_fail = 16'h0;
    if (failing) begin
      check_fail = 16'(rnd()) & batch_mask;
      if (check_fail == 16'h0) check_fail = batch_mask & ~(batch_mask - 16'h1);
    end
    cfg_algo         = ALGO_ROM;
    cfg_diag_start   = 16'(diag_start);
    cfg_stop_on_fail = stop_on_fail;
    cfg_stop_at_en   = stop_read >= 0;
    cfg_stop_at      = 19'h0;
    if (stop_read >= 0)
      cfg_stop_at = {3'd0, 5'(stop_read / WORDS), 11'(expected_address(stop_read))};
    abort_at_check  = abort_check;
    mon_reads       = 0;
    mon_first       = -1;
    mon_last        = -1;
    mon_checks      = 0;
    mon_check_cyc   = -1;
    mon_release     = 0;
    mon_release_cyc = -1;
    mon_enabled     = 16'h0;
    mon_done        = 0;
    mon_fail_evts   = 0;
    mon_stopped_cyc = -1;
    $display("[rom lane %0d] case %s: batch %04h, check fail map %04h", LANE, name, batch_mask,
             check_fail);

    // Start the run and the batch
    step();
    run_start = 1'b1;
    step();
    run_start = 1'b0;
    if (diag_count != 0 || diag_overflow || diag_filled || diag_stopped || diag_dropped != 0)
      fail_check("diagnosis state not cleared by a start");
    mon_on      = 1'b1;
    batch_start = 1'b1;
    step();
    batch_start = 1'b0;
    mon_start   = cyc;

    // Steer the batch
    if (stop_read >= 0) begin
      while (mon_stopped_cyc < 0 && mon_done == 0 && cyc - mon_start < 4 * BOUND) step();
      if (mon_stopped_cyc < 0) begin
        fail_check("never reached STOPPED");
      end else begin
        if (mon_reads != stop_read + 1)
          fail_check($sformatf("stopped after %0d reads, expected %0d", mon_reads, stop_read + 1));
        if (mon_stopped_cyc < mon_last + LAT) fail_check("STOPPED before the fail latency");
        step();
        if (!diag_stopped) fail_check("DIAG_STATUS.STOPPED not set");
        for (int c = 0; c < 16; c++) misr[c] = 32'(rnd()) ^ (32'(rnd()) << 16);
        misr_on = 1'b1;
        collar  = int'(rnd() % NMEM);
        check_readout(collar, 0);
        check_readout(collar, 1);
        check_readout(int'(rnd() % NMEM), 0);
        misr_on = 1'b0;
        if (mon_reads != stop_read + 1) fail_check("reads issued while stopped");
        abort = 1'b1;
        step();
        abort = 1'b0;
      end
    end else if (abort_read >= 0) begin
      while (mon_reads < abort_read && mon_done == 0 && cyc - mon_start < 4 * BOUND) step();
      abort = 1'b1;
      step();
      abort = 1'b0;
    end else if (check_offset >= 0) begin
      while ((mon_checks == 0 || cyc - mon_check_cyc < check_offset) && mon_done == 0
             && cyc - mon_start < 4 * BOUND)
      step();
      if (mon_checks == 0 || cyc - mon_check_cyc != check_offset)
        fail_check($sformatf("abort placed %0d cycles after the check", cyc - mon_check_cyc));
      abort = 1'b1;
      step();
      abort = 1'b0;
    end
    wait_until_done(4 * BOUND);
    abort_at_check = 1'b0;
    repeat (LAT + 2) step();
    mon_on      = 1'b0;

    // Check the batch. An abort seen from L cycles after the check's issue lets it count.
    complete    = stop_read < 0 && abort_read < 0 && !abort_check;
    counted     = complete && (check_offset < 0 || check_offset >= MAXS);
    expect_fail = counted ? check_fail : 16'h0;
    logged      = counted && check_fail != 16'h0 && diag_start <= 1;
    if (mon_done != 1) fail_check($sformatf("%0d batch_done pulses", mon_done));
    if (busy) fail_check("busy after batch_done");
    if (mon_enabled != mask_q)
      fail_check($sformatf("enabled collars %04h, batch %04h", mon_enabled, mask_q));
    if (mon_release != 1) fail_check($sformatf("%0d RELEASE_ALL commands", mon_release));
    else if (mon_release_cyc <= mon_last || mon_done_cyc <= mon_release_cyc)
      fail_check("RELEASE_ALL out of order");
    if (mon_done_fail !== expect_fail)
      fail_check($sformatf("batch_fail %04h, expected %04h", mon_done_fail, expect_fail));
    if (mon_fail_evts != (expect_fail != 16'h0))
      fail_check($sformatf("%0d fail events, expected %0d", mon_fail_evts, expect_fail != 16'h0));
    if (complete) begin
      if (mon_reads != READS) fail_check($sformatf("%0d of %0d reads issued", mon_reads, READS));
      if (mon_checks != 1) fail_check($sformatf("%0d SIGCHECK commands, expected 1", mon_checks));
      else if (mon_release_cyc - mon_check_cyc - 1 < LAT)
        fail_check($sformatf(
                   "drain of %0d cycles after SIGCHECK, expected %0d",
                   mon_release_cyc - mon_check_cyc - 1,
                   LAT
                   ));
      if (mon_done_early == counted || mon_done_list)
        fail_check($sformatf(
                   "abort at check + %0d with L = %0d: early %0d, list stop %0d",
                   check_offset,
                   MAXS,
                   mon_done_early,
                   mon_done_list
                   ));
      test_time = mon_done_cyc - mon_first + 1;
      if (test_time > BOUND)
        fail_check($sformatf("test time %0d cycles, bound %0d", test_time, BOUND));
      $display("[rom lane %0d] %s: test time %0d cycles, bound %0d", LANE, name, test_time, BOUND);
    end else begin
      if (mon_checks != 0) fail_check($sformatf("%0d SIGCHECK commands after a stop", mon_checks));
      if (!mon_done_early || mon_done_list) fail_check("stopped batch not reported as an abort");
      if (abort_read >= 0 && mon_reads != abort_read)
        fail_check($sformatf("%0d reads before the abort, expected %0d", mon_reads, abort_read));
      if (abort_check && mon_reads != READS)
        fail_check($sformatf(
                   "%0d reads before the abort at the check, expected %0d", mon_reads, READS));
    end

    // Check the FIFO entry of the signature check
    if (diag_count != (logged ? 3'd1 : 3'd0))
      fail_check($sformatf("FIFO count %0d, expected %0d", diag_count, logged));
    if (diag_overflow || diag_filled || diag_dropped != 0) fail_check("FIFO overflow or fill");
    if (logged) begin
      if (!diag_head_valid) begin
        fail_check("FIFO head not valid");
      end else if (diag_head !== {3'd0, 5'(CHECK_ELEMENT), 11'd0} || diag_map !== check_fail) begin
        fail_check($sformatf(
                   "FIFO entry op %0d element %0d address %03h map %04h, expected 0 %0d 000 %04h",
                   diag_head[18:16],
                   diag_head[15:11],
                   diag_head[10:0],
                   diag_map,
                   CHECK_ELEMENT,
                   check_fail
                   ));
      end
      fifo_pop = 1'b1;
      step();
      fifo_pop = 1'b0;
    end
    if (diag_head_valid) fail_check("FIFO not empty after its entries");

    errors += case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("[rom lane %0d] case %s passed (%0d reads, %0d SIGCHECK)", LANE, name, mon_reads,
               mon_checks);
    end else begin
      failed++;
      $display("[rom lane %0d] case %s FAILED with %0d errors", LANE, name, case_errors);
    end
  endtask

  initial begin
    finished         = 0;
    errors           = 0;
    passed           = 0;
    failed           = 0;
    mon_on           = 0;
    misr_on          = 0;
    abort_at_check   = 0;
    cfg_algo         = ALGO_ROM;
    cfg_stop_on_fail = 1'b0;
    cfg_stop_at_en   = 1'b0;
    cfg_diag_start   = 16'd0;
    cfg_stop_at      = 19'd0;
    run_start        = 1'b0;
    batch_start      = 1'b0;
    batch_mask       = 16'h0;
    abort            = 1'b0;
    fifo_pop         = 1'b0;
    readout_go       = 1'b0;
    readout_collar   = 4'd0;
    readout_window   = 2'd0;
    ret_fail         = 16'h0;
    mask_q           = 16'h0;
    check_fail       = 16'h0;
    for (int slot = 0; slot < 32; slot++) begin
      slot_kind[slot] = SLOT_NONE;
      slot_fail[slot] = 16'h0;
    end
    for (int slot = 0; slot < 16; slot++) iosel_hist[slot] = '1;
    wait (go);
    run_case("pass", 1'b0, 0, 1'b0, -1, -1, 1'b0);
    run_case("failing check", 1'b1, int'(rnd() % 2), 1'b0, -1, -1, 1'b0);
    run_case("failing check, stop on fail", 1'b1, 1, 1'b1, -1, -1, 1'b0);
    run_case("failing check not logged", 1'b1, 2, 1'b0, -1, -1, 1'b0);
    run_case("stop at the last read", 1'b1, 0, 1'b0, READS - 1, -1, 1'b0);
    run_case("stop in element 0", 1'b1, 0, 1'b0, int'(rnd() % WORDS), -1, 1'b0);
    run_case("abort in element 1", 1'b1, 0, 1'b0, -1, WORDS + int'(rnd() % WORDS), 1'b0);
    run_case("abort at the check", 1'b1, 0, 1'b0, -1, -1, 1'b1);
    for (int offset = MAXS - 1; offset <= MAXS; offset++) begin
      run_case($sformatf("failing check, abort at t+%0d", offset), 1'b1, 0, 1'b0, -1, -1, 1'b0, offset);
      run_case($sformatf("passing check, abort at t+%0d", offset), 1'b0, 0, 1'b0, -1, -1, 1'b0, offset);
    end

    // Abort just before and as the counted check returns
    for (int offset = LAT - 1; offset <= LAT; offset++)
    run_case($sformatf("failing check, abort at t+%0d", offset), 1'b1, 0, 1'b0, -1, -1, 1'b0, offset);
    $display("[rom lane %0d] done: %0d cases passed, %0d failed", LANE, passed, failed);
    finished = 1;
  end

endmodule
