// In-field test sequencer

module wm_infield_seq (
    clk,
    rst_n,
    cfg_enable,
    cfg_period,
    cfg_wait,
    cfg_elig,
    cfg_weight,
    cfg_budget,
    ift_restart,
    ift_kick,
    ift_loss_ack,
    ift_take,
    ift_want,
    ift_busy,
    ift_lost,
    ift_outcome,
    ift_memory,
    ift_count,
    ift_fail_evt,
    ift_other_evt,
    run_abort,
    cl_hold,
    ift_req,
    ift_gnt,
    ift_keep_iso,
    ctrl_ift_launch,
    ctrl_ift_mem,
    ctrl_ift_stop,
    ctrl_ift_ret_valid,
    ctrl_ift_ret_elem,
    ctrl_ift_ret_parity,
    ctrl_ift_ret_bit0,
    ctrl_ift_dirty,
    ctrl_ift_end,
    ctrl_ift_early,
    ctrl_ift_held,
    ctrl_ift_rom_fail
);

  parameter integer NC = 4;
  parameter integer NM = 48;
  parameter [7:0] CL_SHAPE = 8'h90;
  parameter [19:0] CL_MEMS = 20'h84108;

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"
  `include "wm_repair.vh"
  `include "wm_infield.vh"

  input clk;
  input rst_n;

  // Registers
  input cfg_enable;
  input [IFT_PERIOD_W-1:0] cfg_period;
  input [IFT_WAIT_W-1:0] cfg_wait;
  input [NM-1:0] cfg_elig;
  input [NM*WEIGHT_W-1:0] cfg_weight;
  input [BUDGET_W-1:0] cfg_budget;
  input ift_restart;
  input ift_kick;
  input ift_loss_ack;
  input ift_take;
  output ift_want;
  output ift_busy;
  output ift_lost;
  output [IFT_OUT_W-1:0] ift_outcome;
  output [MEM_IDX_W-1:0] ift_memory;
  output [IFT_COUNT_W-1:0] ift_count;
  output ift_fail_evt;
  output ift_other_evt;
  input [NC-1:0] run_abort;
  input [NC-1:0] cl_hold;

  // Handshake and isolation
  output [NM-1:0] ift_req;
  input [NM-1:0] ift_gnt;
  output [NM-1:0] ift_keep_iso;

  // Controllers
  output [NC-1:0] ctrl_ift_launch;
  output [CMD_IDX_W-1:0] ctrl_ift_mem;
  output [NC-1:0] ctrl_ift_stop;
  input [NC-1:0] ctrl_ift_ret_valid;
  input [NC*ELEM_IDX_W-1:0] ctrl_ift_ret_elem;
  input [NC-1:0] ctrl_ift_ret_parity;
  input [NC-1:0] ctrl_ift_ret_bit0;
  input [NC-1:0] ctrl_ift_dirty;
  input [NC-1:0] ctrl_ift_end;
  input [NC-1:0] ctrl_ift_early;
  input [NC-1:0] ctrl_ift_held;
  input [NC-1:0] ctrl_ift_rom_fail;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SEARCH = 3'd1;
  localparam [STATE_W-1:0] ST_ASK = 3'd2;
  localparam [STATE_W-1:0] ST_WAIT = 3'd3;
  localparam [STATE_W-1:0] ST_RUN = 3'd4;
  localparam [STATE_W-1:0] ST_LOST = 3'd5;
  localparam [STATE_W-1:0] ST_RELEASE = 3'd6;
  localparam [STATE_W-1:0] ST_HANDBACK = 3'd7;

  localparam [MEM_IDX_W-1:0] LAST_MEM = NM[MEM_IDX_W-1:0] - 1'b1;

  function [IFT_SIG_W-1:0] sig_step;
    input [IFT_SIG_W-1:0] sig;
    input din;
    begin
      sig_step = {sig[IFT_SIG_W-2:0], 1'b0} ^ (sig[IFT_SIG_W-1] ? IFT_SIG_POLY : {IFT_SIG_W{1'b0}}) ^
          {{(IFT_SIG_W - 1) {1'b0}}, din};
    end
  endfunction

  reg  [       STATE_W-1:0] state_q;
  reg  [     MEM_IDX_W-1:0] scan_q;
  reg  [     MEM_IDX_W-1:0] memory_q;
  reg  [     IFT_OUT_W-1:0] outcome_q;
  wire [   IFT_COUNT_W-1:0] count_q;
  reg  [    IFT_WAIT_W-1:0] wait_q;
  reg                       req_q;
  reg                       launch_q;
  reg                       stop_q;
  reg                       preempt_q;
  reg                       lost_q;
  reg                       pending_q;
  reg  [IFT_PRESCALE_W-1:0] prescale_q;
  reg  [  IFT_PERIOD_W-1:0] units_q;
  wire [     IFT_SIG_W-1:0] predict_q;
  wire [     IFT_SIG_W-1:0] actual_q;

  // Decode the memory under test
  wire [            NM-1:0] mem_onehot_s;
  wire [            NC-1:0] cl_sel_s;
  wire [            NC-1:0] cl_rom_s;
  wire [  NC*CMD_IDX_W-1:0] cl_local_s;

  genvar m;
  generate
    for (m = 0; m < NM; m = m + 1) begin : g_mem
      assign mem_onehot_s[m] = memory_q == m;
    end
  endgenerate

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_cl
      localparam integer FIRST = wm_cl_first(CL_MEMS, c);
      localparam integer MEMS = wm_cl_mems(CL_MEMS, c);
      localparam [MEM_IDX_W-1:0] FIRST_IDX = FIRST[MEM_IDX_W-1:0];

      assign cl_sel_s[c] = |mem_onehot_s[FIRST+:MEMS];
      assign cl_rom_s[c] = wm_cl_shape(CL_SHAPE, c) == SHAPE_R32;
      assign cl_local_s[c*CMD_IDX_W+:CMD_IDX_W] = {CMD_IDX_W{cl_sel_s[c]}} &
          (memory_q[CMD_IDX_W-1:0] - FIRST_IDX[CMD_IDX_W-1:0]);
    end
  endgenerate

  // Select the controller and grant of the memory under test
  reg     [ CMD_IDX_W-1:0] local_s;
  reg     [ELEM_IDX_W-1:0] ret_elem_s;
  integer                  cl_index;

  always @(*) begin
    local_s    = {CMD_IDX_W{1'b0}};
    ret_elem_s = {ELEM_IDX_W{1'b0}};
    for (cl_index = 0; cl_index < NC; cl_index = cl_index + 1) begin
      local_s = local_s | cl_local_s[cl_index*CMD_IDX_W+:CMD_IDX_W];
      ret_elem_s = ret_elem_s |
          ({ELEM_IDX_W{cl_sel_s[cl_index]}} & ctrl_ift_ret_elem[cl_index*ELEM_IDX_W+:ELEM_IDX_W]);
    end
  end

  wire gnt_s = |(ift_gnt & mem_onehot_s);
  wire hold_s = |(cl_hold & cl_sel_s);
  wire abort_s = |(run_abort & cl_sel_s);
  wire is_rom_s = |(cl_rom_s & cl_sel_s);
  wire dirty_s = |(ctrl_ift_dirty & cl_sel_s);
  wire end_s = |(ctrl_ift_end & cl_sel_s);
  wire early_s = |(ctrl_ift_early & cl_sel_s);
  wire held_s = |(ctrl_ift_held & cl_sel_s);
  wire rom_fail_s = |(ctrl_ift_rom_fail & cl_sel_s);
  wire ret_valid_s = |(ctrl_ift_ret_valid & cl_sel_s);
  wire ret_parity_s = |(ctrl_ift_ret_parity & cl_sel_s);
  wire ret_bit0_s = |(ctrl_ift_ret_bit0 & cl_sel_s);

  // Count the period in units of 2^14 cycles
  // A restart comes from a PERIOD write. Setting ENABLE needs none, because the counters
  // stay cleared while it is low.
  wire unit_end_s = &prescale_q;
  wire [IFT_PERIOD_W-1:0] units_next_s = units_q + 1'b1;
  wire tick_s = cfg_enable & unit_end_s & (units_next_s == cfg_period) & (|cfg_period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= {IFT_PRESCALE_W{1'b0}};
      units_q    <= {IFT_PERIOD_W{1'b0}};
    end else if (!cfg_enable || ift_restart) begin
      prescale_q <= {IFT_PRESCALE_W{1'b0}};
      units_q    <= {IFT_PERIOD_W{1'b0}};
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (unit_end_s) units_q <= tick_s ? {IFT_PERIOD_W{1'b0}} : units_next_s;
    end
  end

  // Keep one test request pending
  // A kick in the cycle of a take merges into the request taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= ~ift_take & (ift_kick | tick_s | (pending_q & cfg_enable));
    end
  end

  assign ift_want = pending_q & cfg_enable & (state_q == ST_IDLE);

  // Look up the scanned memory
  wire first_s = outcome_q == IFT_OUT_NONE;
  wire [MEM_IDX_W-1:0] scan_next_s = (scan_q == LAST_MEM) ? {MEM_IDX_W{1'b0}} : scan_q + 1'b1;
  wire [MEM_IDX_W-1:0] scan_first_s = (first_s || memory_q == LAST_MEM) ? {MEM_IDX_W{1'b0}} :
      memory_q + 1'b1;
  wire [MEM_IDX_W-1:0] scan_end_s = first_s ? LAST_MEM : memory_q;
  wire [(1<<MEM_IDX_W)-1:0] elig_all_s = {{((1 << MEM_IDX_W) - NM) {1'b0}}, cfg_elig};
  wire [(1<<MEM_IDX_W)*WEIGHT_W-1:0] weight_all_s = {
    {((1 << MEM_IDX_W) - NM) * WEIGHT_W{1'b0}}, cfg_weight
  };
  wire scan_hit_s = elig_all_s[scan_q];
  wire [WEIGHT_W-1:0] scan_weight_s = weight_all_s[scan_q*WEIGHT_W+:WEIGHT_W];
  wire scan_heavy_s = {{(BUDGET_W - WEIGHT_W) {1'b0}}, scan_weight_s} > cfg_budget;
  wire wait_over_s = wait_q[IFT_WAIT_W-1:1] == {(IFT_WAIT_W - 1) {1'b0}};

  // Decide the outcome at the controller's end
  wire sig_match_s = predict_q == actual_q;
  reg [IFT_OUT_W-1:0] end_outcome_s;

  always @(*) begin
    if (lost_q) end_outcome_s = IFT_OUT_LOST;
    else if (early_s && !held_s && preempt_q) end_outcome_s = IFT_OUT_PREEMPTED;
    else if (early_s) end_outcome_s = IFT_OUT_ABORTED;
    else if (is_rom_s ? rom_fail_s : !sig_match_s) end_outcome_s = IFT_OUT_FAIL;
    else end_outcome_s = IFT_OUT_PASS;
  end

  // Step the test
  reg [  STATE_W-1:0] state_d;
  reg                 record_s;
  reg [IFT_OUT_W-1:0] record_outcome_s;

  always @(*) begin
    state_d          = state_q;
    record_s         = 1'b0;
    record_outcome_s = IFT_OUT_NONE;
    case (state_q)
      ST_IDLE: begin
        if (ift_take) state_d = ST_SEARCH;
      end
      ST_SEARCH: begin
        if (scan_hit_s && scan_heavy_s) begin
          state_d          = ST_IDLE;
          record_s         = 1'b1;
          record_outcome_s = IFT_OUT_NOT_RUN;
        end else if (scan_hit_s) begin
          state_d = ST_ASK;
        end else if (scan_q == scan_end_s) begin
          state_d = ST_IDLE;
        end
      end
      ST_ASK, ST_WAIT: begin
        if (hold_s || abort_s) begin
          state_d          = ST_IDLE;
          record_s         = 1'b1;
          record_outcome_s = IFT_OUT_ABORTED;
        end else if (state_q == ST_ASK && !gnt_s) begin
          state_d = ST_WAIT;
        end else if (state_q == ST_WAIT && gnt_s) begin
          state_d = ST_RUN;
        end else if (wait_over_s) begin
          state_d          = ST_IDLE;
          record_s         = 1'b1;
          record_outcome_s = IFT_OUT_NOT_GRANTED;
        end
      end
      ST_RUN: begin
        if (end_s) begin
          state_d          = lost_q ? ST_LOST : ST_IDLE;
          record_s         = 1'b1;
          record_outcome_s = end_outcome_s;
        end
      end
      ST_LOST: begin
        if (ift_loss_ack) state_d = ST_RELEASE;
      end
      ST_RELEASE: state_d = ST_HANDBACK;
      default:    state_d = ST_IDLE;
    endcase
  end

  // Hold the handshake and the test's flags
  // After LOSS_ACK the request waits two edges, one for the cluster's registered copy of
  // keep-isolated and one for test_active, so it falls after the memory has left isolation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      scan_q    <= {MEM_IDX_W{1'b0}};
      memory_q  <= {MEM_IDX_W{1'b0}};
      outcome_q <= IFT_OUT_NONE;
      wait_q    <= {IFT_WAIT_W{1'b0}};
      req_q     <= 1'b0;
      launch_q  <= 1'b0;
      stop_q    <= 1'b0;
      preempt_q <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      state_q  <= state_d;
      launch_q <= state_q == ST_WAIT && state_d == ST_RUN;

      if (state_q == ST_IDLE) scan_q <= scan_first_s;
      else if (state_q == ST_SEARCH) scan_q <= scan_next_s;

      if (state_q == ST_SEARCH && scan_hit_s) begin
        memory_q  <= scan_q;
        outcome_q <= IFT_OUT_NONE;
      end
      if (record_s) outcome_q <= record_outcome_s;

      if (state_q == ST_SEARCH || (state_q == ST_ASK && state_d == ST_WAIT)) wait_q <= cfg_wait;
      else if (state_q == ST_ASK || state_q == ST_WAIT) wait_q <= wait_q - 1'b1;

      if (state_q == ST_ASK && state_d == ST_WAIT) req_q <= 1'b1;
      else if (state_d == ST_IDLE) req_q <= 1'b0;

      if (state_q != ST_RUN) begin
        stop_q    <= 1'b0;
        preempt_q <= 1'b0;
      end else if (!stop_q && (abort_s || !gnt_s)) begin
        stop_q    <= 1'b1;
        preempt_q <= !abort_s;
      end

      if (state_q == ST_RUN && hold_s && dirty_s) lost_q <= 1'b1;
      else if (state_q == ST_LOST && ift_loss_ack) lost_q <= 1'b0;
    end
  end

  // Count the tests that ran to their end
  wire completed_s = record_s &
      (record_outcome_s == IFT_OUT_PASS || record_outcome_s == IFT_OUT_FAIL);

  wm_gated_reg #(
      .WIDTH(IFT_COUNT_W)
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (completed_s),
      .d    (count_q + 1'b1),
      .q    (count_q)
  );

  // Compress each returned read, two serial steps per read
  localparam [(1<<ELEM_IDX_W)-1:0] INVERT_TABLE = {
    {((1 << ELEM_IDX_W) - TMC_ELEMS) {1'b0}}, TMC_PREDICT_INVERT
  };

  wire ret_predict_s = {{(32 - ELEM_IDX_W) {1'b0}}, ret_elem_s} < TMC_FIRST_TEST;
  wire ret_invert_s = INVERT_TABLE[ret_elem_s];
  wire [IFT_SIG_W-1:0] predict_d = {IFT_SIG_W{~launch_q}} & sig_step(
      sig_step(predict_q, ret_parity_s), ret_bit0_s ^ ret_invert_s
  );
  wire [IFT_SIG_W-1:0] actual_d = {IFT_SIG_W{~launch_q}} & sig_step(
      sig_step(actual_q, ret_parity_s), ret_bit0_s
  );

  wm_gated_reg #(
      .WIDTH    (IFT_SIG_W),
      .HAS_RESET(0)
  ) u_predict (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (launch_q | (ret_valid_s & ret_predict_s)),
      .d    (predict_d),
      .q    (predict_q)
  );

  wm_gated_reg #(
      .WIDTH    (IFT_SIG_W),
      .HAS_RESET(0)
  ) u_actual (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (launch_q | (ret_valid_s & ~ret_predict_s)),
      .d    (actual_d),
      .q    (actual_q)
  );

  // Drive the ports
  assign ift_busy = state_q != ST_IDLE;
  assign ift_lost = state_q == ST_LOST;
  assign ift_outcome = outcome_q;
  assign ift_memory = memory_q;
  assign ift_count = count_q;
  assign ift_fail_evt = record_s & (record_outcome_s == IFT_OUT_FAIL);
  assign ift_other_evt = record_s & (record_outcome_s != IFT_OUT_FAIL) &
      (record_outcome_s != IFT_OUT_PASS);

  assign ift_req = {NM{req_q}} & mem_onehot_s;
  assign ift_keep_iso = {NM{lost_q}} & mem_onehot_s;

  assign ctrl_ift_launch = {NC{launch_q}} & cl_sel_s;
  assign ctrl_ift_mem = local_s;
  assign ctrl_ift_stop = {NC{stop_q}} & cl_sel_s;

endmodule
