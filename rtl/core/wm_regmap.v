// Register map and arbiter

module wm_regmap #(
    parameter integer        NC      = 4,
    parameter integer        NM      = 48,
    parameter         [19:0] CL_MEMS = 20'h84108
) (
    input clk,
    input rst_n,

    // requesters: 0 APB, 1+c WDR_REG of cluster c
    input  [     4:0] rq_valid,
    input  [     4:0] rq_write,
    input  [5*10-1:0] rq_addr,
    input  [5*32-1:0] rq_wdata,
    output [     4:0] rq_grant,
    output [    31:0] rs_rdata,
    output            rs_err,

    // run control
    output            run_start,
    output [  NC-1:0] run_abort,
    output [     9:0] cfg_budget,
    output [  NM-1:0] cfg_run_sel,
    output [NM*4-1:0] cfg_weight,
    input  [NM*4-1:0] sched_result,
    input  [  NC-1:0] sched_busy,
    input  [  NC-1:0] sched_done,
    input             sched_aborted,
    input  [  NC-1:0] sched_done_evt,
    input             sched_fail_evt,
    input             sched_abort_evt,
    input             repair_ready,
    input             fuse_busy,
    input  [  NC-1:0] cl_hold,

    // program store
    output        ps_we,
    output [ 4:0] ps_waddr,
    output [19:0] ps_wdata,
    output        ps_rd,
    output [ 4:0] ps_raddr,
    input  [19:0] ps_rdata,

    // controllers
    output [NC*16-1:0] ctrl_cfg,
    output [NC*16-1:0] ctrl_pause,
    output [NC*16-1:0] ctrl_diag_start,
    output [NC*19-1:0] ctrl_stop_at,
    output [   NC-1:0] ctrl_fifo_pop,
    output [   NC-1:0] ctrl_readout_go,
    output [ NC*4-1:0] ctrl_readout_collar,
    output [ NC*2-1:0] ctrl_readout_window,
    input  [NC*19-1:0] ctrl_diag_head,
    input  [   NC-1:0] ctrl_diag_head_valid,
    input  [NC*16-1:0] ctrl_diag_map,
    input  [ NC*3-1:0] ctrl_diag_count,
    input  [   NC-1:0] ctrl_diag_overflow,
    input  [   NC-1:0] ctrl_diag_stopped,
    input  [   NC-1:0] ctrl_diag_filled,
    input  [NC*16-1:0] ctrl_diag_dropped,
    input  [   NC-1:0] ctrl_overflow_evt,
    input  [   NC-1:0] ctrl_readout_busy,
    input  [NC*32-1:0] ctrl_readout_data,
    input  [ NC*3-1:0] ctrl_state,
    input  [ NC*5-1:0] ctrl_element,
    input  [   NC-1:0] ctrl_wrapper_abort,

    output irq
);

  `include "wm_shapes.vh"
  `include "wm_opcodes.vh"
  `include "wm_regmap.vh"
  `include "wm_cluster.vh"

  localparam integer NUM_REQ = 5;
  localparam integer WEIGHT_WORDS = (NM * WEIGHT_W + 31) / 32;
  localparam integer SEL_WORDS = (NM + 31) / 32;
  localparam [IRQ_W-1:0] IRQ_DONE_MASK = (1 << NC) - 1;
  localparam [IRQ_W-1:0] IRQ_LIVE_MASK = IRQ_DONE_MASK | (1 << IRQ_FAIL_BIT) |
      (1 << IRQ_UNREPAIRABLE_BIT) | (1 << IRQ_OVERFLOW_BIT) | (1 << IRQ_FUSE_DONE_BIT) |
      (1 << IRQ_FUSE_ERR_BIT) | (1 << IRQ_ABORT_BIT);
  localparam [31:0] BUILD_VALUE = (32'd1 << 16) | ((NM & 32'h7F) << 4) | (NC & 32'h7);

  integer               i;

  // Grant lowest requester
  wire    [NUM_REQ-1:0] arb_grant_s;
  reg                   acc_write_s;
  reg     [        9:0] acc_addr_s;
  reg     [       31:0] acc_wdata_s;
  wire                  acc_valid_s;

  assign arb_grant_s = rq_valid & (~rq_valid + 5'd1);
  assign acc_valid_s = |rq_valid;
  assign rq_grant    = arb_grant_s;

  always @(*) begin
    acc_write_s = 1'b0;
    acc_addr_s  = 10'd0;
    acc_wdata_s = 32'd0;
    for (i = 0; i < NUM_REQ; i = i + 1) begin
      acc_write_s = acc_write_s | (arb_grant_s[i] & rq_write[i]);
      acc_addr_s  = acc_addr_s | ({10{arb_grant_s[i]}} & rq_addr[i*10+:10]);
      acc_wdata_s = acc_wdata_s | ({32{arb_grant_s[i]}} & rq_wdata[i*32+:32]);
    end
  end

  // Decode address
  wire [5:0] acc_glob_s = acc_addr_s[5:0];
  wire [1:0] acc_ctrl_s = acc_addr_s[5:4];
  wire [3:0] acc_creg_s = acc_addr_s[3:0];
  wire acc_in_glob_s = (acc_addr_s[9:6] == 4'd0);
  wire acc_in_ctrl_s = (acc_addr_s[9:6] == 4'd1);

  wire sel_id_s = acc_in_glob_s & (acc_glob_s == REG_ID[5:0]);
  wire sel_build_s = acc_in_glob_s & (acc_glob_s == REG_BUILD[5:0]);
  wire sel_run_ctrl_s = acc_in_glob_s & (acc_glob_s == REG_RUN_CTRL[5:0]);
  wire sel_status_s = acc_in_glob_s & (acc_glob_s == REG_STATUS[5:0]);
  wire sel_run_err_s = acc_in_glob_s & (acc_glob_s == REG_RUN_ERR[5:0]);
  wire sel_irq_status_s = acc_in_glob_s & (acc_glob_s == REG_IRQ_STATUS[5:0]);
  wire sel_irq_enable_s = acc_in_glob_s & (acc_glob_s == REG_IRQ_ENABLE[5:0]);
  wire sel_budget_s = acc_in_glob_s & (acc_glob_s == REG_BUDGET[5:0]);
  wire sel_run_sel_s = acc_in_glob_s & (acc_glob_s[5:1] == REG_RUN_SEL0[5:1]);
  wire sel_weight_s = acc_in_glob_s & (acc_glob_s[5:3] == REG_WEIGHT0[5:3]);
  wire sel_result_s = acc_in_glob_s & (acc_glob_s[5:3] == REG_RESULT0[5:3]);
  wire sel_prog_s = acc_in_glob_s & acc_glob_s[5] & ~(acc_glob_s[4] & acc_glob_s[3]);
  wire sel_ctrl_s = acc_in_ctrl_s & (acc_creg_s <= CREG_CTRL_STATUS);

  wire acc_mapped_s = sel_id_s | sel_build_s | sel_run_ctrl_s | sel_status_s | sel_run_err_s |
      sel_irq_status_s | sel_irq_enable_s | sel_budget_s | sel_run_sel_s | sel_weight_s |
      sel_result_s | sel_prog_s | sel_ctrl_s;

  // Classify access type and protection
  wire creg_ro_s = (acc_creg_s == CREG_DIAG_HEAD) | (acc_creg_s == CREG_DIAG_MAP) |
      (acc_creg_s == CREG_DIAG_STATUS) | (acc_creg_s == CREG_READOUT_DATA) |
      (acc_creg_s == CREG_CTRL_STATUS);
  wire acc_ro_s = sel_id_s | sel_build_s | sel_status_s | sel_run_err_s | sel_result_s |
      (sel_ctrl_s & creg_ro_s);
  wire prot_p_s = sel_budget_s | sel_run_sel_s | sel_weight_s;
  wire prot_b_s = sel_ctrl_s & (acc_creg_s <= CREG_STOP_AT);
  wire prot_r_s = sel_ctrl_s & (acc_creg_s == CREG_READOUT_CTRL);

  wire [3:0] busy_all_s;
  wire [3:0] stopped_all_s;
  wire [3:0] sweep_all_s;
  wire [NC-1:0] store_busy_s;
  wire [NC-1:0] algo_bad_s;
  wire [NC-1:0] held_sel_s;

  assign busy_all_s    = {{(4 - NC) {1'b0}}, sched_busy};
  assign stopped_all_s = {{(4 - NC) {1'b0}}, ctrl_diag_stopped};
  assign sweep_all_s   = {{(4 - NC) {1'b0}}, ctrl_readout_busy};

  reg                  run_start_q;
  wire                 any_busy_s = |sched_busy | run_start_q;
  wire                 ctrl_busy_s = busy_all_s[acc_ctrl_s];
  wire                 ctrl_stopped_s = stopped_all_s[acc_ctrl_s];
  wire                 ctrl_sweep_s = sweep_all_s[acc_ctrl_s];

  // Check start
  reg  [RUN_ERR_W-1:0] start_reason_s;
  wire                 start_req_s = sel_run_ctrl_s & acc_write_s & acc_wdata_s[RUN_CTRL_START_BIT];

  always @(*) begin
    if (any_busy_s) start_reason_s = RUN_ERR_ACTIVE;
    else if (!repair_ready) start_reason_s = RUN_ERR_NOT_READY;
    else if (fuse_busy) start_reason_s = RUN_ERR_FUSE;
    else if (|algo_bad_s) start_reason_s = RUN_ERR_ALGO;
    else if (|held_sel_s) start_reason_s = RUN_ERR_HELD;
    else start_reason_s = RUN_ERR_NONE;
  end

  wire start_refused_s = start_req_s & (start_reason_s != RUN_ERR_NONE);

  wire wr_refused_s = acc_write_s & (acc_ro_s | (prot_p_s & any_busy_s) |
      (sel_prog_s & (|store_busy_s)) | (prot_b_s & ctrl_busy_s) |
      (prot_r_s & (~ctrl_stopped_s | ctrl_sweep_s)) | start_refused_s);
  assign rs_err = acc_valid_s & (~acc_mapped_s | wr_refused_s);

  // Enable writes per register from its own select and protection
  // A granted write selects exactly one register, so each enable needs only the refusals of its
  // own register, which keeps the wide accept term of the error answer off the enables.
  wire          acc_read_s = acc_valid_s & ~acc_write_s;
  wire          wr_idle_s = acc_write_s & ~any_busy_s;

  // Register run control pulses
  // The start reaches every controller and scheduler slot, so it leaves a flop of its own.
  // The aborts take the same stage to keep their order, and the pending start counts as busy
  // so that no access in between passes the busy checks.
  reg  [NC-1:0] run_abort_q;
  wire [NC-1:0] run_abort_s;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_abort
      assign run_abort_s[c] = acc_write_s & sel_run_ctrl_s & ~start_refused_s &
          (acc_wdata_s[RUN_CTRL_ABORT_ALL_BIT] | acc_wdata_s[RUN_CTRL_ABORT_LSB+c]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start_q <= 1'b0;
      run_abort_q <= {NC{1'b0}};
    end else begin
      run_start_q <= start_req_s & ~start_refused_s;
      run_abort_q <= run_abort_s;
    end
  end

  assign run_start = run_start_q;
  assign run_abort = run_abort_q;

  // Load reset values while in reset
  // Configuration fields have no reset flops. They load these buses through their gates while
  // rst_n is low, one bus per reset bit value, shared by every field.
  wire [31:0] load_clear_s = acc_wdata_s & {32{rst_n}};
  wire [31:0] load_set_s = acc_wdata_s | {32{~rst_n}};
  wire [BUDGET_W-1:0] load_budget_s = (load_set_s[BUDGET_W-1:0] & BUDGET_RESET) |
      (load_clear_s[BUDGET_W-1:0] & ~BUDGET_RESET);
  wire [15:0] load_pause_s = (load_set_s[15:0] & PAUSE_RESET) | (load_clear_s[15:0] & ~PAUSE_RESET);
  wire load_spare_unused = |{load_set_s, load_clear_s};

  // Track last refusal
  reg [RUN_ERR_W-1:0] run_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_err_q <= RUN_ERR_NONE;
    end else if (start_req_s) begin
      run_err_q <= start_reason_s;
    end
  end

  // Set and clear interrupt status
  reg  [IRQ_W-1:0] irq_status_q;
  wire [IRQ_W-1:0] irq_enable_s;
  wire [IRQ_W-1:0] irq_set_s;
  wire [      3:0] done_evt_all_s;
  wire [   NC-1:0] overflow_any_s;

  assign done_evt_all_s = {{(4 - NC) {1'b0}}, sched_done_evt};
  assign overflow_any_s = ctrl_overflow_evt;
  assign irq_set_s = ({{(IRQ_W - 4) {1'b0}}, done_evt_all_s} << IRQ_DONE_LSB) |
      ({{(IRQ_W - 1) {1'b0}}, sched_fail_evt} << IRQ_FAIL_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, |overflow_any_s} << IRQ_OVERFLOW_BIT) |
      ({{(IRQ_W - 1) {1'b0}}, sched_abort_evt} << IRQ_ABORT_BIT);

  wire irq_clear_en_s = acc_write_s & sel_irq_status_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~({IRQ_W{irq_clear_en_s}} & acc_wdata_s[IRQ_W-1:0])) |
          irq_set_s;
    end
  end

  wm_regmap_field #(
      .WIDTH(IRQ_W)
  ) u_irq_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (acc_write_s & sel_irq_enable_s),
      .d    (load_clear_s[IRQ_W-1:0] & IRQ_LIVE_MASK),
      .q    (irq_enable_s)
  );

  assign irq = |(irq_status_q & irq_enable_s);

  // Budget
  wm_regmap_field #(
      .WIDTH(BUDGET_W)
  ) u_budget (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wr_idle_s & sel_budget_s),
      .d    (load_budget_s),
      .q    (cfg_budget)
  );

  // Run selection words
  wire [63:0] run_sel_all_s;

  genvar w;
  generate
    for (w = 0; w < SEL_WORDS; w = w + 1) begin : g_run_sel
      localparam integer SW = (NM - 32 * w > 32) ? 32 : NM - 32 * w;
      wm_regmap_field #(
          .WIDTH(SW)
      ) u_sel (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_idle_s & sel_run_sel_s & (acc_glob_s[0] == w)),
          .d    (load_clear_s[SW-1:0]),
          .q    (cfg_run_sel[32*w+:SW])
      );
    end
  endgenerate

  assign run_sel_all_s = {{(64 - NM) {1'b0}}, cfg_run_sel};

  // Weight words
  wire [NUM_WEIGHT_REGS*32-1:0] weight_all_s;

  generate
    for (w = 0; w < WEIGHT_WORDS; w = w + 1) begin : g_weight
      localparam integer WW = (NM * WEIGHT_W - 32 * w > 32) ? 32 : NM * WEIGHT_W - 32 * w;
      wire [WW-1:0] load_weight_s = (load_set_s[WW-1:0] & WEIGHT_RESET[WW-1:0]) |
          (load_clear_s[WW-1:0] & ~WEIGHT_RESET[WW-1:0]);

      wm_regmap_field #(
          .WIDTH(WW)
      ) u_weight (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (wr_idle_s & sel_weight_s & (acc_glob_s[2:0] == w)),
          .d    (load_weight_s),
          .q    (cfg_weight[32*w+:WW])
      );
    end
  endgenerate

  assign weight_all_s = {{(NUM_WEIGHT_REGS * 32 - NM * WEIGHT_W) {1'b0}}, cfg_weight};

  wire [NUM_RESULT_REGS*32-1:0] result_all_s;
  assign result_all_s = {{(NUM_RESULT_REGS * 32 - NM * RES_W) {1'b0}}, sched_result};

  // Program store access
  assign ps_we        = acc_write_s & sel_prog_s & ~(|store_busy_s);
  assign ps_waddr     = acc_glob_s[4:0];
  assign ps_wdata     = acc_wdata_s[ELEM_W-1:0];
  assign ps_rd        = acc_read_s & sel_prog_s;
  assign ps_raddr     = acc_glob_s[4:0];

  // Controller blocks
  wire [4*32-1:0] ctrl_rdata_s;

  generate
    for (c = 0; c < 4; c = c + 1) begin : g_ctrl
      if (c < NC) begin : g_built
        localparam integer FIRST = wm_cl_first(CL_MEMS, c);
        localparam integer MEMS = wm_cl_mems(CL_MEMS, c);

        wire acc_this_s = sel_ctrl_s & (acc_ctrl_s == c);
        wire wr_ctrl_s = acc_write_s & acc_this_s & ~sched_busy[c];
        wire                 wr_readout_s = acc_write_s & acc_this_s & ctrl_diag_stopped[c] &
            ~ctrl_readout_busy[c] & (acc_creg_s == CREG_READOUT_CTRL);
        wire [CFG_W-1:0] cfg_s;
        wire [15:0] pause_s;
        wire [15:0] diag_start_s;
        wire [STOP_AT_W-1:0] stop_at_s;
        wire [5:0] readout_s;
        wire [CST_W-1:0] state_s;
        reg [31:0] rdata_s;

        wm_regmap_field #(
            .WIDTH(CFG_W)
        ) u_cfg (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_CFG)),
            .d    (load_clear_s[CFG_W-1:0]),
            .q    (cfg_s)
        );

        wm_regmap_field #(
            .WIDTH(16)
        ) u_pause (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_PAUSE)),
            .d    (load_pause_s),
            .q    (pause_s)
        );

        wm_regmap_field #(
            .WIDTH(16)
        ) u_diag_start (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_DIAG_START)),
            .d    (load_clear_s[15:0]),
            .q    (diag_start_s)
        );

        wm_regmap_field #(
            .WIDTH(STOP_AT_W)
        ) u_stop_at (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_ctrl_s & (acc_creg_s == CREG_STOP_AT)),
            .d    (load_clear_s[STOP_AT_W-1:0]),
            .q    (stop_at_s)
        );

        wm_regmap_field #(
            .WIDTH(6)
        ) u_readout (
            .clk  (clk),
            .rst_n(rst_n),
            .en   (wr_readout_s),
            .d    (load_clear_s[5:0]),
            .q    (readout_s)
        );

        assign ctrl_cfg[c*16+:16] = cfg_s;
        assign ctrl_pause[c*16+:16] = pause_s;
        assign ctrl_diag_start[c*16+:16] = diag_start_s;
        assign ctrl_stop_at[c*19+:19] = stop_at_s;
        assign ctrl_readout_collar[c*4+:4] = readout_s[ROUT_WINDOW_LSB-1:ROUT_COLLAR_LSB];
        assign ctrl_readout_window[c*2+:2] = readout_s[5:ROUT_WINDOW_LSB];
        assign ctrl_readout_go[c] = wr_readout_s & acc_wdata_s[ROUT_GO_BIT];
        assign ctrl_fifo_pop[c] = acc_read_s & acc_this_s & (acc_creg_s == CREG_DIAG_MAP) &
            ctrl_diag_head_valid[c];

        // Check start conditions of this controller
        assign store_busy_s[c] = sched_busy[c] & cfg_s[CFG_ALGO_LSB+ALGO_STORE_BIT];
        assign algo_bad_s[c] = (|cfg_run_sel[FIRST+:MEMS]) &
            (cfg_s[CFG_ALGO_LSB+ALGO_STORE_BIT] ?
             (cfg_s[CFG_ALGO_LSB+4:CFG_ALGO_LSB] >= PROG_WORDS[4:0]) :
             (cfg_s[CFG_ALGO_LSB+4:CFG_ALGO_LSB] >= NUM_BUILTIN[4:0]));
        assign held_sel_s[c] = (|cfg_run_sel[FIRST+:MEMS]) & cl_hold[c];

        // Show admission while the scheduler holds the controller between batches
        assign state_s = (ctrl_state[c*3+:3] == CST_IDLE && sched_busy[c]) ?
            CST_ADMIT : ctrl_state[c*3+:3];

        // Read controller registers
        always @(*) begin
          rdata_s = 32'd0;
          case (acc_creg_s)
            CREG_CFG: rdata_s[CFG_W-1:0] = cfg_s;
            CREG_PAUSE: rdata_s[15:0] = pause_s;
            CREG_DIAG_START: rdata_s[15:0] = diag_start_s;
            CREG_STOP_AT: rdata_s[STOP_AT_W-1:0] = stop_at_s;
            CREG_DIAG_HEAD: begin
              rdata_s[STOP_AT_W-1:0]  = ctrl_diag_head[c*19+:19];
              rdata_s[DIAG_VALID_BIT] = ctrl_diag_head_valid[c];
            end
            CREG_DIAG_MAP: rdata_s[15:0] = ctrl_diag_map[c*16+:16] & {16{ctrl_diag_head_valid[c]}};
            CREG_DIAG_STATUS: begin
              rdata_s[DSTAT_COUNT_LSB+:3]        = ctrl_diag_count[c*3+:3];
              rdata_s[DSTAT_OVERFLOW_BIT]        = ctrl_diag_overflow[c];
              rdata_s[DSTAT_STOPPED_BIT]         = ctrl_diag_stopped[c];
              rdata_s[DSTAT_FILLED_BIT]          = ctrl_diag_filled[c];
              rdata_s[DSTAT_DROPPED_LSB+:DROP_W] = ctrl_diag_dropped[c*16+:16];
            end
            CREG_READOUT_CTRL: begin
              rdata_s[5:0]         = readout_s;
              rdata_s[ROUT_GO_BIT] = ctrl_readout_busy[c];
            end
            CREG_READOUT_DATA: rdata_s = ctrl_readout_data[c*32+:32];
            CREG_CTRL_STATUS: begin
              rdata_s[CSTAT_STATE_LSB+:CST_W]  = state_s;
              rdata_s[CSTAT_ELEM_LSB+:5]       = ctrl_element[c*5+:5];
              rdata_s[CSTAT_BUSY_BIT]          = sched_busy[c];
              rdata_s[CSTAT_WRAPPER_ABORT_BIT] = ctrl_wrapper_abort[c];
            end
            default: rdata_s = 32'd0;
          endcase
        end

        assign ctrl_rdata_s[c*32+:32] = rdata_s & {32{acc_this_s}};
      end else begin : g_absent
        assign ctrl_rdata_s[c*32+:32] = 32'd0;
      end
    end
  endgenerate

  // Read global registers
  reg  [31:0] glob_rdata_s;
  wire [ 3:0] done_all_s = {{(4 - NC) {1'b0}}, sched_done};

  reg  [31:0] status_s;

  always @(*) begin
    status_s                          = 32'd0;
    status_s[STATUS_BUSY_LSB+:4]      = busy_all_s;
    status_s[STATUS_DONE_LSB+:4]      = done_all_s;
    status_s[STATUS_REPAIR_READY_BIT] = repair_ready;
    status_s[STATUS_FUSE_BUSY_BIT]    = fuse_busy;
    status_s[STATUS_ABORTED_BIT]      = sched_aborted;
  end

  // The selects are exclusive, so the words are combined without priority
  always @(*) begin
    glob_rdata_s = ({32{sel_id_s}} & REG_ID_VALUE) | ({32{sel_build_s}} & BUILD_VALUE) |
        ({32{sel_status_s}} & status_s) |
        ({32{sel_run_err_s}} & {{(32 - RUN_ERR_W) {1'b0}}, run_err_q}) |
        ({32{sel_irq_status_s}} & {{(32 - IRQ_W) {1'b0}}, irq_status_q}) |
        ({32{sel_irq_enable_s}} & {{(32 - IRQ_W) {1'b0}}, irq_enable_s}) |
        ({32{sel_budget_s}} & {{(32 - BUDGET_W) {1'b0}}, cfg_budget}) |
        ({32{sel_run_sel_s}} & run_sel_all_s[acc_glob_s[0]*32+:32]) |
        ({32{sel_weight_s}} & weight_all_s[acc_glob_s[2:0]*32+:32]) |
        ({32{sel_result_s}} & result_all_s[acc_glob_s[2:0]*32+:32]) |
        ({32{sel_prog_s}} & {{(32 - ELEM_W) {1'b0}}, ps_rdata});
  end

  // Return read data, zero after a write
  // Every word is already zero unless its register is selected, so the words are ORed.
  wire [31:0] rd_word_s = glob_rdata_s | ctrl_rdata_s[0+:32] | ctrl_rdata_s[32+:32] |
      ctrl_rdata_s[64+:32] | ctrl_rdata_s[96+:32];
  assign rs_rdata = acc_read_s ? rd_word_s : 32'd0;

endmodule
