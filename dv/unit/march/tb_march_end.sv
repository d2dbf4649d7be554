// Closing pause unit lane

module tb_march_tail_lane #(
    parameter int MAXS = 1,
    parameter int BASE = 0,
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

  // From store element BASE on, the program is up(w0), down(r0) and a pause of PAUSE_CYCLES
  // marked LAST, run on S32
  localparam int SHAPE = 2;
  localparam int NMEM = 2;
  localparam int LAT = MAXS + 3;
  localparam int WORDS = 256;
  localparam int OPS = 2 * WORDS;
  localparam int PAUSE_CYCLES = 3 * MAXS + 8;
  localparam logic [5:0] ALGO_STORE = 6'(32 + BASE);
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] CMD_RELEASE_ALL = 3'd2;
  localparam logic [2:0] ST_PAUSE = 3'd4;
  localparam logic [15:0] FAULTY_MAP = 16'h0001;
  localparam int MAX_PRINT = 8;

  // Controller under test
  logic         run_start;
  logic         batch_start;
  logic [ 15:0] batch_mask;
  logic         abort;
  logic         hold;
  logic         batch_done;
  logic [ 15:0] batch_fail;
  logic         batch_early;
  logic         list_stop;
  logic         busy;
  logic [  2:0] state;
  logic         wrapper_abort;
  logic [  1:0] sp_op;
  logic [ 10:0] sp_addr;
  logic [ 15:0] ret_fail;

  wm_ctrl #(
      .SHAPE (SHAPE),
      .NMEM  (NMEM),
      .MAXS  (MAXS),
      .REPAIR(0)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_algo        (ALGO_STORE),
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
      .batch_mask      (batch_mask),
      .abort           (abort),
      .hold            (hold),
      .batch_done      (batch_done),
      .batch_checked   (),
      .batch_fail      (batch_fail),
      .batch_early     (batch_early),
      .list_stop       (list_stop),
      .busy            (busy),
      .state           (state),
      .element         (),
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
      .repair_status   ()
  );

  // Random numbers from a fixed seed
  int unsigned rng_state = SEED;

  function automatic int unsigned rnd();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state >> 8;
  endfunction

  int    case_errors;
  string case_name;

  task automatic fail_check(input string text);
    if (case_errors < MAX_PRINT) $display("[tail lane %0d] ERROR %s: %s", LANE, case_name, text);
    case_errors++;
  endtask

  // Monitor and collar stub state
  longint         cyc;
  bit             mon_on;
  bit             faulty;
  int             mon_ops;
  longint         mon_last;
  int             mon_pause;
  int             mon_release;
  longint         mon_release_cyc;
  int             mon_done;
  longint         mon_done_cyc;
  logic   [ 15:0] mon_done_fail;
  logic           mon_done_early;
  logic           mon_done_list;
  bit             slot_read       [32];
  logic   [ 15:0] slot_fail       [32];

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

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
          if ((sp_op == OP_READ) != (mon_ops >= WORDS))
            fail_check($sformatf("op %0d is a %s", mon_ops, sp_op == OP_READ ? "read" : "write"));
          if (sp_op == OP_READ) begin
            slot_read[(cyc+LAT)%32] = 1'b1;
            slot_fail[(cyc+LAT)%32] = (faulty && mon_ops == OPS - 1) ? FAULTY_MAP & batch_mask : 16'h0;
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

  // Run one batch with a stop seen `offset` cycles after the last op's issue, -1 for none.
  // by_hold keeps the stop up to the end of the batch as a wrapper hold does.
  task automatic run_case(input bit bad, input int offset, input bit by_hold);
    logic   [15:0] expect_fail;
    bit            expect_early;
    longint        limit;

    string         memory;
    string         stop;

    // Name the case
    memory = bad ? "faulty" : "good";
    stop   = by_hold ? "hold" : "abort";
    if (offset >= 0) stop = $sformatf("%s at t+%0d", stop, offset);
    else stop = "no stop";
    case_errors = 0;
    case_name   = $sformatf("%s memory, %s", memory, stop);
    faulty          = bad;
    batch_mask      = 16'h0003;
    mon_ops         = 0;
    mon_last        = -1;
    mon_pause       = 0;
    mon_release     = 0;
    mon_release_cyc = -1;
    mon_done        = 0;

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
    limit       = cyc + 4 * OPS;

    // Stop in the closing pause or in the drain after it
    if (offset >= 0) begin
      while ((mon_ops < OPS || cyc - mon_last < offset) && mon_done == 0 && cyc < limit) step();
      if (mon_ops != OPS || cyc - mon_last != offset)
        fail_check($sformatf("stop placed %0d cycles after op %0d", cyc - mon_last, mon_ops - 1));
      if (by_hold) hold = 1'b1;
      else abort = 1'b1;
      step();
      abort = 1'b0;
    end
    while (mon_done == 0 && cyc < limit) step();
    hold = 1'b0;
    repeat (LAT + 2) step();
    mon_on = 1'b0;

    // Expect an early end only for a stop before t + L
    expect_early = offset >= 0 && offset < MAXS;
    expect_fail  = bad ? FAULTY_MAP & batch_mask : 16'h0;
    if (mon_done != 1) fail_check($sformatf("%0d batch_done pulses", mon_done));
    if (busy) fail_check("busy after batch_done");
    if (mon_ops != OPS) fail_check($sformatf("%0d of %0d ops issued", mon_ops, OPS));
    if (mon_release != 1) fail_check($sformatf("%0d RELEASE_ALL commands", mon_release));
    else if (mon_release_cyc - mon_last - 1 < LAT)
      fail_check($sformatf("RELEASE_ALL %0d cycles after the last op", mon_release_cyc - mon_last));
    if (mon_done_fail !== expect_fail)
      fail_check($sformatf("batch_fail %04h, expected %04h", mon_done_fail, expect_fail));
    if (mon_done_early != expect_early || mon_done_list)
      fail_check($sformatf(
                 "early %0d, list stop %0d, expected early %0d", mon_done_early, mon_done_list, expect_early
                 ));
    if (wrapper_abort != (offset >= 0 && by_hold)) fail_check("WRAPPER_ABORT wrong");

    // A stop may end the pause early, an unstopped pause runs in full
    if (offset < 0 && mon_pause != PAUSE_CYCLES)
      fail_check($sformatf("pause of %0d cycles, expected %0d", mon_pause, PAUSE_CYCLES));
    if (offset >= 0 && mon_pause > PAUSE_CYCLES)
      fail_check($sformatf("pause of %0d cycles, at most %0d", mon_pause, PAUSE_CYCLES));

    errors += case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("[tail lane %0d] case %s passed (early %0d, fail map %04h)", LANE, case_name,
               mon_done_early, mon_done_fail);
    end else begin
      failed++;
      $display("[tail lane %0d] case %s FAILED with %0d errors", LANE, case_name, case_errors);
    end
  endtask

  initial begin
    finished    = 0;
    errors      = 0;
    passed      = 0;
    failed      = 0;
    mon_on      = 0;
    faulty      = 0;
    run_start   = 1'b0;
    batch_start = 1'b0;
    batch_mask  = 16'h0;
    abort       = 1'b0;
    hold        = 1'b0;
    ret_fail    = 16'h0;
    for (int slot = 0; slot < 32; slot++) begin
      slot_read[slot] = 1'b0;
      slot_fail[slot] = 16'h0;
    end
    wait (go);
    $display("[tail lane %0d] L = %0d, closing pause of %0d cycles", LANE, MAXS, PAUSE_CYCLES);
    run_case(1'b1, -1, 1'b0);
    run_case(1'b0, -1, 1'b0);
    run_case(1'b1, MAXS - 1, 1'b0);
    run_case(1'b0, MAXS - 1, 1'b0);
    run_case(1'b0, MAXS - 1, 1'b1);
    run_case(1'b0, MAXS, 1'b0);
    run_case(1'b1, MAXS, 1'b1);
    run_case(1'b0, MAXS, 1'b1);
    run_case(1'b0, PAUSE_CYCLES - 1, 1'b0);
    run_case(1'b1, PAUSE_CYCLES + 1, 1'b1);
    $display("[tail lane %0d] done: %0d cases passed, %0d failed", LANE, passed, failed);
    finished = 1;
  end

endmodule
