// In-field sequencer unit testbench

module tb_infield_seq;

  localparam int NC = 4;
  localparam int NM = 4;
  localparam logic [7:0] CL_SHAPE = 8'hE4;
  localparam logic [19:0] CL_MEMS = 20'h08421;
  localparam int ROM_MEM = 3;
  localparam int WORDS = 8;
  localparam logic [31:0] POLY = 32'h0040_0007;
  localparam int UNIT = 16384;

  localparam logic [2:0] OUT_NONE = 3'd0;
  localparam logic [2:0] OUT_PASS = 3'd1;
  localparam logic [2:0] OUT_FAIL = 3'd2;
  localparam logic [2:0] OUT_NOT_GRANTED = 3'd3;
  localparam logic [2:0] OUT_PREEMPTED = 3'd4;
  localparam logic [2:0] OUT_ABORTED = 3'd5;
  localparam logic [2:0] OUT_LOST = 3'd6;
  localparam logic [2:0] OUT_NOT_RUN = 3'd7;

  logic           clk = 1'b0;
  logic           rst_n;
  logic           cfg_enable;
  logic [   15:0] cfg_period;
  logic [   19:0] cfg_wait;
  logic [ NM-1:0] cfg_elig;
  logic [NM*4-1:0] cfg_weight;
  logic [    9:0] cfg_budget;
  logic           ift_restart;
  logic           ift_kick;
  logic           ift_loss_ack;
  logic           ift_take;
  logic           block_take;
  logic           ift_want;
  logic           ift_busy;
  logic           ift_lost;
  logic [    2:0] ift_outcome;
  logic [    5:0] ift_memory;
  logic [   15:0] ift_count;
  logic           ift_fail_evt;
  logic           ift_other_evt;
  logic [ NC-1:0] run_abort;
  logic [ NC-1:0] cl_hold;
  logic [ NM-1:0] ift_req;
  logic [ NM-1:0] ift_gnt;
  logic [ NM-1:0] ift_keep_iso;
  logic [ NC-1:0] launch;
  logic [    3:0] launch_mem;
  logic [ NC-1:0] stop;
  logic [ NC-1:0] ret_valid;
  logic [NC*5-1:0] ret_elem;
  logic [ NC-1:0] ret_parity;
  logic [ NC-1:0] ret_bit0;
  logic [ NC-1:0] dirty;
  logic [ NC-1:0] run_end;
  logic [ NC-1:0] early;
  logic [ NC-1:0] held;
  logic [ NC-1:0] rom_fail;

  int             errors = 0;
  int             checks = 0;
  longint         cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  assign ift_take = ift_want & ~block_take;

  wm_infield_seq #(
      .NC      (NC),
      .NM      (NM),
      .CL_SHAPE(CL_SHAPE),
      .CL_MEMS (CL_MEMS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enable         (cfg_enable),
      .cfg_period         (cfg_period),
      .cfg_wait           (cfg_wait),
      .cfg_elig           (cfg_elig),
      .cfg_weight         (cfg_weight),
      .cfg_budget         (cfg_budget),
      .ift_restart        (ift_restart),
      .ift_kick           (ift_kick),
      .ift_loss_ack       (ift_loss_ack),
      .ift_take           (ift_take),
      .ift_want           (ift_want),
      .ift_busy           (ift_busy),
      .ift_lost           (ift_lost),
      .ift_outcome        (ift_outcome),
      .ift_memory         (ift_memory),
      .ift_count          (ift_count),
      .ift_fail_evt       (ift_fail_evt),
      .ift_other_evt      (ift_other_evt),
      .run_abort          (run_abort),
      .cl_hold            (cl_hold),
      .ift_req            (ift_req),
      .ift_gnt            (ift_gnt),
      .ift_keep_iso       (ift_keep_iso),
      .ctrl_ift_launch    (launch),
      .ctrl_ift_mem       (launch_mem),
      .ctrl_ift_stop      (stop),
      .ctrl_ift_ret_valid (ret_valid),
      .ctrl_ift_ret_elem  (ret_elem),
      .ctrl_ift_ret_parity(ret_parity),
      .ctrl_ift_ret_bit0  (ret_bit0),
      .ctrl_ift_dirty     (dirty),
      .ctrl_ift_end       (run_end),
      .ctrl_ift_early     (early),
      .ctrl_ift_held      (held),
      .ctrl_ift_rom_fail  (rom_fail)
  );

  // Check one condition and count it
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("infield_seq: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Reference signature, one serial step per bit
  function automatic logic [31:0] sig_step(logic [31:0] sig, logic din);
    return {sig[30:0], 1'b0} ^ (sig[31] ? POLY : 32'h0) ^ {31'h0, din};
  endfunction

  // Controller model: contents, stop and hold behaviour of one in-field batch
  logic [7:0] words[NM][WORDS];
  int         flip_elem;
  int         flip_addr;
  logic       rom_check_fails;
  logic [31:0] model_predict;
  logic [31:0] model_actual;
  int         model_last_elem;
  bit         model_early;
  bit         model_held;

  // Drive one read slot of the cluster under test
  task automatic return_read(input int cl, input int elem, input logic [7:0] word);
    ret_valid[cl] = 1'b1;
    ret_elem[cl*5+:5] = elem[4:0];
    ret_parity[cl] = ^word;
    ret_bit0[cl] = word[0];
    step();
    ret_valid[cl] = 1'b0;
    ret_elem[cl*5+:5] = '0;
    ret_parity[cl] = 1'b0;
    ret_bit0[cl] = 1'b0;
  endtask

  // Keep dirty for the drain, as the last writes may still be on the spine
  task automatic finish(input int cl, input bit is_early, input bit is_held, input bit check_fail);
    step(4);
    dirty[cl] = 1'b0;
    run_end[cl] = 1'b1;
    early[cl] = is_early;
    held[cl] = is_held;
    rom_fail[cl] = check_fail;
    step();
    run_end[cl] = 1'b0;
    early[cl] = 1'b0;
    held[cl] = 1'b0;
    rom_fail[cl] = 1'b0;
  endtask

  // Run the batch that the sequencer launched on cluster cl for memory mem
  task automatic run_batch(input int cl, input int mem);
    logic [7:0] word;
    bit stopping;
    bit rom;
    rom = mem == ROM_MEM;
    model_predict = '0;
    model_actual = '0;
    model_early = 0;
    model_held = 0;
    stopping = 0;
    step(3);
    if (rom) begin
      for (int n = 0; n < 2 * WORDS; n++) begin
        if (stop[cl] || cl_hold[cl]) begin
          model_held = cl_hold[cl];
          finish(cl, 1, model_held, 0);
          model_early = 1;
          return;
        end
        step();
      end
      finish(cl, 0, 0, rom_check_fails);
      return;
    end
    for (int elem = 0; elem < 10; elem++) begin
      model_last_elem = elem;
      for (int addr = 0; addr < WORDS; addr++) begin
        if (cl_hold[cl] || (stop[cl] && (elem < 5 || elem == 9))) begin
          model_held = cl_hold[cl];
          finish(cl, 1, model_held, 0);
          model_early = 1;
          return;
        end
        if (stop[cl]) stopping = 1;
        word = words[mem][addr];
        if (elem == 6 || elem == 8) word = ~word;
        if (elem == flip_elem && addr == flip_addr) word[5] = ~word[5];
        if (elem < 5) begin
          model_predict = sig_step(sig_step(model_predict, ^word),
                                   word[0] ^ (elem == 1 || elem == 3));
        end else begin
          model_actual = sig_step(sig_step(model_actual, ^word), word[0]);
        end
        if (elem >= 5 && elem <= 8) dirty[cl] = 1'b1;
        return_read(cl, elem, word);
      end
      if (stopping && (elem == 6 || elem == 8)) begin
        finish(cl, 1, 0, 0);
        model_early = 1;
        return;
      end
      if (elem == 8) dirty[cl] = 1'b0;
    end
    finish(cl, 0, 0, 0);
  endtask

  // Answer every launch with a batch
  int launched;

  initial begin
    launched = 0;
    forever begin
      @(negedge clk);
      if (|launch) begin
        launched++;
        for (int cl = 0; cl < NC; cl++) begin
          if (launch[cl]) run_batch(cl, int'(ift_memory));
        end
      end
    end
  end

  // Count interrupts
  int fail_events;
  int other_events;

  always @(posedge clk) begin
    if (rst_n && ift_fail_evt) fail_events <= fail_events + 1;
    if (rst_n && ift_other_evt) other_events <= other_events + 1;
  end

  // Kick one test and return the cycle of the take
  task automatic kick(output longint take_cycle);
    ift_kick = 1'b1;
    step();
    ift_kick = 1'b0;
    while (!ift_take) step();
    take_cycle = cycle;
  endtask

  task automatic wait_idle(input int limit = 2000);
    int n;
    n = 0;
    while (ift_busy && n < limit) begin
      step();
      n++;
    end
    check(!ift_busy, "test ends within the limit");
  endtask

  // Grant a requested memory after a delay, and drop the grant once the request falls
  task automatic grant_after(input int mem, input int delay);
    while (!ift_req[mem]) step();
    step(delay);
    ift_gnt[mem] = 1'b1;
    while (ift_req[mem]) step();
    ift_gnt[mem] = 1'b0;
  endtask

  task automatic expect_outcome(input int mem, input logic [2:0] outcome, input string what);
    check(ift_memory == mem[5:0], $sformatf("%s: memory %0d, expected %0d", what, ift_memory, mem));
    check(ift_outcome == outcome, $sformatf("%s: outcome %0d, expected %0d", what, ift_outcome,
                                            outcome));
  endtask

  longint t_take;
  longint t_rise;
  longint t_fall;
  int     count_before;
  int     fails_before;
  int     others_before;

  initial begin
    rst_n = 1'b0;
    cfg_enable = 1'b0;
    cfg_period = '0;
    cfg_wait = 20'd40;
    cfg_elig = '0;
    cfg_weight = {NM{4'd1}};
    cfg_budget = 10'd4;
    ift_restart = 1'b0;
    ift_kick = 1'b0;
    ift_loss_ack = 1'b0;
    block_take = 1'b0;
    run_abort = '0;
    cl_hold = '0;
    ift_gnt = '0;
    ret_valid = '0;
    ret_elem = '0;
    ret_parity = '0;
    ret_bit0 = '0;
    dirty = '0;
    run_end = '0;
    early = '0;
    held = '0;
    rom_fail = '0;
    fail_events = 0;
    other_events = 0;
    flip_elem = -1;
    flip_addr = -1;
    rom_check_fails = 1'b0;
    for (int m = 0; m < NM; m++) begin
      for (int a = 0; a < WORDS; a++) words[m][a] = 8'($urandom());
    end
    step(3);
    rst_n = 1'b1;
    step(2);

    // Order and timing of the first pick
    $display("infield_seq: pick order and request timing");
    cfg_enable = 1'b1;
    cfg_elig = 4'b0101;
    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        t_rise = cycle;
      end
    join
    check(t_rise - t_take == 3, $sformatf("first request %0d cycles after the take, expected 3",
                                          t_rise - t_take));
    grant_after(0, 3);
    wait_idle();
    expect_outcome(0, OUT_PASS, "fault-free S72 memory");
    check(ift_count == 1, "count after one pass");

    // Round robin from the last memory, one skipped
    fork
      kick(t_take);
      begin
        while (!ift_req[2]) step();
        t_rise = cycle;
      end
    join
    check(t_rise - t_take == 4, $sformatf("request after one skip %0d cycles after the take, expected 4",
                                          t_rise - t_take));
    grant_after(2, 0);
    wait_idle();
    expect_outcome(2, OUT_PASS, "fault-free S32 memory");

    // A fault in the test pass fails the memory and sets one fail event
    $display("infield_seq: signature fail and ROM check");
    cfg_elig = 4'b0001;
    flip_elem = 7;
    flip_addr = 3;
    fails_before = fail_events;
    fork
      kick(t_take);
      grant_after(0, 1);
    join
    wait_idle();
    flip_elem = -1;
    expect_outcome(0, OUT_FAIL, "S72 memory with a flipped bit");
    check(fail_events == fails_before + 1, "one fail event");
    check(ift_count == 3, "count after a fail");

    // A fault in a prediction read fails as well
    flip_elem = 1;
    flip_addr = 0;
    fork
      kick(t_take);
      grant_after(0, 1);
    join
    wait_idle();
    flip_elem = -1;
    expect_outcome(0, OUT_FAIL, "S72 memory with a flipped prediction read");

    cfg_elig = 4'b1000;
    rom_check_fails = 1'b1;
    fork
      kick(t_take);
      grant_after(ROM_MEM, 1);
    join
    wait_idle();
    rom_check_fails = 1'b0;
    expect_outcome(ROM_MEM, OUT_FAIL, "ROM with a failing check");

    // No grant within the wait
    $display("infield_seq: grant wait");
    cfg_elig = 4'b0010;
    others_before = other_events;
    fork
      kick(t_take);
      begin
        while (!ift_req[1]) step();
        t_rise = cycle;
        while (ift_req[1]) step();
        t_fall = cycle;
      end
    join
    wait_idle();
    check(t_fall - t_rise == 40, $sformatf("ungranted request high %0d cycles, expected 40",
                                           t_fall - t_rise));
    expect_outcome(1, OUT_NOT_GRANTED, "no grant");
    check(other_events == others_before + 1, "one other event for no grant");

    // A grant high before the request holds the request back
    ift_gnt[1] = 1'b1;
    fork
      kick(t_take);
      begin
        step(10);
        check(!ift_req[1], "request held back while the grant is high");
        ift_gnt[1] = 1'b0;
        while (!ift_req[1]) step();
        t_rise = cycle;
      end
    join
    grant_after(1, 2);
    wait_idle();
    expect_outcome(1, OUT_PASS, "grant before request, then granted");

    // Weight above the budget
    cfg_weight[4+:4] = 4'd9;
    cfg_budget = 10'd8;
    fork
      kick(t_take);
    join
    step(3);
    check(ift_req == '0, "no request for a memory above the budget");
    wait_idle();
    expect_outcome(1, OUT_NOT_RUN, "weight above the budget");
    cfg_weight[4+:4] = 4'd1;

    // Preemption in the prediction pass and in the test pass
    $display("infield_seq: preemption, abort and hold");
    cfg_elig = 4'b0001;
    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        ift_gnt[0] = 1'b1;
        step(6);
        ift_gnt[0] = 1'b0;
        step();
        check(stop[0], "stop raised a cycle after the grant falls");
        while (ift_req[0]) step();
      end
    join
    wait_idle();
    expect_outcome(0, OUT_PREEMPTED, "preemption in the prediction pass");
    check(model_early && model_last_elem < 5, "ended in the prediction pass");

    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        ift_gnt[0] = 1'b1;
        while (!dirty[0]) step();
        ift_gnt[0] = 1'b0;
        while (ift_req[0]) step();
      end
    join
    wait_idle();
    expect_outcome(0, OUT_PREEMPTED, "preemption in the test pass");
    check(model_last_elem == 6, $sformatf("test pass ran on to element %0d, expected 6",
                                          model_last_elem));

    // Abort before the grant and after it
    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        step(2);
        run_abort[0] = 1'b1;
        step();
        run_abort[0] = 1'b0;
        check(!ift_req[0], "request falls one edge after the abort");
      end
    join
    wait_idle();
    expect_outcome(0, OUT_ABORTED, "abort before the grant");
    check(launched == 8, $sformatf("%0d launches, expected 8", launched));

    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        ift_gnt[0] = 1'b1;
        step(30);
        run_abort[0] = 1'b1;
        step();
        run_abort[0] = 1'b0;
        while (ift_req[0]) step();
        ift_gnt[0] = 1'b0;
      end
    join
    wait_idle();
    expect_outcome(0, OUT_ABORTED, "abort in the prediction pass");

    // Hold in the prediction pass releases, hold in the test pass loses the memory
    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        ift_gnt[0] = 1'b1;
        step(20);
        cl_hold[0] = 1'b1;
        while (ift_req[0]) step();
        ift_gnt[0] = 1'b0;
        cl_hold[0] = 1'b0;
      end
    join
    wait_idle();
    expect_outcome(0, OUT_ABORTED, "hold in the prediction pass");
    check(ift_keep_iso == '0, "no keep-isolated after a prediction-pass hold");

    others_before = other_events;
    fork
      kick(t_take);
      begin
        while (!ift_req[0]) step();
        ift_gnt[0] = 1'b1;
        while (!dirty[0]) step();
        step(3);
        cl_hold[0] = 1'b1;
        step();
        check(ift_keep_iso[0], "keep-isolated the edge after the hold is seen");
        step(30);
        cl_hold[0] = 1'b0;
      end
    join
    step(20);
    check(ift_lost && ift_busy, "lost test waits with BUSY and LOST");
    check(ift_req[0] && ift_keep_iso[0], "request and keep-isolated stay high until LOSS_ACK");
    expect_outcome(0, OUT_LOST, "hold in the test pass");
    check(other_events == others_before + 1, "one other event for the loss");
    block_take = 1'b0;
    ift_loss_ack = 1'b1;
    step();
    ift_loss_ack = 1'b0;
    check(!ift_keep_iso[0], "keep-isolated falls at the LOSS_ACK edge");
    check(ift_req[0], "request still high one edge after LOSS_ACK");
    step();
    check(ift_req[0], "request still high two edges after LOSS_ACK");
    step();
    check(!ift_req[0] && !ift_busy, "request falls three edges after LOSS_ACK");
    ift_gnt[0] = 1'b0;

    // A software request wins over the take, and the tick stays pending
    $display("infield_seq: period timer and held-back tick");
    block_take = 1'b1;
    cfg_period = 16'd2;
    ift_restart = 1'b1;
    step();
    ift_restart = 1'b0;
    t_take = cycle;
    while (!ift_want) step();
    check(cycle - t_take == 2 * UNIT, $sformatf("tick after %0d cycles, expected %0d",
                                                cycle - t_take, 2 * UNIT));
    step(50);
    check(ift_want && !ift_busy, "tick held back while the take is blocked");
    block_take = 1'b0;
    grant_after(0, 1);
    wait_idle();
    expect_outcome(0, OUT_PASS, "held-back tick runs once released");
    cfg_enable = 1'b0;
    step(2);

    if (errors == 0 && checks > 40) begin
      $display("TEST PASSED: infield_seq unit, %0d checks", checks);
    end else begin
      $display("TEST FAILED: infield_seq unit with %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("TEST FAILED: infield_seq unit timed out at cycle %0d", cycle);
    $finish;
  end

endmodule
