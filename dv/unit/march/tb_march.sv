// March controller unit testbench

// Read the 24 store words of a prog record, giving how many were read
function automatic int read_prog(input string line, output logic [19:0] words[24]);
  return $sscanf(
      line.substr(
          5, line.len() - 1
      ),
      "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
      words[0],
      words[1],
      words[2],
      words[3],
      words[4],
      words[5],
      words[6],
      words[7],
      words[8],
      words[9],
      words[10],
      words[11],
      words[12],
      words[13],
      words[14],
      words[15],
      words[16],
      words[17],
      words[18],
      words[19],
      words[20],
      words[21],
      words[22],
      words[23]
  );
endfunction

module tb_march_lane #(
    parameter int SHAPE = 0,
    parameter int NMEM  = 1,
    parameter int MAXS  = 1,
    parameter int LANE  = 0,
    parameter int SEED  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             go,
    input  logic [24*20-1:0] store_words,
    output logic             fetch_req,
    output logic [      5:0] fetch_addr,
    input  logic             fetch_gnt,
    input  logic             fetch_valid,
    input  logic [     19:0] fetch_data,
    output logic             finished,
    output int               errors,
    output int               passed,
    output int               failed
);

  localparam int LAT = MAXS + 3;
  localparam int DW = (SHAPE == 0) ? 72 : (SHAPE == 1) ? 128 : 32;
  localparam logic [127:0] DW_MASK = (DW == 128) ? '1 : ((128'h1 << DW) - 128'h1);
  localparam int KIND_R = 0;
  localparam int KIND_W = 1;
  localparam int KIND_P = 2;
  localparam int MODE_STREAM = 0;
  localparam int MODE_STOP_ON_FAIL = 1;
  localparam int MODE_STOP_AT = 2;
  localparam int MODE_ABORT = 3;
  localparam int MODE_HOLD = 4;
  localparam int MODE_FILL_AT_PAUSE = 5;
  localparam int MODE_ABORT_PAUSE = 6;
  localparam int MODE_POP = 7;
  localparam int MODE_END_ABORT = 8;
  localparam int MODE_END_HOLD = 9;
  localparam logic [1:0] OP_IDLE = 2'd0;
  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CMD = 2'd3;
  localparam logic [2:0] ST_PAUSE = 3'd4;
  localparam logic [2:0] ST_STOPPED = 3'd6;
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
  logic [  4:0] element;
  logic         wrapper_abort;
  logic [  1:0] sp_op;
  logic [ 10:0] sp_addr;
  logic         sp_x;
  logic         sp_y;
  logic [127:0] iosel;
  logic [ 15:0] ret_fail;
  logic         fifo_pop;
  logic         seq_pop;
  logic         mon_pop;
  logic [ 18:0] diag_head;
  logic         diag_head_valid;
  logic [ 15:0] diag_map;
  logic [  2:0] diag_count;
  logic         diag_overflow;
  logic         diag_stopped;
  logic         diag_filled;
  logic [ 15:0] diag_dropped;
  logic         overflow_evt;
  logic         fail_evt;
  logic         readout_go;
  logic [  3:0] readout_collar;
  logic [  1:0] readout_window;
  logic         readout_busy;
  logic [ 31:0] readout_data;

  assign fifo_pop = seq_pop | mon_pop;

  wm_ctrl #(
      .SHAPE(SHAPE),
      .NMEM (NMEM),
      .MAXS (MAXS)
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
      .overflow_evt    (overflow_evt),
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

  // Expected stream of one case
  int            ev_kind          [$];
  int            ev_elem          [$];
  int            ev_op            [$];
  int            ev_addr          [$];
  int            ev_x             [$];
  int            ev_y             [$];
  int            ev_cyc           [$];
  logic   [15:0] ev_fail          [$];
  longint        ev_issue         [$];
  int            case_shape;
  int            case_algo;
  int            case_order;
  int            case_bg;
  int            case_pause;
  int            case_shift;
  int            case_k;
  int            case_elements;
  int            case_ops;
  int            case_bound;
  int            case_pause_total;
  int            case_errors;
  string         case_name;

  // Cycles from the last op's issue to the stop of an end case
  int            end_offset;

  task automatic fail_check(input string text);
    if (case_errors < MAX_PRINT) $display("[lane %0d] ERROR %s: %s", LANE, case_name, text);
    case_errors++;
  endtask

  // Read an op stream file
  task automatic load_case(input string path, output bit ok);
    int           fd;
    string        line;
    int           elem;
    int           op;
    int           addr;
    int           x;
    int           y;
    int           cycles;
    int           count;
    logic  [19:0] prog     [24];
    bit           seen_cfg;
    bit           seen_end;
    ok = 0;
    ev_kind.delete();
    ev_elem.delete();
    ev_op.delete();
    ev_addr.delete();
    ev_x.delete();
    ev_y.delete();
    ev_cyc.delete();
    ev_fail.delete();
    ev_issue.delete();
    seen_cfg = 0;
    seen_end = 0;
    fd       = $fopen(path, "r");
    if (fd == 0) begin
      fail_check($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2 || line[0] == "#") continue;
      case (line[0])
        "c": begin
          count = $sscanf(
              line.substr(
                  4, line.len() - 1
              ),
              "%d %d %d %d %d %d %d %d",
              case_shape,
              case_algo,
              case_order,
              case_bg,
              case_pause,
              case_shift,
              case_k,
              case_elements
          );
          if (count != 8) fail_check("bad cfg record");
          seen_cfg = 1;
        end
        "p": begin
          count = read_prog(line, prog);
          if (count != 24) fail_check("bad prog record");
          for (int word = 0; word < 24; word++) begin
            if (prog[word] !== store_words[word*20+:20])
              fail_check($sformatf(
                         "prog word %0d is %05h, store holds %05h",
                         word,
                         prog[word],
                         store_words[word*20+:20]
                         ));
          end
        end
        "R", "W", "P": begin
          if (line[0] == "P") begin
            count = $sscanf(line.substr(2, line.len() - 1), "%d %d", elem, cycles);
            if (count != 2) fail_check("bad P record");
            op   = 0;
            addr = 0;
            x    = 0;
            y    = 0;
          end else begin
            count = $sscanf(line.substr(2, line.len() - 1), "%d %d %h %d %d", elem, op, addr, x, y);
            if (count != 5) fail_check("bad op record");
            cycles = 0;
          end
          ev_kind.push_back(line[0] == "R" ? KIND_R : line[0] == "W" ? KIND_W : KIND_P);
          ev_elem.push_back(elem);
          ev_op.push_back(op);
          ev_addr.push_back(addr);
          ev_x.push_back(x);
          ev_y.push_back(y);
          ev_cyc.push_back(cycles);
          ev_fail.push_back(16'h0);
          ev_issue.push_back(-1);
        end
        "e": begin
          count = $sscanf(line.substr(4, line.len() - 1), "%d %d", case_ops, case_bound);
          if (count != 2) fail_check("bad end record");
          seen_end = 1;
        end
        default: fail_check($sformatf("unknown record %s", line));
      endcase
    end
    $fclose(fd);
    if (!seen_cfg || !seen_end) fail_check("file lacks cfg or end");
    if (case_shape != SHAPE)
      fail_check($sformatf("shape %0d in a lane of shape %0d", case_shape, SHAPE));
    ok = seen_cfg && seen_end && case_shape == SHAPE;
  endtask

  // Monitor and return stub state
  bit             mon_on;
  int             mon_idx;
  longint         mon_prev;
  int             mon_prev_elem;
  int             mon_pause_seen;
  longint         mon_first;
  longint         mon_last;
  logic   [ 15:0] mon_enabled;
  int             mon_release;
  longint         mon_release_cyc;
  int             mon_done;
  longint         mon_done_cyc;
  logic   [ 15:0] mon_done_fail;
  logic           mon_done_early;
  logic           mon_done_list;
  int             mon_extra_ops;
  int             mon_overflow_evts;
  longint         mon_stopped_cyc;
  logic   [ 15:0] mask_q;
  logic   [ 15:0] ret_sched         [32];
  bit             ro_model_on;
  bit             pop_mode;
  int             pop_full;
  longint         pop_cyc           [ $];
  logic   [ 34:0] pop_head          [ $];
  int             ro_hold_len;
  logic   [127:0] ro_err            [16];
  logic   [127:0] iosel_hist        [16];
  longint         cyc;

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // Count overflow events at the edge that takes them
  initial mon_overflow_evts = 0;

  always @(posedge clk) begin
    if (mon_on && overflow_evt) mon_overflow_evts <= mon_overflow_evts + 1;
  end

  task automatic consume_pauses(output int pause_sum, output int pause_count);
    pause_sum   = 0;
    pause_count = 0;
    while (mon_idx < ev_kind.size() && ev_kind[mon_idx] == KIND_P) begin
      pause_sum += ev_cyc[mon_idx];
      pause_count++;
      mon_idx++;
    end
  endtask

  always @(negedge clk) begin
    logic [15:0] fail_now;
    int          pause_sum;
    int          pause_count;
    int          gap;

    // Return fail bits as the collars would
    fail_now           = ret_sched[cyc%32];
    ret_sched[cyc%32]  = 16'h0;
    iosel_hist[cyc%16] = iosel;
    if (ro_model_on) begin
      for (int collar = 0; collar < NMEM; collar++) begin
        fail_now[collar] = |(ro_err[collar] & iosel_hist[(cyc-(LAT-1))%16]);
      end
    end
    ret_fail = fail_now;

    // Pop while the run goes on, also in cycles that log into a full FIFO
    mon_pop  = 1'b0;
    if (pop_mode && mon_on && diag_count != 0
        && ((diag_count == 3'd4 && (fail_now & mask_q) != 0) || rnd() % 16 == 0)) begin
      mon_pop = 1'b1;
      if (diag_count == 3'd4 && (fail_now & mask_q) != 0) pop_full++;
      pop_cyc.push_back(cyc);
      pop_head.push_back({diag_head, diag_map});
    end

    // Hold every readout bit for the fail latency
    if (ro_model_on) begin
      if ((iosel & DW_MASK) != (iosel_hist[(cyc-1)%16] & DW_MASK)) begin
        if ($onehot(iosel_hist[(cyc-1)%16] & DW_MASK) && ro_hold_len != LAT)
          fail_check($sformatf("readout bit held %0d cycles, expected %0d", ro_hold_len, LAT));
        if ((iosel & DW_MASK) != DW_MASK && !$onehot0(iosel & DW_MASK))
          fail_check("readout iosel not one-hot");
        ro_hold_len = 1;
      end else begin
        ro_hold_len++;
      end
    end

    if (mon_on && rst_n) begin
      if (state == ST_STOPPED && mon_stopped_cyc < 0) mon_stopped_cyc = cyc;
      case (sp_op)
        OP_CMD: begin
          if (sp_addr[6:4] == 3'd1) begin
            if (mon_first >= 0) fail_check("ENABLE after the first read or write");
            if (sp_addr[3:0] >= NMEM || !mask_q[sp_addr[3:0]])
              fail_check($sformatf("ENABLE of collar %0d outside the batch", sp_addr[3:0]));
            if (mon_enabled[sp_addr[3:0]]) fail_check("collar enabled twice");
            mon_enabled[sp_addr[3:0]] = 1'b1;
          end else if (sp_addr[6:4] == 3'd2) begin
            mon_release++;
            mon_release_cyc = cyc;
          end else begin
            fail_check($sformatf("unexpected command %03h", sp_addr));
          end
        end
        OP_READ, OP_WRITE: begin
          consume_pauses(pause_sum, pause_count);
          case_pause_total += pause_sum;
          if (mon_release > 0) fail_check("read or write after RELEASE_ALL");
          if (mon_idx >= ev_kind.size()) begin
            mon_extra_ops++;
            fail_check($sformatf("op %0d beyond the expected stream at cycle %0d", sp_op, cyc));
          end else begin
            if ((sp_op == OP_READ) != (ev_kind[mon_idx] == KIND_R)
                || sp_addr != ev_addr[mon_idx][10:0]
                || sp_x != ev_x[mon_idx][0] || sp_y != ev_y[mon_idx][0])
              fail_check($sformatf(
                         "op %0d: seen %s %03h x%0d y%0d, expected %s %0d.%0d %03h x%0d y%0d",
                         mon_idx,
                         sp_op == OP_READ ? "R" : "W",
                         sp_addr,
                         sp_x,
                         sp_y,
                         ev_kind[mon_idx] == KIND_R ? "R" : "W",
                         ev_elem[mon_idx],
                         ev_op[mon_idx],
                         ev_addr[mon_idx],
                         ev_x[mon_idx],
                         ev_y[mon_idx]
                         ));
            if (mon_prev < 0) begin
              mon_first = cyc;
            end else begin
              gap = int'(cyc - mon_prev - 1);
              if (pause_count == 0 && ev_elem[mon_idx] == mon_prev_elem) begin
                if (gap != 0)
                  fail_check($sformatf("%0d idle cycles inside element %0d", gap, ev_elem[mon_idx]
                             ));
              end else if (gap > pause_sum + 2 * (pause_count + 1)) begin
                fail_check($sformatf(
                           "%0d idle cycles before element %0d, limit %0d",
                           gap,
                           ev_elem[mon_idx],
                           pause_sum + 2 * (pause_count + 1)
                           ));
              end
              if (pause_count != 0 && mon_pause_seen != pause_sum)
                fail_check($sformatf(
                           "pause before element %0d lasted %0d cycles, expected %0d",
                           ev_elem[mon_idx],
                           mon_pause_seen,
                           pause_sum
                           ));
            end
            ev_issue[mon_idx] = cyc;
            if (ev_kind[mon_idx] == KIND_R && (ev_fail[mon_idx] & mask_q) != 16'h0)
              ret_sched[(cyc+LAT)%32] = ev_fail[mon_idx] & mask_q;
            mon_prev       = cyc;
            mon_prev_elem  = ev_elem[mon_idx];
            mon_pause_seen = 0;
            mon_last       = cyc;
            mon_idx++;
          end
        end
        default: ;
      endcase
      if (state == ST_PAUSE) mon_pause_seen++;
      if (batch_done) begin
        mon_done++;
        mon_done_cyc   = cyc;
        mon_done_fail  = batch_fail;
        mon_done_early = batch_early;
        mon_done_list  = list_stop;
      end
    end
  end

  // Pick reads to fail
  function automatic int next_read(input int from);
    for (int idx = from; idx < ev_kind.size(); idx++) begin
      if (ev_kind[idx] == KIND_R) return idx;
    end
    return -1;
  endfunction

  function automatic logic [15:0] random_map(input logic [15:0] mask);
    logic [15:0] map;
    map = 16'(rnd()) & mask;
    if (map == 16'h0) map = mask & ~(mask - 16'h1);
    return map;
  endfunction

  // Count the reads before an op
  function automatic int count_reads(input int upto);
    int count = 0;
    for (int idx = 0; idx < upto && idx < ev_kind.size(); idx++)
    if (ev_kind[idx] == KIND_R) count++;
    return count;
  endfunction

  // Fail a number of distinct reads before an op
  task automatic fail_reads_before(input int upto, input int number, input logic [15:0] mask);
    int reads[$];
    int pos;
    for (int idx = 0; idx < upto; idx++) if (ev_kind[idx] == KIND_R) reads.push_back(idx);
    for (int pick = 0; pick < number && reads.size() > 0; pick++) begin
      pos                 = int'(rnd() % reads.size());
      ev_fail[reads[pos]] = random_map(mask);
      reads.delete(pos);
    end
  endtask

  // Mid-element op index with the next span ops in the same element
  function automatic int pick_inner(input int span);
    int idx;
    for (int tries = 0; tries < 1000; tries++) begin
      idx = next_read(int'(rnd() % ev_kind.size()));
      if (idx > 0 && idx + span < ev_kind.size() && ev_elem[idx+span] == ev_elem[idx]
          && ev_kind[idx+span] != KIND_P)
        return idx;
    end
    return -1;
  endfunction

  // Replay logged fails and pops through a four-entry FIFO
  task automatic replay_pops(ref int logged[$], output int drops);
    int     model    [$];
    int     pop_pos;
    int     fail_pos;
    longint now;
    longint fail_at;
    bit     pop;
    bit     push;
    drops    = 0;
    pop_pos  = 0;
    fail_pos = 0;
    while (pop_pos < pop_cyc.size() || fail_pos < logged.size()) begin
      fail_at = fail_pos < logged.size() ? ev_issue[logged[fail_pos]] + LAT : -1;
      if (pop_pos < pop_cyc.size() && (fail_at < 0 || pop_cyc[pop_pos] <= fail_at))
        now = pop_cyc[pop_pos];
      else now = fail_at;
      pop  = pop_pos < pop_cyc.size() && pop_cyc[pop_pos] == now;
      push = fail_at == now;
      if (pop) begin
        if (model.size() == 0) begin
          fail_check($sformatf("pop at cycle %0d of an empty FIFO", now));
        end else if (pop_head[pop_pos] !== {
                       3'(ev_op[model[0]]),
                       5'(ev_elem[model[0]]),
                       11'(ev_addr[model[0]]),
                       ev_fail[model[0]] & mask_q
                     }) begin
          fail_check($sformatf(
                     "popped %09h at cycle %0d, expected op %0d element %0d address %03h",
                     pop_head[pop_pos],
                     now,
                     ev_op[model[0]],
                     ev_elem[model[0]],
                     ev_addr[model[0]]
                     ));
        end
        if (model.size() != 0) void'(model.pop_front());
        pop_pos++;
      end
      if (push) begin
        if (model.size() < 4) model.push_back(logged[fail_pos]);
        else drops++;
        fail_pos++;
      end
    end
    logged = model;
  endtask

  // Wait for the batch to finish
  task automatic wait_done(input longint limit);
    longint start;
    start = cyc;
    while (mon_done == 0 && cyc - start < limit) begin
      @(negedge clk);
      #1;
    end
    if (mon_done == 0) fail_check($sformatf("no batch_done within %0d cycles", limit));
  endtask

  // Run one case in one mode
  task automatic run_case(input string file, input int mode);
    string         dir;
    string         path;
    bit            ok;
    int            first_logged;
    int            failing       [$];
    int            logged        [$];
    int            expect_count;
    int            expect_drop;
    bit            expect_fill;
    logic   [15:0] expect_fail;
    int            target;
    int            idx;
    int            inflight;
    int            window;
    int            collar;
    longint        limit;
    longint        test_time;
    longint        run_begin;
    int            overflow_base;
    logic   [31:0] expect_data;
    string         mode_name;

    case_errors = 0;
    case_pause_total = 0;
    mode_name = mode == MODE_STREAM ? "stream" : mode == MODE_STOP_ON_FAIL ? "stop-on-fail" :
        mode == MODE_STOP_AT ? "stop-at" : mode == MODE_ABORT ? "abort" :
        mode == MODE_HOLD ? "hold" : mode == MODE_FILL_AT_PAUSE ? "fill-at-pause" :
        mode == MODE_ABORT_PAUSE ? "abort-in-pause" : mode == MODE_POP ? "pop-during-run" :
        $sformatf("%s at t+%0d", mode == MODE_END_ABORT ? "abort" : "hold", end_offset);
    case_name = {file, " ", mode_name};
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    path = {dir, "/", file};
    load_case(path, ok);
    if (!ok) begin
      failed++;
      errors += case_errors;
      $display("[lane %0d] case %s FAILED (not loaded)", LANE, case_name);
      return;
    end

    // Choose the batch and the fails
    batch_mask = 16'(rnd()) & 16'((1 << NMEM) - 1);
    if (batch_mask == 16'h0) batch_mask = 16'h1 << (rnd() % NMEM);
    mask_q           = batch_mask;
    cfg_stop_on_fail = 1'b0;
    cfg_stop_at_en   = 1'b0;
    cfg_stop_at      = 19'h0;
    cfg_diag_start   = 16'd0;
    target           = -1;
    inflight         = -1;
    case (mode)
      MODE_STOP_ON_FAIL: begin
        cfg_stop_on_fail = 1'b1;
        cfg_diag_start   = 16'd2;
        for (int tries = 0; tries < 100 && (target < 0 || count_reads(target) < 8); tries++)
        target = pick_inner(LAT + 1);
        inflight = next_read(target + 1);
        if (target < 0 || count_reads(target) < 8 || inflight - target >= LAT)
          fail_check("no place for a fill");
        else fail_reads_before(target, 4, batch_mask);
        ev_fail[target]   = random_map(batch_mask);
        ev_fail[inflight] = random_map(batch_mask);
        idx               = next_read(target + LAT + 2);
        if (idx >= 0) ev_fail[idx] = random_map(batch_mask);
      end
      MODE_POP: begin
        idx = next_read(int'(rnd() % (ev_kind.size() / 2)));
        for (int pick = 0; pick < 14 && idx >= 0; pick++) begin
          ev_fail[idx] = random_map(batch_mask);
          idx          = next_read(idx + 1);
        end
        for (int pick = 0; pick < 6; pick++) begin
          idx = next_read(int'(rnd() % ev_kind.size()));
          if (idx >= 0) ev_fail[idx] = random_map(batch_mask);
        end
        pop_cyc.delete();
        pop_head.delete();
        pop_full = 0;
        pop_mode = 1'b1;
      end
      MODE_FILL_AT_PAUSE, MODE_ABORT_PAUSE: begin
        idx = 0;
        while (idx < ev_kind.size() && ev_kind[idx] != KIND_P) idx++;
        target = idx;
        if (mode == MODE_FILL_AT_PAUSE) begin
          cfg_stop_on_fail = 1'b1;
          target           = idx - 1;
          while (target > 0 && ev_kind[target] != KIND_R) target--;
          ev_fail[target] = random_map(batch_mask);
          if (count_reads(target) < 3) fail_check("too few reads before the pause");
          else fail_reads_before(target, 3, batch_mask);
          idx = next_read(target + 1);
          if (idx >= 0) ev_fail[idx] = random_map(batch_mask);
        end
      end
      default: begin
        for (int pick = 0; pick < 7; pick++) begin
          idx = next_read(int'(rnd() % ev_kind.size()));
          if (idx >= 0) ev_fail[idx] = random_map(batch_mask);
        end
        idx = ev_kind.size() - 1;
        while (idx > 0 && ev_kind[idx] != KIND_R) idx--;
        if (idx >= 0 && ev_kind[idx] == KIND_R) ev_fail[idx] = random_map(batch_mask);
        cfg_diag_start = 16'(rnd() % 4);
        if (mode == MODE_STOP_AT) begin
          for (int tries = 0; tries < 100 && (target < 0 || ev_op[target] == 0); tries++)
          target = pick_inner(1);
          cfg_stop_at_en = 1'b1;
          cfg_stop_at    = {3'(ev_op[target]), 5'(ev_elem[target]), 11'(ev_addr[target])};
        end else if (mode == MODE_ABORT || mode == MODE_HOLD) begin
          target = pick_inner(1);
        end
      end
    endcase

    // Configure and start
    @(negedge clk);
    #1;
    cfg_algo        = 6'(case_algo);
    cfg_order       = 2'(case_order);
    cfg_bg          = 2'(case_bg);
    cfg_pause       = 16'(case_pause);
    cfg_pause_shift = 4'(case_shift);
    mon_idx         = 0;
    mon_prev        = -1;
    mon_first       = -1;
    mon_last        = -1;
    mon_pause_seen  = 0;
    mon_enabled     = 16'h0;
    mon_release     = 0;
    mon_done        = 0;
    mon_extra_ops   = 0;
    overflow_base   = mon_overflow_evts;
    mon_stopped_cyc = -1;
    run_start       = 1'b1;
    @(negedge clk);
    #1;
    run_start = 1'b0;
    if (wrapper_abort) fail_check("WRAPPER_ABORT not cleared by a start");
    if (diag_count != 0 || diag_overflow || diag_filled || diag_stopped || diag_dropped != 0
        || readout_data != 0)
      fail_check("diagnosis state not cleared by a start");
    mon_on      = 1'b1;
    batch_start = 1'b1;
    @(negedge clk);
    #1;
    batch_start = 1'b0;
    run_begin   = cyc;
    limit       = longint'(case_bound) * 2 + 64 * ev_kind.size() / 1000 + 4096;
    for (int scan = 0; scan < ev_kind.size(); scan++) limit += ev_cyc[scan];

    // Steer the run
    case (mode)
      MODE_STOP_AT: begin
        while (mon_stopped_cyc < 0 && mon_done == 0 && cyc - run_begin < limit) begin
          @(negedge clk);
          #1;
        end
        if (mon_stopped_cyc < 0) begin
          fail_check("never reached STOPPED");
        end else begin
          if (mon_idx != target + 1)
            fail_check($sformatf("stopped after op %0d, expected %0d", mon_idx - 1, target));
          if (mon_stopped_cyc < ev_issue[target] + LAT)
            fail_check("STOPPED before the fail latency");
          @(negedge clk);
          #1;
          if (!diag_stopped) fail_check("DIAG_STATUS.STOPPED not set");
          for (int c = 0; c < 16; c++) begin
            ro_err[c] = {rnd(), rnd(), rnd(), rnd()};
            if (DW < 128) ro_err[c] = ro_err[c] & ((128'h1 << DW) - 1);
          end
          ro_hold_len = 0;
          ro_model_on = 1'b1;
          for (window = 0; window < 4; window++) begin
            collar         = int'(rnd() % NMEM);
            readout_collar = 4'(collar);
            readout_window = 2'(window);
            readout_go     = 1'b1;
            @(negedge clk);
            #1;
            readout_go = 1'b0;
            if (!readout_busy) fail_check("readout did not start");
            for (int wait_cyc = 0; wait_cyc < 40 * LAT && readout_busy; wait_cyc++) begin
              @(negedge clk);
              #1;
            end
            expect_data = ro_err[collar][32*window+:32];
            if (readout_busy) fail_check("readout did not finish");
            else if (readout_data !== expect_data)
              fail_check($sformatf(
                         "readout collar %0d window %0d: %08h, expected %08h",
                         collar,
                         window,
                         readout_data,
                         expect_data
                         ));
          end
          ro_model_on = 1'b0;
          if (mon_idx != target + 1) fail_check("ops issued while stopped");
          abort = 1'b1;
          @(negedge clk);
          #1;
          abort = 1'b0;
        end
      end
      MODE_ABORT, MODE_HOLD: begin
        while (mon_idx < target && mon_done == 0 && cyc - run_begin < limit) begin
          @(negedge clk);
          #1;
        end
        if (mode == MODE_ABORT) abort = 1'b1;
        else hold = 1'b1;
        @(negedge clk);
        #1;
        abort = 1'b0;
      end
      MODE_END_ABORT, MODE_END_HOLD: begin
        while ((mon_idx < ev_kind.size() || cyc - mon_last < end_offset) && mon_done == 0
               && cyc - run_begin < limit) begin
          @(negedge clk);
          #1;
        end
        if (mon_idx != ev_kind.size() || cyc - mon_last != end_offset)
          fail_check($sformatf("stop placed %0d cycles after op %0d", cyc - mon_last, mon_idx - 1));
        if (mode == MODE_END_ABORT) abort = 1'b1;
        else hold = 1'b1;
        @(negedge clk);
        #1;
        abort = 1'b0;
      end
      MODE_ABORT_PAUSE: begin
        while (state != ST_PAUSE && mon_done == 0 && cyc - run_begin < limit) begin
          @(negedge clk);
          #1;
        end
        repeat (3) begin
          @(negedge clk);
          #1;
        end
        abort = 1'b1;
        @(negedge clk);
        #1;
        abort = 1'b0;
      end
      default: ;
    endcase
    wait_done(limit);
    hold = 1'b0;
    repeat (LAT + 2) begin
      @(negedge clk);
      #1;
    end
    mon_on   = 1'b0;
    pop_mode = 1'b0;

    // Work out the expected diagnosis
    failing.delete();
    for (int scan = 0; scan < ev_kind.size(); scan++) begin
      if (ev_issue[scan] >= 0 && ev_kind[scan] == KIND_R && (ev_fail[scan] & mask_q) != 0)
        failing.push_back(scan);
    end
    expect_fail = 16'h0;
    foreach (failing[pos]) expect_fail |= ev_fail[failing[pos]] & mask_q;
    first_logged = cfg_diag_start <= 1 ? 0 : cfg_diag_start - 1;
    for (int pos = first_logged; pos < failing.size(); pos++) logged.push_back(failing[pos]);
    expect_count = logged.size() > 4 ? 4 : logged.size();
    expect_fill  = cfg_stop_on_fail && logged.size() >= 4;
    expect_drop  = (cfg_stop_on_fail || logged.size() <= 4) ? 0 : logged.size() - 4;
    if (mode == MODE_POP) begin
      replay_pops(logged, expect_drop);
      if (pop_full == 0) fail_check("no pop met a fail into a full FIFO");
      $display("[lane %0d] %0d pops, %0d of them beside a fail into a full FIFO", LANE,
               pop_cyc.size(), pop_full);
    end
    expect_count = logged.size() > 4 ? 4 : logged.size();

    // Check the batch outcome
    if (mon_done != 1) fail_check($sformatf("%0d batch_done pulses", mon_done));
    if (busy) fail_check("busy after batch_done");
    if (mon_enabled != mask_q)
      fail_check($sformatf("enabled collars %04h, batch %04h", mon_enabled, mask_q));
    if (mon_release != 1) fail_check($sformatf("%0d RELEASE_ALL commands", mon_release));
    else if (mon_release_cyc < mon_last || mon_done_cyc <= mon_release_cyc)
      fail_check("RELEASE_ALL out of order");
    if (mon_done_fail !== expect_fail)
      fail_check($sformatf("batch_fail %04h, expected %04h", mon_done_fail, expect_fail));
    case (mode)
      MODE_STREAM, MODE_POP: begin
        if (mon_idx != ev_kind.size()) begin
          consume_pauses(idx, inflight);
          case_pause_total += idx;
        end
        if (mon_idx != ev_kind.size())
          fail_check($sformatf("%0d of %0d ops issued", mon_idx, ev_kind.size()));
        if (mon_done_early || mon_done_list) fail_check("complete batch reported early");
        test_time = mon_done_cyc - mon_first + 1 - case_pause_total;
        if (test_time > case_bound)
          fail_check($sformatf("test time %0d cycles, bound %0d", test_time, case_bound));
        $display("[lane %0d] %s: test time %0d cycles for k*W = %0d, bound %0d", LANE, file,
                 test_time, case_ops, case_bound);
      end
      MODE_STOP_ON_FAIL: begin
        if (mon_idx != target + LAT + 1)
          fail_check($sformatf("issue stopped after op %0d, expected %0d", mon_idx - 1, target + LAT
                     ));
        if (!mon_done_early || !mon_done_list) fail_check("fill not reported as an early stop");
      end
      MODE_FILL_AT_PAUSE: begin
        if (mon_last > ev_issue[target] + LAT) fail_check("ops issued after the FIFO filled");
        if (mon_idx < ev_kind.size() && ev_kind[mon_idx] != KIND_P
            && ev_elem[mon_idx] == ev_elem[mon_idx-1] && mon_last < ev_issue[target] + LAT)
          fail_check("issue stopped before the FIFO filled");
        if (!mon_done_early || !mon_done_list) fail_check("fill not reported as an early stop");
      end
      MODE_STOP_AT: begin
        if (mon_idx != target + 1) fail_check("ops issued after the stop point");
        if (!mon_done_early || mon_done_list) fail_check("stop-at end not reported as an abort");
      end
      MODE_END_ABORT, MODE_END_HOLD: begin
        // A stop seen up to t + L - 1 after the last op ends the batch early, one from t + L on
        // lets it end complete
        if (mon_idx != ev_kind.size())
          fail_check($sformatf("%0d of %0d ops issued", mon_idx, ev_kind.size()));
        if (mon_done_early != (end_offset < MAXS) || mon_done_list)
          fail_check($sformatf(
                     "stop at t+%0d with L = %0d: early %0d, list stop %0d",
                     end_offset,
                     MAXS,
                     mon_done_early,
                     mon_done_list
                     ));
        if ((mode == MODE_END_HOLD) != wrapper_abort) fail_check("WRAPPER_ABORT wrong");
      end
      default: begin
        if (mon_idx != target)
          fail_check($sformatf("abort after op %0d, expected %0d", mon_idx - 1, target - 1));
        if (!mon_done_early || mon_done_list) fail_check("abort not reported as early");
        if ((mode == MODE_HOLD) != wrapper_abort) fail_check("WRAPPER_ABORT wrong");
      end
    endcase

    // Check and drain the FIFO
    if (diag_count != 3'(expect_count))
      fail_check($sformatf("FIFO count %0d, expected %0d", diag_count, expect_count));
    if (diag_dropped != 16'(expect_drop) || diag_overflow != (expect_drop != 0))
      fail_check($sformatf(
                 "dropped %0d overflow %0d, expected %0d", diag_dropped, diag_overflow, expect_drop
                 ));
    if (mon_overflow_evts - overflow_base != expect_drop)
      fail_check($sformatf(
                 "%0d overflow events, expected %0d", mon_overflow_evts - overflow_base, expect_drop
                 ));
    if (diag_filled != expect_fill)
      fail_check($sformatf("FILLED %0d, expected %0d", diag_filled, expect_fill));
    for (int entry = 0; entry < expect_count; entry++) begin
      idx = logged[entry];
      if (!diag_head_valid) begin
        fail_check("FIFO head not valid");
      end else if (diag_head !== {3'(ev_op[idx]), 5'(ev_elem[idx]), 11'(ev_addr[idx])}
                   || diag_map !== (ev_fail[idx] & mask_q)) begin
        fail_check($sformatf(
                   "FIFO entry %0d: op %0d element %0d address %03h map %04h, expected %0d %0d %03h %04h",
                   entry,
                   diag_head[18:16],
                   diag_head[15:11],
                   diag_head[10:0],
                   diag_map,
                   ev_op[idx],
                   ev_elem[idx],
                   ev_addr[idx],
                   ev_fail[idx] & mask_q
                   ));
      end
      seq_pop = 1'b1;
      @(negedge clk);
      #1;
      seq_pop = 1'b0;
    end
    if (diag_head_valid) fail_check("FIFO not empty after its entries");

    errors += case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("[lane %0d] case %s passed (%0d ops, %0d failing reads, %0d logged)", LANE,
               case_name, mon_idx, failing.size(), expect_count);
    end else begin
      failed++;
      $display("[lane %0d] case %s FAILED with %0d errors", LANE, case_name, case_errors);
    end
  endtask

  // Case list of this shape
  initial begin
    string       prefix;
    string       files       [$];
    int unsigned seed_offset;
    finished         = 0;
    errors           = 0;
    passed           = 0;
    failed           = 0;
    mon_on           = 0;
    ro_model_on      = 0;
    cfg_algo         = 6'd0;
    cfg_order        = 2'd0;
    cfg_bg           = 2'd0;
    cfg_stop_on_fail = 1'b0;
    cfg_stop_at_en   = 1'b0;
    cfg_pause_shift  = 4'd0;
    cfg_pause        = 16'd0;
    cfg_diag_start   = 16'd0;
    cfg_stop_at      = 19'd0;
    run_start        = 1'b0;
    batch_start      = 1'b0;
    batch_mask       = 16'h0;
    abort            = 1'b0;
    hold             = 1'b0;
    seq_pop          = 1'b0;
    mon_pop          = 1'b0;
    pop_mode         = 1'b0;
    readout_go       = 1'b0;
    readout_collar   = 4'd0;
    readout_window   = 2'd0;
    ret_fail         = 16'h0;
    mask_q           = 16'h0;
    for (int slot = 0; slot < 32; slot++) ret_sched[slot] = 16'h0;
    for (int slot = 0; slot < 16; slot++) iosel_hist[slot] = '1;
    prefix = SHAPE == 0 ? "ops_s72_" : SHAPE == 1 ? "ops_t128_" : "ops_s32_";
    if (SHAPE == 2) begin
      for (int order = 0; order < 4; order++)
      for (int bg = 0; bg < 4; bg++) files.push_back($sformatf("a0_o%0d_b%0d.txt", order, bg));
      for (int algo = 1; algo < 4; algo++) files.push_back($sformatf("a%0d_o0_b1.txt", algo));
      files.push_back("prog.txt");
      files.push_back("prog_end.txt");
    end else if (SHAPE == 1) begin
      for (int order = 0; order < 4; order++)
      for (int bg = 0; bg < 4; bg++)
      if ((order + bg) % 2 == 0) files.push_back($sformatf("a0_o%0d_b%0d.txt", order, bg));
      for (int algo = 1; algo < 4; algo++) files.push_back($sformatf("a%0d_o0_b1.txt", algo));
      files.push_back("prog.txt");
    end else begin
      files.push_back("a0_o1_b0.txt");
      files.push_back("a0_o2_b2.txt");
      files.push_back("a3_o0_b1.txt");
      files.push_back("prog_end.txt");
    end
    if ($value$plusargs("seed=%d", seed_offset)) rng_state = rng_state + seed_offset;
    wait (go);
    foreach (files[pos]) run_case({prefix, files[pos]}, MODE_STREAM);
    run_case({prefix, SHAPE == 0 ? "a0_o1_b0.txt" : "a0_o0_b1.txt"}, MODE_STOP_ON_FAIL);
    run_case({prefix, SHAPE == 0 ? "prog_end.txt" : "prog.txt"}, MODE_STOP_AT);
    run_case({prefix, SHAPE == 0 ? "a0_o2_b2.txt" : "a1_o0_b1.txt"}, MODE_ABORT);
    run_case({prefix, SHAPE == 0 ? "a0_o1_b0.txt" : "a1_o0_b1.txt"}, MODE_HOLD);
    run_case({prefix, SHAPE == 0 ? "prog_end.txt" : "prog.txt"}, MODE_FILL_AT_PAUSE);
    run_case({prefix, "a3_o0_b1.txt"}, MODE_ABORT_PAUSE);
    run_case({prefix, SHAPE == 0 ? "a0_o1_b0.txt" : "a0_o0_b1.txt"}, MODE_POP);
    run_case({prefix, SHAPE == 0 ? "prog_end.txt" : "prog.txt"}, MODE_STREAM);

    // Stop at both sides of t + L, after a last write and after a last read
    for (end_offset = MAXS - 1; end_offset <= MAXS; end_offset++) begin
      run_case({prefix, SHAPE == 0 ? "a0_o1_b0.txt" : "a0_o0_b1.txt"}, MODE_END_ABORT);
      run_case({prefix, SHAPE == 0 ? "a0_o1_b0.txt" : "a1_o0_b1.txt"}, MODE_END_HOLD);
      if (SHAPE != 0) run_case({prefix, "a1_o0_b1.txt"}, MODE_END_ABORT);
    end
    $display("[lane %0d] done: %0d cases passed, %0d failed", LANE, passed, failed);
    finished = 1;
  end

endmodule

module tb_march;

  localparam int NUM_LANES = 4;
  localparam int WATCHDOG = 4_000_000;

  logic         clk;
  logic         rst_n;
  logic         go;
  logic [479:0] store_words;

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #50 rst_n = 1'b1;
  end

  // Program store
  logic        ps_we;
  logic [ 4:0] ps_waddr;
  logic [19:0] ps_wdata;
  logic        ps_rd;
  logic [ 4:0] ps_raddr;
  logic [19:0] ps_rdata;
  logic [ 3:0] fetch_req;
  logic [23:0] fetch_addr;
  logic [ 3:0] fetch_gnt;
  logic [19:0] fetch_data;
  logic [ 3:0] fetch_valid;
  logic [19:0] ps_wdata_q;

  // Stage the write data as the register map does, cleared while rst_n is low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ps_wdata_q <= 20'd0;
    else if (ps_we) ps_wdata_q <= ps_wdata;
  end

  wm_prog_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ps_we      (ps_we),
      .ps_waddr   (ps_waddr),
      .ps_wdata   (ps_wdata_q),
      .ps_rd      (ps_rd),
      .ps_raddr   (ps_raddr),
      .ps_rdata   (ps_rdata),
      .fetch_req  (fetch_req),
      .fetch_addr (fetch_addr),
      .fetch_gnt  (fetch_gnt),
      .fetch_data (fetch_data),
      .fetch_valid(fetch_valid)
  );

  // One controller per shape, plus a second S32 cluster
  int                   lane_errors   [NUM_LANES];
  int                   lane_passed   [NUM_LANES];
  int                   lane_failed   [NUM_LANES];
  logic [NUM_LANES-1:0] lane_finished;

  tb_march_lane #(
      .SHAPE(0),
      .NMEM (3),
      .MAXS (2),
      .LANE (0),
      .SEED (11)
  ) u_lane0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .store_words(store_words),
      .fetch_req  (fetch_req[0]),
      .fetch_addr (fetch_addr[5:0]),
      .fetch_gnt  (fetch_gnt[0]),
      .fetch_valid(fetch_valid[0]),
      .fetch_data (fetch_data),
      .finished   (lane_finished[0]),
      .errors     (lane_errors[0]),
      .passed     (lane_passed[0]),
      .failed     (lane_failed[0])
  );

  tb_march_lane #(
      .SHAPE(1),
      .NMEM (16),
      .MAXS (4),
      .LANE (1),
      .SEED (23)
  ) u_lane1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .store_words(store_words),
      .fetch_req  (fetch_req[1]),
      .fetch_addr (fetch_addr[11:6]),
      .fetch_gnt  (fetch_gnt[1]),
      .fetch_valid(fetch_valid[1]),
      .fetch_data (fetch_data),
      .finished   (lane_finished[1]),
      .errors     (lane_errors[1]),
      .passed     (lane_passed[1]),
      .failed     (lane_failed[1])
  );

  tb_march_lane #(
      .SHAPE(2),
      .NMEM (1),
      .MAXS (1),
      .LANE (2),
      .SEED (37)
  ) u_lane2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .store_words(store_words),
      .fetch_req  (fetch_req[2]),
      .fetch_addr (fetch_addr[17:12]),
      .fetch_gnt  (fetch_gnt[2]),
      .fetch_valid(fetch_valid[2]),
      .fetch_data (fetch_data),
      .finished   (lane_finished[2]),
      .errors     (lane_errors[2]),
      .passed     (lane_passed[2]),
      .failed     (lane_failed[2])
  );

  tb_march_lane #(
      .SHAPE(2),
      .NMEM (8),
      .MAXS (3),
      .LANE (3),
      .SEED (41)
  ) u_lane3 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .store_words(store_words),
      .fetch_req  (fetch_req[3]),
      .fetch_addr (fetch_addr[23:18]),
      .fetch_gnt  (fetch_gnt[3]),
      .fetch_valid(fetch_valid[3]),
      .fetch_data (fetch_data),
      .finished   (lane_finished[3]),
      .errors     (lane_errors[3]),
      .passed     (lane_passed[3]),
      .failed     (lane_failed[3])
  );

  // Two ROM controllers on a store of their own
  localparam int NUM_ROM_LANES = 2;

  logic [              3:0] rom_fetch_req;
  logic [             23:0] rom_fetch_addr;
  logic [              3:0] rom_fetch_gnt;
  logic [             19:0] rom_fetch_data;
  logic [              3:0] rom_fetch_valid;

  int                       rom_errors      [NUM_ROM_LANES];
  int                       rom_passed      [NUM_ROM_LANES];
  int                       rom_failed      [NUM_ROM_LANES];
  logic [NUM_ROM_LANES-1:0] rom_finished;

  assign rom_fetch_req[3]      = 1'b0;
  assign rom_fetch_addr[23:18] = 6'd0;

  wm_prog_store u_rom_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .ps_we      (1'b0),
      .ps_waddr   (5'd0),
      .ps_wdata   (20'd0),
      .ps_rd      (1'b0),
      .ps_raddr   (5'd0),
      .ps_rdata   (),
      .fetch_req  (rom_fetch_req),
      .fetch_addr (rom_fetch_addr),
      .fetch_gnt  (rom_fetch_gnt),
      .fetch_data (rom_fetch_data),
      .fetch_valid(rom_fetch_valid)
  );

  tb_march_rom_lane #(
      .NMEM(3),
      .MAXS(2),
      .LANE(0),
      .SEED(53)
  ) u_rom_lane0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .fetch_req  (rom_fetch_req[0]),
      .fetch_addr (rom_fetch_addr[5:0]),
      .fetch_gnt  (rom_fetch_gnt[0]),
      .fetch_valid(rom_fetch_valid[0]),
      .fetch_data (rom_fetch_data),
      .finished   (rom_finished[0]),
      .errors     (rom_errors[0]),
      .passed     (rom_passed[0]),
      .failed     (rom_failed[0])
  );

  tb_march_rom_lane #(
      .NMEM(16),
      .MAXS(4),
      .LANE(1),
      .SEED(67)
  ) u_rom_lane1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (go),
      .fetch_req  (rom_fetch_req[1]),
      .fetch_addr (rom_fetch_addr[11:6]),
      .fetch_gnt  (rom_fetch_gnt[1]),
      .fetch_valid(rom_fetch_valid[1]),
      .fetch_data (rom_fetch_data),
      .finished   (rom_finished[1]),
      .errors     (rom_errors[1]),
      .passed     (rom_passed[1]),
      .failed     (rom_failed[1])
  );

  // In-field controllers, one per SRAM lane's shape and size, and a ROM one on the ROM store
  localparam int NUM_IFT_LANES = 5;
  localparam int IFT_SHAPE[NUM_IFT_LANES] = '{0, 1, 2, 2, 3};
  localparam int IFT_NMEM[NUM_IFT_LANES] = '{3, 16, 1, 8, 3};
  localparam int IFT_MAXS[NUM_IFT_LANES] = '{2, 4, 1, 3, 2};

  int                       ift_errors        [NUM_IFT_LANES];
  int                       ift_passed        [NUM_IFT_LANES];
  int                       ift_failed        [NUM_IFT_LANES];
  logic [NUM_IFT_LANES-1:0] ift_finished;

  for (genvar lane = 0; lane < NUM_IFT_LANES; lane++) begin : g_ift
    localparam bit ROM = IFT_SHAPE[lane] == 3;

    logic        lane_fetch_req;
    logic [ 5:0] lane_fetch_addr;

    if (ROM) begin : g_rom_port
      assign rom_fetch_req[2]       = lane_fetch_req;
      assign rom_fetch_addr[17:12] = lane_fetch_addr;
    end

    tb_march_ift_lane #(
        .SHAPE(IFT_SHAPE[lane]),
        .NMEM (IFT_NMEM[lane]),
        .MAXS (IFT_MAXS[lane]),
        .LANE (lane),
        .SEED (101 + 14 * lane)
    ) u_ift_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .go         (go),
        .fetch_req  (lane_fetch_req),
        .fetch_addr (lane_fetch_addr),
        .fetch_gnt  (ROM ? rom_fetch_gnt[2] : 1'b0),
        .fetch_valid(ROM ? rom_fetch_valid[2] : 1'b0),
        .fetch_data (ROM ? rom_fetch_data : 20'h0),
        .finished   (ift_finished[lane]),
        .errors     (ift_errors[lane]),
        .passed     (ift_passed[lane]),
        .failed     (ift_failed[lane])
    );
  end

  // End-of-run controllers, on two stores of their own: one lane per SRAM shape with stops
  // after the last op, and two lanes with programs that end in pauses
  localparam int NUM_END_LANES = 6;
  localparam int END_SHAPE[NUM_END_LANES] = '{0, 1, 2, 2, 2, 2};
  localparam int END_MAXS[NUM_END_LANES] = '{2, 4, 1, 3, 1, 4};
  localparam bit END_TAIL[NUM_END_LANES] = '{0, 0, 0, 0, 1, 1};
  localparam int END_PORT[NUM_END_LANES] = '{0, 1, 2, 3, 0, 1};

  logic                     end_we;
  logic [              4:0] end_waddr;
  logic [             19:0] end_wdata;
  logic [             19:0] end_wdata_q;
  logic [              1:0] end_store_we;
  logic [              3:0] end_fetch_req     [2];
  logic [             23:0] end_fetch_addr    [2];
  logic [              3:0] end_fetch_gnt     [2];
  logic [             19:0] end_fetch_data    [2];
  logic [              3:0] end_fetch_valid   [2];

  int                       end_errors        [NUM_END_LANES];
  int                       end_passed        [NUM_END_LANES];
  int                       end_failed        [NUM_END_LANES];
  logic [NUM_END_LANES-1:0] end_finished;

  assign end_fetch_req[1][3:2]    = 2'b00;
  assign end_fetch_addr[1][23:12] = 12'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_wdata_q <= 20'd0;
    else if (end_we) end_wdata_q <= end_wdata;
  end

  for (genvar store = 0; store < 2; store++) begin : g_end_store
    wm_prog_store u_store (
        .clk        (clk),
        .rst_n      (rst_n),
        .ps_we      (end_we && end_store_we[store]),
        .ps_waddr   (end_waddr),
        .ps_wdata   (end_wdata_q),
        .ps_rd      (1'b0),
        .ps_raddr   (5'd0),
        .ps_rdata   (),
        .fetch_req  (end_fetch_req[store]),
        .fetch_addr (end_fetch_addr[store]),
        .fetch_gnt  (end_fetch_gnt[store]),
        .fetch_data (end_fetch_data[store]),
        .fetch_valid(end_fetch_valid[store])
    );
  end

  for (genvar lane = 0; lane < NUM_END_LANES; lane++) begin : g_end
    localparam int STORE = END_TAIL[lane] ? 1 : 0;
    localparam int PORT = END_PORT[lane];

    tb_march_end_lane #(
        .SHAPE(END_SHAPE[lane]),
        .MAXS (END_MAXS[lane]),
        .TAIL (END_TAIL[lane]),
        .LANE (lane),
        .SEED (71 + 6 * lane)
    ) u_end_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .go         (go),
        .fetch_req  (end_fetch_req[STORE][PORT]),
        .fetch_addr (end_fetch_addr[STORE][6*PORT+:6]),
        .fetch_gnt  (end_fetch_gnt[STORE][PORT]),
        .fetch_valid(end_fetch_valid[STORE][PORT]),
        .fetch_data (end_fetch_data[STORE]),
        .finished   (end_finished[lane]),
        .errors     (end_errors[lane]),
        .passed     (end_passed[lane]),
        .failed     (end_failed[lane])
    );
  end

  // Write both end-of-run stores, word by word
  task automatic load_end_stores();
    for (int store = 0; store < 2; store++) begin
      for (int word = 0; word < 24; word++) begin
        @(negedge clk);
        end_we       = 1'b1;
        end_store_we = 2'b01 << store;
        end_waddr    = 5'(word);
        end_wdata    = tb_march_end_pkg::store_word(store != 0, word);
      end
    end
    @(negedge clk);
    end_we = 1'b0;
  endtask

  // Register reads of the store compete for the read port
  int unsigned rd_state = 32'd97;
  int          rd_errors = 0;
  int          rd_checks = 0;
  bit          rd_on = 0;

  always @(negedge clk) begin
    if (rd_on) begin
      rd_state = rd_state * 32'd1664525 + 32'd1013904223;
      ps_rd    = rd_state[31:30] == 2'b00;
      ps_raddr = 5'((rd_state >> 8) % 24);
      #1;
      if (ps_rd) begin
        rd_checks++;
        if (ps_rdata !== store_words[ps_raddr*20+:20]) begin
          if (rd_errors < 8)
            $display(
                "ERROR store read %0d: %05h, expected %05h",
                ps_raddr,
                ps_rdata,
                store_words[ps_raddr*20+:20]
            );
          rd_errors++;
        end
      end
    end
  end

  // Load the store from the model's program record
  task automatic load_store();
    string        dir;
    string        path;
    string        line;
    int           fd;
    int           count;
    logic  [19:0] prog  [24];
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    path        = {dir, "/ops_s32_prog.txt"};
    fd          = $fopen(path, "r");
    store_words = '0;
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      rd_errors++;
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() > 5 && line.substr(0, 4) == "prog ") begin
        count = read_prog(line, prog);
        if (count != 24) begin
          $display("ERROR bad prog record in %s", path);
          rd_errors++;
        end
        for (int word = 0; word < 24; word++) store_words[word*20+:20] = prog[word];
      end
    end
    $fclose(fd);
  endtask

  initial begin
    int total_errors;
    int total_passed;
    int total_failed;
    go       = 1'b0;
    ps_we    = 1'b0;
    ps_waddr = 5'd0;
    ps_wdata = 20'd0;
    ps_rd    = 1'b0;
    ps_raddr = 5'd0;
    end_we   = 1'b0;
    load_store();
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    repeat (4) @(negedge clk);
    $display("checking that the program store resets to zero");
    for (int word = 0; word < 24; word++) begin
      @(negedge clk);
      ps_rd    = 1'b1;
      ps_raddr = 5'(word);
      #1;
      rd_checks++;
      if (ps_rdata !== 20'h0) begin
        $display("ERROR store word %0d reads %05h after reset", word, ps_rdata);
        rd_errors++;
      end
    end
    @(negedge clk);
    ps_rd = 1'b0;
    $display("loading the program store");
    for (int word = 0; word < 24; word++) begin
      @(negedge clk);
      ps_we    = 1'b1;
      ps_waddr = 5'(word);
      ps_wdata = store_words[word*20+:20];
    end
    @(negedge clk);
    ps_we = 1'b0;
    $display("loading the end-of-run programs");
    load_end_stores();
    rd_on = 1;
    go    = 1'b1;
    $display("running %0d RAM, %0d ROM, %0d end-of-run and %0d in-field controllers", NUM_LANES,
             NUM_ROM_LANES, NUM_END_LANES, NUM_IFT_LANES);
    wait (&lane_finished && &rom_finished && &end_finished && &ift_finished);
    rd_on        = 0;
    total_errors = rd_errors;
    total_passed = 0;
    total_failed = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      total_errors += lane_errors[lane];
      total_passed += lane_passed[lane];
      total_failed += lane_failed[lane];
    end
    for (int lane = 0; lane < NUM_ROM_LANES; lane++) begin
      total_errors += rom_errors[lane];
      total_passed += rom_passed[lane];
      total_failed += rom_failed[lane];
    end
    for (int lane = 0; lane < NUM_END_LANES; lane++) begin
      total_errors += end_errors[lane];
      total_passed += end_passed[lane];
      total_failed += end_failed[lane];
    end
    for (int lane = 0; lane < NUM_IFT_LANES; lane++) begin
      total_errors += ift_errors[lane];
      total_passed += ift_passed[lane];
      total_failed += ift_failed[lane];
    end
    $display("store reads checked: %0d, errors %0d", rd_checks, rd_errors);
    $display("cases: %0d passed, %0d failed, %0d errors", total_passed, total_failed, total_errors);
    if (total_errors == 0 && total_failed == 0 && total_passed > 0 && rd_checks > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR watchdog: %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

endmodule
